// =============================================================================
// tol_window_stubs.sv : free-output stand-ins for the ring and readout
// =============================================================================

module tol_window_ring #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    localparam int unsigned CARRY_W = ((M_MAX + NLANE - 1) / NLANE > 1) ? $clog2(
        (M_MAX + NLANE - 1) / NLANE
    ) : 1
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_run,
    input  logic          [    tol_pkg::QUBIT_W-1:0]                     i_n,
    input  logic          [      tol_pkg::CHECK_W:0]                     i_m,
    input  logic                                                         i_wr_valid,
    input  logic          [     tol_pkg::SLOT_W-1:0]                     i_wr_slot,
    input  logic          [     tol_pkg::BEAT_W-1:0]                     i_wr_beat,
    input  logic          [                     7:0][tol_pkg::LLR_W-1:0] i_wr_llr,
    input  logic                                                         i_open,
    input  logic                                                         i_close,
    input  logic          [     tol_pkg::SLOT_W-1:0]                     i_close_slot,
    input  logic          [tol_pkg::RING_ROUNDS-1:0]                     i_erased,
    input  logic                                                         i_load_start,
    input  logic          [     tol_pkg::SLOT_W-1:0]                     i_load_slot,
    input  logic          [    tol_pkg::ROUND_W-1:0]                     i_load_length,
    input  logic                                                         i_load_first,
    output logic                                                         o_load_busy,
    output logic                                                         o_ld_valid,
    input  logic                                                         i_ld_ready,
    output logic                                                         o_ld_meas,
    output logic          [    tol_pkg::ROUND_W-1:0]                     o_ld_round,
    output logic          [    tol_pkg::QUBIT_W-1:0]                     o_ld_base,
    output tol_pkg::llr_t [               NLANE-1:0]                     o_ld_prior,
    output logic          [               NLANE-1:0]                     o_ld_det,
    output logic          [               NLANE-1:0]                     o_ld_lane,
    input  logic                                                         i_carry_valid,
    input  logic          [             CARRY_W-1:0]                     i_carry_index,
    input  logic          [               NLANE-1:0]                     i_carry_bits
);

  // outputs are left undriven and become free inputs of the proof

endmodule

module tol_window_readout #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    parameter bit TYPE = 1'b0,
    localparam int unsigned CARRY_W = ((M_MAX + NLANE - 1) / NLANE > 1) ? $clog2(
        (M_MAX + NLANE - 1) / NLANE
    ) : 1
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
