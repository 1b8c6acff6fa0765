// =============================================================================
// tol_window_stubs.sv : free-output stand-ins for the window submodules
// =============================================================================

module tol_window_store #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    localparam int unsigned CARRY_W = tol_pkg::carry_w(M_MAX, NLANE),
    localparam int unsigned WORD_LANES = tol_pkg::ring_word_lanes(NLANE),
    localparam int unsigned BANKS = tol_pkg::ring_banks(NLANE),
    localparam int unsigned SLOT_WORDS = tol_pkg::ring_slot_words(N_MAX, M_MAX, NLANE),
    localparam int unsigned WORD_W = tol_pkg::ring_word_w(N_MAX, M_MAX, NLANE),
    localparam int unsigned ROW_W = tol_pkg::ring_row_w(N_MAX, M_MAX, NLANE),
    localparam int unsigned OFFSET_W = tol_pkg::ring_offset_w(NLANE),
    localparam int unsigned LEVEL_W = tol_pkg::LOAD_LEVEL_W
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_run,
    input  logic [tol_pkg::QUBIT_W-1:0]                       i_n,
    input  logic [  tol_pkg::CHECK_W:0]                       i_m,
    input  logic                                              i_wr_valid,
    input  logic [ tol_pkg::SLOT_W-1:0]                       i_wr_slot,
    input  logic [ tol_pkg::BEAT_W-1:0]                       i_wr_beat,
    input  logic [                 7:0][  tol_pkg::LLR_W-1:0] i_wr_llr,
    input  logic                                              i_open,
    input  logic                                              i_close,
    input  logic [ tol_pkg::SLOT_W-1:0]                       i_close_slot,
    input  logic                                              i_load_start,
    input  logic [ tol_pkg::SLOT_W-1:0]                       i_load_slot,
    input  logic [tol_pkg::ROUND_W-1:0]                       i_load_length,
    input  logic                                              i_load_first,
    input  logic [         LEVEL_W-1:0]                       i_level,
    input  logic [                 2:0]                       i_inflight,
    output logic                                              o_active,
    output logic                                              o_issue,
    output logic                                              o_push,
    output logic                                              o_meas,
    output logic                                              o_first,
    output logic [tol_pkg::ROUND_W-1:0]                       o_round,
    output logic [         CARRY_W-1:0]                       o_index,
    output logic [tol_pkg::QUBIT_W-1:0]                       o_base,
    output logic [tol_pkg::QUBIT_W-1:0]                       o_remaining,
    output logic [        OFFSET_W-1:0]                       o_offset,
    output logic                                              o_straddle,
    output logic [          WORD_W-1:0]                       o_word,
    output logic [ tol_pkg::SLOT_W-1:0]                       o_slot,
    output logic [           BANKS-1:0][8*tol_pkg::LLR_W-1:0] o_bank_data,
    output logic [           ROW_W-1:0]                       o_row_data
);

  // outputs are left undriven and become free inputs of the proof

endmodule

module tol_window_load #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    localparam int unsigned CARRY_W = tol_pkg::carry_w(M_MAX, NLANE),
    localparam int unsigned WORD_LANES = tol_pkg::ring_word_lanes(NLANE),
    localparam int unsigned BANKS = tol_pkg::ring_banks(NLANE),
    localparam int unsigned WORD_W = tol_pkg::ring_word_w(N_MAX, M_MAX, NLANE),
    localparam int unsigned ROW_W = tol_pkg::ring_row_w(N_MAX, M_MAX, NLANE),
    localparam int unsigned OFFSET_W = tol_pkg::ring_offset_w(NLANE)
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_run,
    input  logic                                                  i_issue,
    input  logic                                                  i_push,
    input  logic                                                  i_meas,
    input  logic                                                  i_first,
    input  logic [    tol_pkg::ROUND_W-1:0]                       i_round,
    input  logic [             CARRY_W-1:0]                       i_index,
    input  logic [    tol_pkg::QUBIT_W-1:0]                       i_base,
    input  logic [    tol_pkg::QUBIT_W-1:0]                       i_remaining,
    input  logic [            OFFSET_W-1:0]                       i_offset,
    input  logic                                                  i_straddle,
    input  logic [              WORD_W-1:0]                       i_word,
    input  logic [     tol_pkg::SLOT_W-1:0]                       i_slot,
    input  logic [tol_pkg::RING_ROUNDS-1:0]                       i_erased,
    input  logic [               BANKS-1:0][8*tol_pkg::LLR_W-1:0] i_bank_data,
    input  logic [               ROW_W-1:0]                       i_row_data,
    input  logic                                                  i_load_start,
    input  logic                                                  i_carry_valid,
    input  logic [             CARRY_W-1:0]                       i_carry_index,
    input  logic [               NLANE-1:0]                       i_carry_bits,
    output logic                                                  o_busy,
    output logic [                     2:0]                       o_inflight,
    output logic                                                  o_push,
    output logic                                                  o_meas,
    output logic [    tol_pkg::ROUND_W-1:0]                       o_round,
    output logic [    tol_pkg::QUBIT_W-1:0]                       o_base,
    output logic [               NLANE-1:0][  tol_pkg::LLR_W-1:0] o_prior,
    output logic [               NLANE-1:0]                       o_det,
    output logic [               NLANE-1:0]                       o_lane
);

  // outputs are left undriven and become free inputs of the proof

