// =============================================================================
// tol_window_rounds.sv : item decode and round records of the ring
// =============================================================================

module tol_window_rounds #(
    parameter int unsigned N_MAX       = tol_pkg::N_MAX,
    parameter int unsigned M_MAX       = tol_pkg::M_MAX,
    parameter int unsigned LLR_LATENCY = 14
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_run,
    input  logic                                           i_item_valid,
    // The ring takes the beat index, and tol_gkp_llr has applied the erase mask.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::item_head_t                            i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [    tol_pkg::QUBIT_W-1:0] i_n,
    input  logic                [      tol_pkg::CHECK_W:0] i_m_x,
    input  logic                [      tol_pkg::CHECK_W:0] i_m_z,
    output logic                                           o_beat_x,
    output logic                                           o_beat_z,
    output logic                                           o_open,
    output logic                                           o_close,
    output logic                                           o_new_round,
    output logic                [     tol_pkg::SLOT_W-1:0] o_skipped,
    output logic                                           o_drain,
    output logic                [     tol_pkg::SLOT_W-1:0] o_beat_slot,
    output logic                [     tol_pkg::SLOT_W-1:0] o_close_slot,
    output logic                [      tol_pkg::SEQ_W-1:0] o_created,
    output logic                [      tol_pkg::SEQ_W-1:0] o_closed,
    output logic                [tol_pkg::RING_ROUNDS-1:0] o_erased,
    output logic                [    tol_pkg::CYCLE_W-1:0] o_stamp     [tol_pkg::RING_ROUNDS],
    output logic                [      tol_pkg::TAG_W-1:0] o_tag       [tol_pkg::RING_ROUNDS]
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned QUIET = LLR_LATENCY + 2;
  localparam int unsigned QUIET_W = $clog2(QUIET + 1);
  localparam int unsigned BEATS_W = $clog2(2 * ((N_MAX + M_MAX + 7) / 8) + 1);

  // ===========================================================================
  // Items
  // ===========================================================================
  // Items of the old stream still inside tol_ingest and tol_gkp_llr when i_run
  // falls arrive up to LLR_LATENCY + 1 cycles later. Items are ignored for
  // LLR_LATENCY + 2 cycles after i_run rises, which is less than the three
  // cycles of tol_ingest plus LLR_LATENCY that the first item of a new stream
  // needs.
  logic [QUIET_W-1:0] quiet_r;
  logic               item_ok;
  logic               is_beat;
  logic               is_close;
  logic               is_erased;
  logic               is_drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      quiet_r <= '0;
    end else if (32'(quiet_r) < QUIET) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  assign item_ok   = i_item_valid && i_run && (32'(quiet_r) == QUIET);
  assign is_beat   = item_ok && (i_head.kind == tol_pkg::ITEM_BEAT);
  assign is_close  = item_ok && (i_head.kind == tol_pkg::ITEM_CLOSE);
  assign is_erased = item_ok && (i_head.kind == tol_pkg::ITEM_ERASED);
  assign is_drain  = item_ok && (i_head.kind == tol_pkg::ITEM_DRAIN);

  // ===========================================================================
  // Open and close
  // ===========================================================================
  // A beat with no round open, or with another tag than the open round, opens
  // the next round. The open round closes on its last beat, on ITEM_CLOSE, or
  // when a beat of another round, an erased round or the drain point follows.
  // Consecutive received rounds never share a tag, because every advance and
  // resynchronization moves the tag. An opening beat in a later slot than the
  // next free one implies erased rounds for the slots it skips, with the tags
  // before its own and its stamp.
  logic [  SEQ_W-1:0] created_r;
  logic [ SLOT_W-1:0] created_slot_r;
  logic [  SEQ_W-1:0] closed_r;
  logic               open_r;
  logic [ SLOT_W-1:0] open_slot_r;
  logic [  TAG_W-1:0] open_tag_r;
  logic [BEATS_W-1:0] open_beats_r;
  logic [BEATS_W-1:0] round_beats_r;
  logic [CYCLE_W-1:0] last_stamp_r;
  logic [CYCLE_W-1:0] stamp_r        [ROUNDS];
  logic [  TAG_W-1:0] tag_r          [ROUNDS];
  logic [ ROUNDS-1:0] erased_r;
  logic               beat_opens;
  logic               beat_complete;
  logic               close_implied;
  logic               close_round;
  logic               new_round;
  logic [CYCLE_W-1:0] close_stamp;
  logic [  SEQ_W-1:0] closed_step;
  logic [ SLOT_W-1:0] skipped;
  logic [ ROUNDS-1:0] from_created_r;
  logic [ ROUNDS-1:0] below_open;
  logic [ ROUNDS-1:0] skip_fill;
  logic [  TAG_W-1:0] lap_tag;
  logic [  TAG_W-1:0] last_lap_tag;

  always_ff @(posedge i_clk) begin
    round_beats_r <= BEATS_W'((32'(i_n) + 32'(i_m_x) + 7) >> 3)
        + BEATS_W'((32'(i_n) + 32'(i_m_z) + 7) >> 3);
  end

  assign beat_opens    = is_beat && (!open_r || (i_head.tag != open_tag_r));
  assign close_implied = open_r && (beat_opens || is_erased || is_drain);
  assign beat_complete = is_beat && ((beat_opens ? '0 : open_beats_r) + 1'b1 == round_beats_r);
  assign close_round   = close_implied || (is_close && open_r) || (beat_complete && !beat_opens);
  assign new_round     = beat_opens || is_erased;
  assign close_stamp   = close_implied ? last_stamp_r : i_head.stamp;
  assign skipped       = beat_opens ? tol_pkg::slot_distance(i_head.slot, created_slot_r) : '0;
  assign closed_step   = SEQ_W'(close_round) + SEQ_W'(is_erased) + SEQ_W'(skipped);

  // skipped slots, from the next free slot up to the opening beat's slot
  assign below_open    = ~tol_pkg::slot_from(i_head.slot);

  always_comb begin
    if (!beat_opens) begin
      skip_fill = '0;
    end else if (i_head.slot >= created_slot_r) begin
      skip_fill = from_created_r & below_open;
    end else begin
      skip_fill = from_created_r | below_open;
    end
  end

  // A skipped slot at or below the opening beat's slot is in its lap of the
  // ring, a higher one in the lap before.
  assign lap_tag      = i_head.tag - TAG_W'(i_head.slot);
  assign last_lap_tag = lap_tag - TAG_W'(ROUNDS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      created_r      <= '0;
      created_slot_r <= '0;
      from_created_r <= '1;
      closed_r       <= '0;
      open_r         <= 1'b0;
    end else begin
      if (new_round) begin
        created_r      <= created_r + 1'b1 + SEQ_W'(skipped);
        created_slot_r <= tol_pkg::slot_next(i_head.slot);
        from_created_r <= tol_pkg::slot_from(tol_pkg::slot_next(i_head.slot));
      end
      closed_r <= closed_r + closed_step;
      if (beat_opens) begin
        open_r <= 1'b1;
      end else if (close_round) begin
        open_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Round records
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (beat_opens) begin
      open_slot_r <= i_head.slot;
      open_tag_r  <= i_head.tag;
    end
    if (is_beat) begin
      open_beats_r <= (beat_opens ? '0 : open_beats_r) + 1'b1;
      last_stamp_r <= i_head.stamp;
    end
    for (int unsigned slot = 0; slot < ROUNDS; slot++) begin
      if (skip_fill[slot]) begin
        tag_r[slot]    <= ((slot <= 32'(i_head.slot)) ? lap_tag : last_lap_tag) + TAG_W'(slot);
        erased_r[slot] <= 1'b1;
        stamp_r[slot]  <= i_head.stamp;
      end
    end
    if (new_round) begin
      tag_r[i_head.slot]    <= i_head.tag;
      erased_r[i_head.slot] <= is_erased;
    end
    if (is_erased) begin
      stamp_r[i_head.slot] <= i_head.stamp;
    end
    if (close_round) begin
      stamp_r[open_slot_r] <= close_stamp;
    end
  end

  assign o_beat_x     = is_beat && !i_head.typ;
  assign o_beat_z     = is_beat && i_head.typ;
  assign o_open       = beat_opens;
  assign o_close      = close_round;
  assign o_drain      = is_drain;
  assign o_new_round  = new_round;
  assign o_skipped    = skipped;
  assign o_beat_slot  = beat_opens ? i_head.slot : open_slot_r;
  assign o_close_slot = open_slot_r;
  assign o_created    = created_r;
  assign o_closed     = closed_r;
  assign o_erased     = erased_r;
  assign o_stamp      = stamp_r;
  assign o_tag        = tag_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_kind;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      item_ok |-> (i_head.kind != tol_pkg::ITEM_OPEN);
  endproperty
  property p_close_open;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) is_close |-> open_r;
  endproperty
  property p_item_slot;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) is_erased |-> (i_head.slot == created_slot_r);
  endproperty
  property p_slot_range;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) new_round |-> (32'(i_head.slot) < ROUNDS);
  endproperty
  property p_skip_limit;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(skipped) < 15;
  endproperty
  property p_beat_slot;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      is_beat && !beat_opens |-> (i_head.slot == open_slot_r);
  endproperty
  property p_from_created;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) from_created_r == tol_pkg::slot_from(
        created_slot_r
    );
  endproperty
  property p_skip_count;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'($countones(
        skip_fill
    )) == 32'(skipped);
  endproperty
  property p_round_beats;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) is_beat |-> (round_beats_r >= 2);
  endproperty
  a_kind :
  assert property (p_kind);
  a_close_open :
  assert property (p_close_open);
  a_item_slot :
  assert property (p_item_slot);
  a_slot_range :
  assert property (p_slot_range);
  a_skip_limit :
  assert property (p_skip_limit);
  a_beat_slot :
  assert property (p_beat_slot);
  a_from_created :
  assert property (p_from_created);
  a_skip_count :
  assert property (p_skip_count);
  a_round_beats :
  assert property (p_round_beats);
`endif

endmodule
