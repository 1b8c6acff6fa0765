// =============================================================================
// tol_window_load.sv : engine load stages of one type
// =============================================================================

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

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned LLR_W = tol_pkg::LLR_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned BEAT_LANES = 8;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_LANES);
  localparam int unsigned MEAS_BEATS = tol_pkg::load_beats(M_MAX, NLANE);
  localparam int unsigned START_W = WORD_SHIFT + 1;
  localparam int unsigned SPAN = 2 * WORD_LANES;

  typedef logic [SPAN-1:0][LLR_W-1:0] span_t;

  // ===========================================================================
  // Stage 1: RAM read, erase missing beats
  // ===========================================================================
  logic                             p1_valid_r;
  logic                             p1_push_r;
  logic                             p1_meas_r;
  logic                             p1_first_r;
  logic [   ROUND_W-1:0]            p1_round_r;
  logic [   CARRY_W-1:0]            p1_index_r;
  logic [   QUBIT_W-1:0]            p1_base_r;
  logic [   QUBIT_W-1:0]            p1_remaining_r;
  logic [  OFFSET_W-1:0]            p1_offset_r;
  logic                             p1_straddle_r;
  logic [    WORD_W-1:0]            p1_word_r;
  logic                             p1_erased_r;
  logic [     BANKS-1:0]            word_beats;
  logic [WORD_LANES-1:0][LLR_W-1:0] masked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      p1_valid_r <= 1'b0;
      p1_push_r  <= 1'b0;
    end else begin
      p1_valid_r <= i_issue;
      p1_push_r  <= i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      p1_meas_r      <= i_meas;
      p1_first_r     <= i_first;
      p1_round_r     <= i_round;
      p1_index_r     <= i_index;
      p1_base_r      <= i_base;
      p1_remaining_r <= i_remaining;
      p1_offset_r    <= i_offset;
      p1_straddle_r  <= i_straddle;
      p1_word_r      <= i_word;
      p1_erased_r    <= i_erased[i_slot];
    end
  end

  // An erased round keeps the bitmap of an older round in its slot.
  assign word_beats = p1_erased_r ? '0 : i_row_data[32'(p1_word_r)*BANKS+:BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned lane = 0; lane < BEAT_LANES; lane++) begin
        masked[bank*BEAT_LANES+lane] = word_beats[bank] ? i_bank_data[bank][lane*LLR_W+:LLR_W] : '0;
      end
    end
  end

  // ===========================================================================
  // Stage 2: align lanes across two words
  // ===========================================================================
  logic                             p2_valid_r;
  logic                             p2_push_r;
  logic                             p2_meas_r;
  logic                             p2_first_r;
  logic [   ROUND_W-1:0]            p2_round_r;
  logic [   CARRY_W-1:0]            p2_index_r;
  logic [   QUBIT_W-1:0]            p2_base_r;
  logic [   QUBIT_W-1:0]            p2_remaining_r;
  logic [  OFFSET_W-1:0]            p2_offset_r;
  logic                             p2_straddle_r;
  logic [WORD_LANES-1:0][LLR_W-1:0] p2_word_r;
  logic [WORD_LANES-1:0][LLR_W-1:0] prev_word_r;
  logic [   START_W-1:0]            start;
  logic [     NLANE-1:0][LLR_W-1:0] aligned;
  logic [     NLANE-1:0]            lane_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      p2_valid_r <= 1'b0;
      p2_push_r  <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
      p2_push_r  <= p1_push_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_meas_r      <= p1_meas_r;
      p2_first_r     <= p1_first_r;
      p2_round_r     <= p1_round_r;
      p2_index_r     <= p1_index_r;
      p2_base_r      <= p1_base_r;
      p2_remaining_r <= p1_remaining_r;
      p2_offset_r    <= p1_offset_r;
      p2_straddle_r  <= p1_straddle_r;
      p2_word_r      <= masked;
    end
    if (p2_valid_r) begin
      prev_word_r <= p2_word_r;
    end
  end

  // A beat that straddles starts in the previous word, otherwise in the
  // current one. The shift is a logarithmic lane shifter over both words.
  assign start = p2_straddle_r ? START_W'(p2_offset_r) : START_W'(32'(p2_offset_r) + WORD_LANES);

  always_comb begin
    logic [SPAN-1:0][LLR_W-1:0] level;
    level = span_t'({p2_word_r, prev_word_r});
    for (int unsigned bit_index = 0; bit_index < START_W; bit_index++) begin
      if (start[bit_index]) begin
        level = level >> ((1 << bit_index) * LLR_W);
      end
    end
    aligned = level[NLANE-1:0];
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      lane_valid[lane] = 32'(p2_remaining_r) > lane;
    end
  end

  // ===========================================================================
  // Stage 3: priors and detectors
  // ===========================================================================
  logic                             p3_valid_r;
  logic                             p3_push_r;
  logic                             p3_meas_r;
  logic                             p3_first_r;
  logic [   ROUND_W-1:0]            p3_round_r;
  logic [   CARRY_W-1:0]            p3_index_r;
  logic [   QUBIT_W-1:0]            p3_base_r;
  logic [     NLANE-1:0][LLR_W-1:0] p3_llr_r;
  logic [     NLANE-1:0]            p3_lane_r;
  logic [MEAS_BEATS-1:0][NLANE-1:0] syndrome_r;
  logic [MEAS_BEATS-1:0][NLANE-1:0] carry_r;
  logic [     NLANE-1:0]            syndrome;
  logic [     NLANE-1:0]            previous;
  logic [     NLANE-1:0]            carry_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      p3_valid_r <= 1'b0;
      p3_push_r  <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
      p3_push_r  <= p2_push_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_meas_r  <= p2_meas_r;
      p3_first_r <= p2_first_r;
      p3_round_r <= p2_round_r;
      p3_index_r <= p2_index_r;
      p3_base_r  <= p2_base_r;
      p3_llr_r   <= aligned;
      p3_lane_r  <= lane_valid;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      syndrome[lane] = p3_lane_r[lane] && p3_llr_r[lane][LLR_W-1];
    end
  end

  assign previous = syndrome_r[p3_index_r];
  assign carry_in = p3_first_r ? carry_r[p3_index_r] : '0;

  // The syndrome and carry words are packed registers, because synthesis
  // rounds a memory inferred from an array up to a power of two words.

  // syndrome of the previous round
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < MEAS_BEATS; index++) begin
      if (i_load_start) begin
        syndrome_r[index] <= '0;
      end else if (p3_valid_r && p3_meas_r && (32'(p3_index_r) == index)) begin
        syndrome_r[index] <= syndrome;
      end
    end
  end

  // carry-in from the previous readout
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < MEAS_BEATS; index++) begin
      if (!i_rst_n || !i_run) begin
        carry_r[index] <= '0;
      end else if (i_carry_valid && (32'(i_carry_index) == index)) begin
        carry_r[index] <= i_carry_bits;
      end
    end
  end

  // ===========================================================================
  // Load beat
  // ===========================================================================
  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      logic [LLR_W-1:0] value;
      value = p3_llr_r[lane];
      if (!p3_lane_r[lane]) begin
        o_prior[lane] = '0;
      end else if (p3_meas_r && value[LLR_W-1]) begin
        o_prior[lane] = -value;
      end else begin
        o_prior[lane] = value;
      end
    end
  end

  assign o_push     = p3_push_r;
  assign o_meas     = p3_meas_r;
  assign o_round    = p3_round_r;
  assign o_base     = p3_base_r;
  assign o_det      = p3_meas_r ? (syndrome ^ previous ^ carry_in) & p3_lane_r : '0;
  assign o_lane     = p3_lane_r;
  assign o_inflight = 3'(p1_push_r) + 3'(p2_push_r) + 3'(p3_push_r);
  assign o_busy     = p1_valid_r || p2_valid_r || p3_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_push_issued;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_push |-> i_issue;
  endproperty
  property p_push_in_stages;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (!p1_push_r || p1_valid_r) && (!p2_push_r || p2_valid_r) && (!p3_push_r || p3_valid_r);
  endproperty
  property p_carry_index;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_carry_valid |-> (32'(i_carry_index) < MEAS_BEATS);
  endproperty
  a_push_issued :
  assert property (p_push_issued);
  a_push_in_stages :
  assert property (p_push_in_stages);
  a_carry_index :
  assert property (p_carry_index);
`endif

endmodule