endmodule

module tol_window_fifo #(
    parameter  int unsigned NLANE   = tol_pkg::NLANE,
    localparam int unsigned LEVEL_W = tol_pkg::LOAD_LEVEL_W
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_run,
    input  logic                                                     i_valid,
    input  logic                                                     i_meas,
    input  logic          [tol_pkg::ROUND_W-1:0]                     i_round,
    input  logic          [tol_pkg::QUBIT_W-1:0]                     i_base,
    input  logic          [           NLANE-1:0][tol_pkg::LLR_W-1:0] i_prior,
    input  logic          [           NLANE-1:0]                     i_det,
    input  logic          [           NLANE-1:0]                     i_lane,
    output logic          [         LEVEL_W-1:0]                     o_level,
    output logic                                                     o_valid,
    input  logic                                                     i_ready,
    output logic                                                     o_meas,
    output logic          [tol_pkg::ROUND_W-1:0]                     o_round,
    output logic          [tol_pkg::QUBIT_W-1:0]                     o_base,
    output tol_pkg::llr_t [           NLANE-1:0]                     o_prior,
    output logic          [           NLANE-1:0]                     o_det,
    output logic          [           NLANE-1:0]                     o_lane
);

  // outputs are left undriven and become free inputs of the proof

endmodule

module tol_window_readout #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    parameter bit TYPE = 1'b0,
    localparam int unsigned CARRY_W = tol_pkg::carry_w(M_MAX, NLANE)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    input  logic                                         i_start,
    input  logic                  [tol_pkg::ROUND_W-1:0] i_commit,
    input  logic                  [tol_pkg::QUBIT_W-1:0] i_n,
    input  logic                  [  tol_pkg::CHECK_W:0] i_m,
    output logic                                         o_busy,
    output logic                                         o_rd_valid,
    input  logic                                         i_rd_ready,
    output logic                                         o_rd_meas,
    output logic                  [tol_pkg::ROUND_W-1:0] o_rd_round,
    output logic                  [tol_pkg::QUBIT_W-1:0] o_rd_base,
    input  logic                                         i_rd_valid,
    input  logic                  [           NLANE-1:0] i_rd_bits,
    output logic                                         o_word_valid,
    output tol_pkg::commit_word_t                        o_word,
    output logic                                         o_carry_valid,
    output logic                  [         CARRY_W-1:0] o_carry_index,
    output logic                  [           NLANE-1:0] o_carry_bits
);

  // outputs are left undriven and become free inputs of the proof

endmodule

module tol_window_queue (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  logic                        i_restart,
    input  logic [  tol_pkg::SEQ_W-1:0] i_base,
    input  logic [ tol_pkg::SLOT_W-1:0] i_base_slot,
    input  logic [  tol_pkg::SEQ_W-1:0] i_closed,
    input  logic [tol_pkg::CYCLE_W-1:0] i_stamp      [tol_pkg::RING_ROUNDS],
    input  logic [tol_pkg::ROUND_W-1:0] i_w,
    input  logic [tol_pkg::ROUND_W-1:0] i_c,
    input  logic [                15:0] i_bound,
    input  logic [                15:0] i_zero_cost,
    input  logic                        i_drain_valid,
    input  logic [  tol_pkg::SEQ_W-1:0] i_drain_end,
    input  logic [tol_pkg::CYCLE_W-1:0] i_deadline,
    output logic [tol_pkg::CYCLE_W-1:0] o_queue_limit
);

  // outputs are left undriven and become free inputs of the proof

endmodule
