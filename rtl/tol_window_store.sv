// =============================================================================
// tol_window_store.sv : round storage and load sequencer of one type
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

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned LLR_W = tol_pkg::LLR_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned BEAT_W = tol_pkg::BEAT_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned BEAT_LANES = 8;
  localparam int unsigned SAMPLES = N_MAX + M_MAX;
  localparam int unsigned BEATS = (SAMPLES + BEAT_LANES - 1) / BEAT_LANES;
  localparam int unsigned DEPTH = ROUNDS * SLOT_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_DATA_W = BEAT_LANES * LLR_W;
  localparam int unsigned LANE_SHIFT = $clog2(NLANE);
  localparam int unsigned WORD_SHIFT = $clog2(WORD_LANES);
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned MEAS_BEATS = tol_pkg::load_beats(M_MAX, NLANE);
  localparam int unsigned DATA_BEATS = tol_pkg::load_beats(N_MAX, NLANE);
  localparam int unsigned INDEX_W = $clog2(
      ((DATA_BEATS > MEAS_BEATS) ? DATA_BEATS : MEAS_BEATS) + 1
  );
  localparam int unsigned SAMPLE_W = $clog2(SAMPLES + NLANE);
  localparam int unsigned FIFO_DEPTH = tol_pkg::LOAD_FIFO_DEPTH;

  typedef logic [BANK_DATA_W-1:0] bank_word_t;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((NLANE & (NLANE - 1)) != 0 || NLANE > 64 || NLANE < 1) begin : g_bad_lanes
    $fatal(1, "tol_window_store: NLANE %0d must be a power of two up to 64", NLANE);
  end
  if (BEATS > (1 << tol_pkg::BEAT_W) || N_MAX >= (1 << QUBIT_W) || SAMPLES >= (1 << SAMPLE_W))
  begin : g_bad_samples
    $fatal(1, "tol_window_store: N_MAX %0d, M_MAX %0d out of range", N_MAX, M_MAX);
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================
  // Ring writes and the beat bitmap run one cycle behind the item, so the
  // macro pins are driven from flops. A window reads a round at the earliest
  // two cycles after the round closed, one cycle after its last write.
  logic [     ADDR_W-1:0] wr_addr;
  logic [     WORD_W-1:0] wr_word;
  logic [     ADDR_W-1:0] wr_addr_r;
  logic [BANK_DATA_W-1:0] wr_data_r;
  logic                   beat_valid_r;
  logic [     BEAT_W-1:0] beat_r;
  logic                   open_r;
  logic                   close_r;
  logic [     SLOT_W-1:0] close_slot_r;

  assign wr_word = WORD_W'(i_wr_beat >> BANK_SHIFT);
  assign wr_addr = ADDR_W'(i_wr_slot) * ADDR_W'(SLOT_WORDS) + ADDR_W'(wr_word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      open_r       <= 1'b0;
      close_r      <= 1'b0;
    end else begin
      beat_valid_r <= i_wr_valid;
      open_r       <= i_open;
      close_r      <= i_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wr_addr_r <= wr_addr;
      wr_data_r <= bank_word_t'(i_wr_llr);
      beat_r    <= i_wr_beat;
    end
    if (i_close) begin
      close_slot_r <= i_close_slot;
    end
  end

  // ===========================================================================
  // Open round beat bitmap
  // ===========================================================================
  // A close in the cycle of an opening beat belongs to the round before it,
  // otherwise the close includes the beat of its own cycle.
  logic [ROW_W-1:0] open_bits_r;
  logic [ROW_W-1:0] beat_bits;
  logic [ROW_W-1:0] close_bits;

  assign beat_bits  = beat_valid_r ? ({{(ROW_W - 1) {1'b0}}, 1'b1} << beat_r) : '0;
  assign close_bits = open_r ? open_bits_r : (open_bits_r | beat_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bits_r <= '0;
    end else if (open_r) begin
      open_bits_r <= beat_bits;
    end else begin
      open_bits_r <= open_bits_r | beat_bits;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Missing beats are never zero-filled. Each closed round stores its beat
  // bitmap, and the load masks the beats that never arrived.
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [SLOT_W-1:0] rd_slot;
  logic [ BANKS-1:0] bank_wr;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_hit;
    logic wr_en_r;

    if (BANKS > 1) begin : g_select
      assign bank_hit = (32'(i_wr_beat[BANK_SHIFT-1:0]) == $unsigned(bank));
    end else begin : g_single
      assign bank_hit = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_en_r <= 1'b0;
      end else begin
        wr_en_r <= i_wr_valid && bank_hit;
      end
    end

    assign bank_wr[bank] = wr_en_r;

    tol_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BANK_DATA_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(o_bank_data[bank]),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_data_r)
    );
  end

  tol_ram_1r1w #(
      .DEPTH(ROUNDS),
      .WIDTH(ROW_W)
  ) u_row_ram (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_slot),
      .o_rd_data(o_row_data),
      .i_wr_en  (close_r),
      .i_wr_addr(close_slot_r),
      .i_wr_data(close_bits)
  );

  // ===========================================================================
  // Geometry
  // ===========================================================================
  logic [INDEX_W-1:0] data_beats_r;
  logic [INDEX_W-1:0] meas_beats_r;

  always_ff @(posedge i_clk) begin
    data_beats_r <= INDEX_W'((32'(i_n) + NLANE - 1) >> LANE_SHIFT);
    meas_beats_r <= INDEX_W'((32'(i_m) + NLANE - 1) >> LANE_SHIFT);
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Every window first replays the ancilla beats of round b-1 with the output
  // suppressed (pre-pass), which leaves m(j, b-1) in the syndrome register and
  // the word that the first ancilla beat straddles in the previous-word
  // register.
  logic                active_r;
  logic                pre_r;
  logic                meas_r;
  logic [ ROUND_W-1:0] round_r;
  logic [ ROUND_W-1:0] rounds_left_r;
  logic [  SLOT_W-1:0] slot_r;
  logic [  ADDR_W-1:0] slot_base_r;
  logic [ INDEX_W-1:0] index_r;
  logic [SAMPLE_W-1:0] sample_r;
  logic [  WORD_W-1:0] word_r;
  logic [  ADDR_W-1:0] rd_addr_r;
  logic                active_nxt;
  logic                pre_nxt;
  logic                meas_nxt;
  logic [ ROUND_W-1:0] round_nxt;
  logic [ ROUND_W-1:0] rounds_left_nxt;
  logic [  SLOT_W-1:0] slot_nxt;
  logic [  ADDR_W-1:0] slot_base_nxt;
  logic [ INDEX_W-1:0] index_nxt;
  logic [SAMPLE_W-1:0] sample_nxt;
  logic [  WORD_W-1:0] word_nxt;
  logic [  ADDR_W-1:0] rd_addr_nxt;
  logic                issue;
  logic                issue_push;
  logic                credit;
  logic                data_end;
  logic                round_end;
  logic [ QUBIT_W-1:0] base;
  logic [ QUBIT_W-1:0] remaining;
  logic [  SLOT_W-1:0] previous_slot;
  logic                start_pre;
  logic [  SLOT_W-1:0] start_slot;
  logic [ INDEX_W-1:0] start_index;
  logic [SAMPLE_W-1:0] start_sample;
  logic [  ADDR_W-1:0] start_base;
  logic [  WORD_W-1:0] start_word;
  logic [  ADDR_W-1:0] next_base;
  logic [SAMPLE_W-1:0] step_sample;
  logic [  WORD_W-1:0] step_word;
  logic [  WORD_W-1:0] meas_word;
  logic [  WORD_W-1:0] round_word;

  function automatic logic [SLOT_W-1:0] slot_next(input logic [SLOT_W-1:0] slot);
    return (32'(slot) == ROUNDS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [ADDR_W-1:0] base_next(input logic [ADDR_W-1:0] slot_base);
    return (32'(slot_base) == DEPTH - SLOT_WORDS) ? '0 : slot_base + ADDR_W'(SLOT_WORDS);
  endfunction

  // word of the last lane of a beat, the ancillas of the last word clamped
  function automatic logic [WORD_W-1:0] word_of(input logic [SAMPLE_W-1:0] sample);
    logic [SAMPLE_W-1:0] full;
    full = (sample + SAMPLE_W'(NLANE - 1)) >> WORD_SHIFT;
    return (32'(full) >= SLOT_WORDS) ? WORD_W'(SLOT_WORDS - 1) : WORD_W'(full);
  endfunction

  assign data_end = !meas_r && (index_r == data_beats_r - 1'b1);
  assign round_end = meas_r ? (index_r == meas_beats_r - 1'b1) : (data_end && (meas_beats_r == '0));

  assign base = QUBIT_W'(32'(index_r) << LANE_SHIFT);
  assign remaining = (meas_r ? i_m : i_n) - base;

  // Reads are issued only against free FIFO entries, so the load pipeline
  // never stalls and a full FIFO is never pushed.
  assign credit = (32'(i_level) + 32'(i_inflight)) < FIFO_DEPTH;
  assign issue = active_r && (pre_r || credit) && i_rst_n;
  assign issue_push = issue && !pre_r;
  assign rd_en = issue;
  assign rd_addr = rd_addr_r;
  assign rd_slot = slot_r;

  // first beat of a load, from registered inputs only
  assign previous_slot = (i_load_slot == '0) ? SLOT_W'(ROUNDS - 1) : i_load_slot - 1'b1;
  assign start_pre = !i_load_first && (meas_beats_r != '0);
  assign start_slot = start_pre ? previous_slot : i_load_slot;
  assign start_index = start_pre ? data_beats_r - 1'b1 : '0;
  assign start_sample = SAMPLE_W'(32'(start_index) << LANE_SHIFT);
  assign start_base = ADDR_W'(start_slot) * ADDR_W'(SLOT_WORDS);
  assign start_word = word_of(start_sample);

  // next beat of a load
  assign next_base = base_next(slot_base_r);
  assign step_sample = sample_r + SAMPLE_W'(NLANE);
  assign step_word = word_of(step_sample);
  assign meas_word = word_of(SAMPLE_W'(i_n));
  assign round_word = word_of('0);

  // The read address is registered for the next beat, and every candidate
  // sum is formed ahead of the selection, which keeps the macro address
  // pins behind flops.
  always_comb begin
    active_nxt      = active_r;
    pre_nxt         = pre_r;
    meas_nxt        = meas_r;
    round_nxt       = round_r;
    rounds_left_nxt = rounds_left_r;
    slot_nxt        = slot_r;
    slot_base_nxt   = slot_base_r;
    index_nxt       = index_r;
    sample_nxt      = sample_r;
    word_nxt        = word_r;
    rd_addr_nxt     = rd_addr_r;

    if (i_load_start) begin
      active_nxt      = 1'b1;
      pre_nxt         = start_pre;
      meas_nxt        = 1'b0;
      round_nxt       = '0;
      rounds_left_nxt = i_load_length - 1'b1;
      slot_nxt        = start_slot;
      slot_base_nxt   = start_base;
      index_nxt       = start_index;
      sample_nxt      = start_sample;
      word_nxt        = start_word;
      rd_addr_nxt     = start_base + ADDR_W'(start_word);
    end else if (issue) begin
      if (round_end) begin
        meas_nxt   = 1'b0;
        index_nxt  = '0;
        sample_nxt = '0;
        word_nxt   = round_word;
        if (pre_r) begin
          pre_nxt       = 1'b0;
          slot_nxt      = slot_next(slot_r);
          slot_base_nxt = next_base;
          rd_addr_nxt   = next_base + ADDR_W'(round_word);
        end else if (rounds_left_r == '0) begin
          active_nxt  = 1'b0;
          rd_addr_nxt = slot_base_r + ADDR_W'(round_word);
        end else begin
          round_nxt       = round_r + 1'b1;
          rounds_left_nxt = rounds_left_r - 1'b1;
          slot_nxt        = slot_next(slot_r);
          slot_base_nxt   = next_base;
          rd_addr_nxt     = next_base + ADDR_W'(round_word);
        end
      end else if (data_end) begin
        meas_nxt    = 1'b1;
        index_nxt   = '0;
        sample_nxt  = SAMPLE_W'(32'(i_n));
        word_nxt    = meas_word;
        rd_addr_nxt = slot_base_r + ADDR_W'(meas_word);
      end else begin
        index_nxt   = index_r + 1'b1;
        sample_nxt  = step_sample;
        word_nxt    = step_word;
        rd_addr_nxt = slot_base_r + ADDR_W'(step_word);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      active_r <= 1'b0;
      pre_r    <= 1'b0;
      meas_r   <= 1'b0;
    end else begin
      active_r <= active_nxt;
      pre_r    <= pre_nxt;
      meas_r   <= meas_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    round_r       <= round_nxt;
    rounds_left_r <= rounds_left_nxt;
    slot_r        <= slot_nxt;
    slot_base_r   <= slot_base_nxt;
    index_r       <= index_nxt;
    sample_r      <= sample_nxt;
    word_r        <= word_nxt;
    rd_addr_r     <= rd_addr_nxt;
  end

  // ===========================================================================
  // Read beat to the load stages
  // ===========================================================================
  logic [OFFSET_W-1:0] offset;

  if (WORD_SHIFT > 0) begin : g_offset
    assign offset = sample_r[WORD_SHIFT-1:0];
  end else begin : g_no_offset
    assign offset = '0;
  end

  assign o_active    = active_r;
  assign o_issue     = issue;
  assign o_push      = issue_push;
  assign o_meas      = meas_r;
  assign o_first     = (round_r == '0) && !pre_r;
  assign o_round     = round_r;
  assign o_index     = meas_r ? CARRY_W'(index_r) : '0;
  assign o_base      = base;
  assign o_remaining = remaining;
  assign o_offset    = offset;
  assign o_straddle  = (32'(offset) + NLANE) > WORD_LANES;
  assign o_word      = word_r;
  assign o_slot      = slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [SAMPLE_W-1:0] word_full;

  assign word_full = (sample_r + SAMPLE_W'(NLANE - 1)) >> WORD_SHIFT;

  property p_occupancy;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (32'(i_level) + 32'(i_inflight)) <= FIFO_DEPTH;
  endproperty
  property p_start_length;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_load_start |-> (i_load_length != '0) && (data_beats_r != '0);
  endproperty
  property p_start_between_loads;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_load_start |-> !active_r;
  endproperty
  property p_write_in_round;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_wr_valid |-> (32'(i_wr_beat) < BEATS);
  endproperty
  property p_word_range;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      issue && (32'(word_full) >= SLOT_WORDS) |-> meas_r;
  endproperty
  property p_geometry;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) (32'(i_n) <= N_MAX) && (32'(i_m) <= M_MAX);
  endproperty
  property p_read_address;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) issue |-> (word_r == word_of(
        sample_r
    )) && (rd_addr_r == slot_base_r + ADDR_W'(word_r));
  endproperty
  property p_word_write_read;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      issue && (bank_wr != '0) |-> (wr_addr_r != rd_addr_r);
  endproperty
  property p_bitmap_write_read;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) issue && close_r |-> (close_slot_r != rd_slot);
  endproperty
  a_occupancy :
  assert property (p_occupancy);
  a_start_length :
  assert property (p_start_length);
  a_start_between_loads :
  assert property (p_start_between_loads);
  a_write_in_round :
  assert property (p_write_in_round);
  a_word_range :
  assert property (p_word_range);
  a_geometry :
  assert property (p_geometry);
  a_read_address :
  assert property (p_read_address);
  a_word_write_read :
  assert property (p_word_write_read);
  a_bitmap_write_read :
  assert property (p_bitmap_write_read);
`endif

endmodule
