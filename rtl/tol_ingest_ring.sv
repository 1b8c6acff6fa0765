// =============================================================================
// tol_ingest_ring.sv : ring slot allocation and item records of tol_ingest
// =============================================================================

module tol_ingest_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_create,
    input logic [3:0] i_erased_req,
    input logic i_open,
    input logic i_tlast_close,
    input logic i_complete,
    input logic i_drain_close,
    input logic i_drain_take,
    input logic i_timeout_close,
    input logic [tol_pkg::TAG_W-1:0] i_beat_tag,
    input logic [tol_pkg::TAG_W-1:0] i_tag,
    input logic [tol_pkg::CYCLE_W-1:0] i_stamp,
    input logic [tol_pkg::CYCLE_W-1:0] i_last_stamp,
    input logic [tol_pkg::CYCLE_W-1:0] i_cycle,
    input logic i_copy,
    input logic [1:0] i_beats,
    input logic [1:0] i_beat_typ,
    input logic [1:0][tol_pkg::BEAT_W-1:0] i_beat_index,
    input logic [1:0][7:0][tol_pkg::XW_W-1:0] i_beat_x,
    input logic [1:0][7:0] i_beat_erase,
    input logic [4:0] i_clip,
    input logic [4:0] i_leak,
    input logic [tol_pkg::FAULT_NUM-1:0][4:0] i_fault,
    input logic [tol_pkg::SEQ_W-1:0] i_ring_head,
    output logic o_drain_wait,
    output logic o_item_valid,
    output tol_pkg::ing_item_t o_item,
    output logic [tol_pkg::FAULT_NUM-1:0][4:0] o_fault_inc,
    output logic o_rounds_inc
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned BEAT_W = tol_pkg::BEAT_W;
  localparam int unsigned XW_W = tol_pkg::XW_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned FREE_W = $clog2(ROUNDS + 1);
  localparam int unsigned PENDING_W = CYCLE_W;

  // Erased rounds take item slots only when the round opened with them
  // overflows. Its beats, and those of every round up to the next entry, are
  // then dropped, so the queue empties before more items come. One cycle adds
  // at most 14 ERASED items or two beats, and a drain point.
  localparam int unsigned ITEM_LIMIT = 32;
  localparam int unsigned LEVEL_W = $clog2(ITEM_LIMIT + 1);

  logic                                                drain_wait_nxt;

  // ===========================================================================
  // Stage register
  // ===========================================================================
  logic                                                rg_run_r;
  logic                                                rg_create_r;
  logic [                   3:0]                       rg_erased_req_r;
  logic                                                rg_open_r;
  logic                                                rg_tlast_close_r;
  logic                                                rg_complete_r;
  logic                                                rg_drain_close_r;
  logic                                                rg_drain_take_r;
  logic                                                rg_timeout_close_r;
  logic [             TAG_W-1:0]                       rg_in_tag_r;
  logic [             TAG_W-1:0]                       rg_tag_r;
  logic [           CYCLE_W-1:0]                       rg_stamp_r;
  logic [           CYCLE_W-1:0]                       rg_last_stamp_r;
  logic [           CYCLE_W-1:0]                       rg_cycle_r;
  logic                                                rg_copy_r;
  logic [                   1:0]                       rg_beats_r;
  logic [                   1:0]                       rg_beat_typ_r;
  logic [                   1:0][BEAT_W-1:0]           rg_beat_index_r;
  logic [                   1:0][       7:0][XW_W-1:0] rg_beat_x_r;
  logic [                   1:0][       7:0]           rg_beat_erase_r;
  logic [                   4:0]                       rg_clip_r;
  logic [                   4:0]                       rg_leak_r;
  logic [tol_pkg::FAULT_NUM-1:0][       4:0]           rg_fault_r;
  logic [             SEQ_W-1:0]                       rg_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rg_run_r    <= 1'b0;
      rg_create_r <= 1'b0;
      rg_beats_r  <= '0;
      rg_fault_r  <= '0;
    end else begin
      rg_run_r    <= i_run;
      rg_create_r <= i_create;
      rg_beats_r  <= i_beats;
      rg_fault_r  <= i_fault;
    end
  end

  always_ff @(posedge i_clk) begin
    rg_erased_req_r    <= i_erased_req;
    rg_open_r          <= i_open;
    rg_tlast_close_r   <= i_tlast_close;
    rg_complete_r      <= i_complete;
    rg_drain_close_r   <= i_drain_close;
    rg_drain_take_r    <= i_drain_take;
    rg_timeout_close_r <= i_timeout_close;
    rg_in_tag_r        <= i_beat_tag;
    rg_tag_r           <= i_tag;
    rg_stamp_r         <= i_stamp;
    rg_last_stamp_r    <= i_last_stamp;
    rg_cycle_r         <= i_cycle;
    rg_copy_r          <= i_copy;
    rg_beat_typ_r      <= i_beat_typ;
    rg_beat_index_r    <= i_beat_index;
    rg_beat_x_r        <= i_beat_x;
    rg_beat_erase_r    <= i_beat_erase;
    rg_clip_r          <= i_clip;
    rg_leak_r          <= i_leak;
    rg_head_r          <= i_ring_head;
  end

  // ===========================================================================
  // Round creation and ring slots
  // ===========================================================================
  // Rounds enter the ring one cycle after their beats are classified. Items
  // are pushed only while both cycles ran, so nothing of an ended stream
  // follows the flush of the queue.
  logic [PENDING_W-1:0] pending_r;
  logic [    SEQ_W-1:0] entered_r;
  logic [   SLOT_W-1:0] slot_r;
  logic [    TAG_W-1:0] entered_tag_r;
  logic [   FREE_W-1:0] free_r;
  logic                 open_ring_r;
  logic [   SLOT_W-1:0] open_slot_r;
  logic [  LEVEL_W-1:0] level;
  logic                 ring_on;
  logic [          4:0] create_rounds;
  logic [          4:0] enter_rounds;
  logic [          3:0] erased_enter;
  logic                 new_enters;
  logic [          4:0] overflow_rounds;
  logic [   SLOT_W-1:0] new_slot;
  logic [    TAG_W-1:0] erased_tag;
  logic                 round_ring;
  logic [   SLOT_W-1:0] round_slot;

  assign ring_on = rg_run_r && i_run;

  always_comb begin
    create_rounds = rg_create_r ? 5'(rg_erased_req_r) + 5'd1 : '0;
    if (pending_r != '0) begin
      enter_rounds = '0;
    end else if (32'(create_rounds) > 32'(free_r)) begin
      enter_rounds = free_r;
    end else begin
      enter_rounds = create_rounds;
    end
    erased_enter    = (enter_rounds > 5'(rg_erased_req_r)) ? rg_erased_req_r : 4'(enter_rounds);
    new_enters      = rg_create_r && (enter_rounds == create_rounds);
    overflow_rounds = create_rounds - enter_rounds;
  end

  assign new_slot   = tol_pkg::slot_add(slot_r, SLOT_W'(erased_enter));
  assign erased_tag = rg_in_tag_r - TAG_W'(rg_erased_req_r);
  assign round_ring = rg_create_r ? new_enters : open_ring_r;
  assign round_slot = rg_create_r ? new_slot : open_slot_r;

  // ===========================================================================
  // Overflow entries and drain point
  // ===========================================================================
  logic                 drain_wait_r;
  logic [PENDING_W-1:0] drain_left_r;
  logic [  CYCLE_W-1:0] drain_stamp_r;
  logic                 beat_record;
  logic                 entry;
  logic [PENDING_W-1:0] pending_nxt;
  logic                 pending_clear;
  logic                 drain_now;
  logic [  CYCLE_W-1:0] request_stamp;

  // The drain request arrives one cycle after the CTRL write that made it,
  // and the drain point is stamped with the cycle of that write, so
  // LATENCY_MAX of the final window equals its latency at the ports.
  assign request_stamp = rg_cycle_r - 1'b1;

  // An overflowed round enters with at most one item queued. The queue takes
  // two cycles from push to item, and an empty queue would let only one round
  // in every third cycle.
  assign beat_record = (erased_enter != '0) || (round_ring && (rg_beats_r != '0));
  assign entry = rg_run_r && (pending_r != '0) && (free_r != '0) && (level <= LEVEL_W'(1))
      && !beat_record;
  assign pending_nxt = pending_r + PENDING_W'(overflow_rounds) - PENDING_W'(entry);
  assign pending_clear = (overflow_rounds == '0)
      && ((pending_r == '0) || ((pending_r == PENDING_W'(1)) && entry));
  assign drain_now = (rg_drain_take_r && pending_clear)
      || (drain_wait_r && entry && (drain_left_r == PENDING_W'(1)));

  always_comb begin
    if (!rg_run_r) begin
      drain_wait_nxt = 1'b0;
    end else if (rg_drain_take_r) begin
      drain_wait_nxt = !drain_now;
    end else if (drain_wait_r && entry) begin
      drain_wait_nxt = !drain_now;
    end else begin
      drain_wait_nxt = drain_wait_r;
    end
  end

  // ===========================================================================
  // Explicit close
  // ===========================================================================
  // A round closes in tol_window on its last beat, or when an erased round, a
  // beat of the next round or the drain point follows. Only a close without
  // such an item (tlast or idle timeout before all beats, a drain that waits,
  // a next round that overflows) needs ITEM_CLOSE. It is sent when the queue
  // is empty, so it never costs an item slot, and dropped if an implying item
  // comes first.
  logic               close_valid_r;
  logic [ SLOT_W-1:0] close_slot_r;
  logic [  TAG_W-1:0] close_tag_r;
  logic [CYCLE_W-1:0] close_stamp_r;
  logic               implied;
  logic               old_close;
  logic               cur_close;
  logic               close_set;
  logic [ SLOT_W-1:0] close_slot;
  logic [CYCLE_W-1:0] close_stamp;
  logic               close_push;

  assign implied = (erased_enter != '0) || (new_enters && (rg_beats_r != '0)) || entry || drain_now;
  assign old_close = rg_create_r && rg_open_r && open_ring_r && !implied;
  assign cur_close = round_ring && (rg_create_r || rg_open_r) && !drain_now
      && ((rg_tlast_close_r && !rg_complete_r) || rg_drain_close_r || rg_timeout_close_r);
  assign close_set = old_close || cur_close;
  assign close_slot = cur_close ? round_slot : open_slot_r;
  assign close_stamp = (cur_close && (rg_beats_r != '0)) ? rg_stamp_r : rg_last_stamp_r;
  assign close_push = ring_on && close_valid_r && !implied && !beat_record && (level == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rg_run_r) begin
      close_valid_r <= 1'b0;
    end else if (close_set) begin
      close_valid_r <= 1'b1;
    end else if (implied || close_push) begin
      close_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_set) begin
      close_slot_r  <= close_slot;
      close_tag_r   <= cur_close ? (rg_create_r ? rg_in_tag_r : rg_tag_r) : rg_tag_r;
      close_stamp_r <= close_stamp;
    end
  end

  // ===========================================================================
  // Ring state update
  // ===========================================================================
  // Free slots are computed from the head of the previous cycle, which can
  // only be behind, so the count is never too high.
  logic [ SEQ_W-1:0] ring_held;
  logic [FREE_W-1:0] held_base;
  logic [FREE_W+1:0] held_nxt;

  assign ring_held = entered_r - rg_head_r;
  assign held_base = (32'(ring_held) >= ROUNDS) ? FREE_W'(ROUNDS) : FREE_W'(ring_held);
  assign held_nxt  = (FREE_W + 2)'(held_base) + (FREE_W + 2)'(enter_rounds) + (FREE_W + 2)'(entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rg_run_r) begin
      entered_r    <= '0;
      slot_r       <= '0;
      pending_r    <= '0;
      free_r       <= FREE_W'(ROUNDS);
      drain_wait_r <= 1'b0;
    end else begin
      if (rg_create_r) begin
        open_ring_r <= new_enters;
        open_slot_r <= new_slot;
      end
      entered_r    <= entered_r + SEQ_W'(enter_rounds) + SEQ_W'(entry);
      slot_r       <= tol_pkg::slot_add(slot_r, enter_rounds + SLOT_W'(entry));
      pending_r    <= pending_nxt;
      free_r       <= (32'(held_nxt) >= ROUNDS) ? '0 : FREE_W'(ROUNDS - 32'(held_nxt));
      drain_wait_r <= drain_wait_nxt;
      if (rg_drain_take_r && !drain_now) begin
        drain_left_r  <= pending_nxt;
        drain_stamp_r <= request_stamp;
      end else if (drain_wait_r && entry) begin
        drain_left_r <= drain_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_enters) begin
      entered_tag_r <= rg_in_tag_r;
    end else if (erased_enter != '0) begin
      entered_tag_r <= erased_tag + TAG_W'(erased_enter) - 1'b1;
    end else if (entry) begin
      entered_tag_r <= entered_tag_r + 1'b1;
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================
  logic               push;
  logic [        1:0] record_beats;
  logic [        3:0] record_erased;
  logic [ SLOT_W-1:0] record_slot;
  logic [  TAG_W-1:0] record_tag;
  logic [CYCLE_W-1:0] record_stamp;

  assign record_beats = round_ring ? rg_beats_r : '0;

  always_comb begin
    record_erased = erased_enter;
    record_slot   = rg_create_r ? slot_r : open_slot_r;
    record_tag    = (erased_enter != '0) ? erased_tag : (rg_create_r ? rg_in_tag_r : rg_tag_r);
    record_stamp  = rg_stamp_r;
    if (close_push) begin
      record_slot  = close_slot_r;
      record_tag   = close_tag_r;
      record_stamp = close_stamp_r;
    end else if (entry) begin
      record_erased = 4'd1;
      record_slot   = slot_r;
      record_tag    = entered_tag_r + 1'b1;
      record_stamp  = rg_cycle_r;
    end
  end

  assign push = ring_on && (beat_record || entry || drain_now || close_push);

  tol_ingest_items #(
      .ITEM_LIMIT(ITEM_LIMIT)
  ) u_items (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (!ring_on),
      .i_push       (push),
      .i_close      (close_push),
      .i_erased     (record_erased),
      .i_slot       (record_slot),
      .i_tag        (record_tag),
      .i_stamp      (record_stamp),
      .i_beats      (record_beats),
      .i_opens      (new_enters),
      .i_copy       (rg_copy_r),
      .i_beat_typ   (rg_beat_typ_r),
      .i_beat_index (rg_beat_index_r),
      .i_beat_x     (rg_beat_x_r),
      .i_beat_erase (rg_beat_erase_r),
      .i_drain      (drain_now),
      .i_drain_stamp(rg_drain_take_r ? request_stamp : drain_stamp_r),
      .o_level      (level),
      .o_item_valid (o_item_valid),
      .o_item       (o_item),
      .o_rounds_inc (o_rounds_inc)
  );

  // ===========================================================================
  // Fault counts
  // ===========================================================================
  logic [tol_pkg::FAULT_NUM-1:0][4:0] fault_nxt;
  logic [tol_pkg::FAULT_NUM-1:0][4:0] fault_r;

  always_comb begin
    fault_nxt = rg_fault_r;
    fault_nxt[tol_pkg::FAULT_CLIPPED] = round_ring ? rg_clip_r : '0;
    fault_nxt[tol_pkg::FAULT_LEAK] = round_ring ? rg_leak_r : '0;
    fault_nxt[tol_pkg::FAULT_OVERFLOW] = overflow_rounds;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= '0;
    end else begin
      fault_r <= fault_nxt;
    end
  end

  assign o_fault_inc  = fault_r;

  assign o_drain_wait = drain_wait_nxt;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_free_slots;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r) 32'(free_r) <= ROUNDS;
  endproperty
  property p_ring_not_overwritten;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r)
      (32'(enter_rounds) + 32'(entry)) <= 32'(free_r);
  endproperty
  property p_pending_blocks;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r) (pending_r != '0) |-> !new_enters;
  endproperty
  property p_erased_items;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r)
      (erased_enter != '0) && !new_enters |-> (pending_nxt != '0);
  endproperty
  property p_pending_clear;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r) pending_clear == (pending_nxt == '0);
  endproperty
  property p_drain_order;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r)
      drain_wait_r |-> (drain_left_r != '0) && (drain_left_r <= pending_r);
  endproperty
  property p_beats_ordered;
    @(posedge i_clk) disable iff (!i_rst_n || !rg_run_r) rg_beats_r != 2'd3;
  endproperty
  a_free_slots :
  assert property (p_free_slots);
  a_ring_not_overwritten :
  assert property (p_ring_not_overwritten);
  a_pending_blocks :
  assert property (p_pending_blocks);
  a_erased_items :
  assert property (p_erased_items);
  a_pending_clear :
  assert property (p_pending_clear);
  a_drain_order :
  assert property (p_drain_order);
  a_beats_ordered :
  assert property (p_beats_ordered);
`endif

endmodule
