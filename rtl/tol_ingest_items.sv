// =============================================================================
// tol_ingest_items.sv : ingest record queue and item serializer
// =============================================================================

module tol_ingest_items #(
    parameter int unsigned ITEM_LIMIT = 32,
    localparam int unsigned LEVEL_W = $clog2(ITEM_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_push,
    input logic i_close,
    input logic [3:0] i_erased,
    input logic [tol_pkg::SLOT_W-1:0] i_slot,
    input logic [tol_pkg::TAG_W-1:0] i_tag,
    input logic [tol_pkg::CYCLE_W-1:0] i_stamp,
    input logic [1:0] i_beats,
    input logic i_opens,
    input logic i_copy,
    input logic [1:0] i_beat_typ,
    input logic [1:0][tol_pkg::BEAT_W-1:0] i_beat_index,
    input logic [1:0][7:0][tol_pkg::XW_W-1:0] i_beat_x,
    input logic [1:0][7:0] i_beat_erase,
    input logic i_drain,
    input logic [tol_pkg::CYCLE_W-1:0] i_drain_stamp,
    output logic [LEVEL_W-1:0] o_level,
    output logic o_item_valid,
    output tol_pkg::ing_item_t o_item,
    output logic o_rounds_inc
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned POS_W = 5;
  localparam int unsigned OWED_W = 8;

  typedef struct packed {
    logic                               close;
    logic [3:0]                         erased;
    logic [SLOT_W-1:0]                  slot;
    logic [TAG_W-1:0]                   tag;
    logic [tol_pkg::CYCLE_W-1:0]        stamp;
    logic [1:0]                         beats;
    logic                               opens;
    logic                               copy;
    logic [1:0]                         beat_typ;
    logic [1:0][tol_pkg::BEAT_W-1:0]    beat_index;
    logic [1:0][7:0][tol_pkg::XW_W-1:0] beat_x;
    logic [1:0][7:0]                    beat_erase;
    logic                               drain;
    logic [tol_pkg::CYCLE_W-1:0]        drain_stamp;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // The queue pointers wrap on their own width.
  if ((1 << $clog2(ITEM_LIMIT)) != ITEM_LIMIT) begin : g_bad_limit
    $fatal(1, "tol_ingest_items: ITEM_LIMIT %0d is not a power of two", ITEM_LIMIT);
  end

  // ===========================================================================
  // Record queue
  // ===========================================================================
  // A record holds what one cycle of tol_ingest produced: an explicit close,
  // erased rounds, up to two beats and a drain point. Every record carries at
  // least one item, so ITEM_LIMIT records always fit.
  //
  // Erased rounds ahead of a round that opens in the same record send no
  // ERASED item. The opening beat names the slot after them and tol_window
  // fills the skipped slots. A skip or resync then costs no item cycle, and a
  // stream at one beat per cycle does not back up.
  //
  // The head record is the RAM's read register. The next record is read in
  // the cycle the head pops, so records follow each other without a gap.
  localparam int unsigned ADDR_W = $clog2(ITEM_LIMIT);

  record_t                record_in;
  record_t                head;
  logic    [RECORD_W-1:0] head_data;
  logic                   head_valid_r;
  logic                   head_pop;
  logic                   read;
  logic    [  ADDR_W-1:0] write_addr_r;
  logic    [  ADDR_W-1:0] read_addr_r;
  logic    [ LEVEL_W-1:0] stored_r;
  logic    [ LEVEL_W-1:0] level_r;
  logic    [ LEVEL_W-1:0] push_items;

  always_comb begin
    record_in.close       = i_close;
    record_in.erased      = i_erased;
    record_in.slot        = i_slot;
    record_in.tag         = i_tag;
    record_in.stamp       = i_stamp;
    record_in.beats       = i_beats;
    record_in.opens       = i_opens;
    record_in.copy        = i_copy;
    record_in.beat_typ    = i_beat_typ;
    record_in.beat_index  = i_beat_index;
    record_in.beat_x      = i_beat_x;
    record_in.beat_erase  = i_beat_erase;
    record_in.drain       = i_drain;
    record_in.drain_stamp = i_drain_stamp;
  end

  assign read = (stored_r != '0) && (!head_valid_r || head_pop);

  tol_ram_1r1w #(
      .DEPTH(ITEM_LIMIT),
      .WIDTH(RECORD_W)
  ) u_queue (
      .i_clk    (i_clk),
      .i_rd_en  (read),
      .i_rd_addr(read_addr_r),
      .o_rd_data(head_data),
      .i_wr_en  (i_push),
      .i_wr_addr(write_addr_r),
      .i_wr_data(record_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_addr_r <= '0;
      read_addr_r  <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_addr_r <= write_addr_r + 1'b1;
      end
      if (read) begin
        read_addr_r <= read_addr_r + 1'b1;
      end
      stored_r <= stored_r + LEVEL_W'(i_push) - LEVEL_W'(read);
      if (read) begin
        head_valid_r <= 1'b1;
      end else if (head_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign head = record_t'(head_data);

  // ===========================================================================
  // Serializer
  // ===========================================================================
  // One item a cycle in the order close, erased rounds, beats, drain point.
  logic               [ POS_W-1:0] pos_r;
  logic               [ POS_W-1:0] close_end;
  logic               [ POS_W-1:0] erased_end;
  logic               [ POS_W-1:0] beats_end;
  logic               [ POS_W-1:0] items_end;
  logic                            emit;
  logic                            last_item;
  logic               [ POS_W-1:0] erased_items;
  logic               [ POS_W-1:0] erased_index;
  logic                            beat_index;
  logic               [SLOT_W-1:0] erased_slot;
  logic               [SLOT_W-1:0] beat_slot;
  tol_pkg::ing_item_t              item_nxt;
  logic                            opens_nxt;

  assign erased_items = head.opens ? '0 : POS_W'(head.erased);
  assign close_end    = POS_W'(head.close);
  assign erased_end   = close_end + erased_items;
  assign beats_end    = erased_end + POS_W'(head.beats);
  assign items_end    = beats_end + POS_W'(head.drain);
  assign emit         = head_valid_r;
  assign last_item    = (pos_r + 1'b1 == items_end);
  assign head_pop     = emit && last_item;

  assign erased_index = pos_r - close_end;
  assign beat_index   = (pos_r != erased_end);
  assign erased_slot  = tol_pkg::slot_add(head.slot, SLOT_W'(erased_index));
  assign beat_slot    = tol_pkg::slot_add(head.slot, SLOT_W'(head.erased));

  always_comb begin
    item_nxt            = '0;
    opens_nxt           = 1'b0;
    item_nxt.head.stamp = head.stamp;
    item_nxt.head.slot  = head.slot;
    item_nxt.head.tag   = head.tag;
    if (pos_r < close_end) begin
      item_nxt.head.kind = tol_pkg::ITEM_CLOSE;
    end else if (pos_r < erased_end) begin
      item_nxt.head.kind = tol_pkg::ITEM_ERASED;
      item_nxt.head.slot = erased_slot;
      item_nxt.head.tag  = head.tag + TAG_W'(erased_index);
      opens_nxt          = 1'b1;
    end else if (pos_r < beats_end) begin
      item_nxt.head.kind       = tol_pkg::ITEM_BEAT;
      item_nxt.head.slot       = beat_slot;
      item_nxt.head.tag        = head.tag + TAG_W'(head.erased);
      item_nxt.head.typ        = head.beat_typ[beat_index];
      item_nxt.head.beat       = head.beat_index[beat_index];
      item_nxt.head.noise_copy = head.copy;
      item_nxt.head.erase      = head.beat_erase[beat_index];
      item_nxt.x               = head.beat_x[beat_index];
      opens_nxt                = head.opens && !beat_index;
    end else begin
      item_nxt.head.kind  = tol_pkg::ITEM_DRAIN;
      item_nxt.head.stamp = head.drain_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pos_r <= '0;
    end else if (emit) begin
      pos_r <= last_item ? '0 : pos_r + 1'b1;
    end
  end

  // ===========================================================================
  // Output and item count
  // ===========================================================================
  logic               item_valid_r;
  tol_pkg::ing_item_t item_r;

  assign push_items = LEVEL_W'(i_close) + LEVEL_W'(i_opens ? '0 : i_erased) + LEVEL_W'(i_beats)
      + LEVEL_W'(i_drain);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      item_valid_r <= 1'b0;
      level_r      <= '0;
    end else begin
      item_valid_r <= emit;
      level_r      <= level_r + (i_push ? push_items : '0) - LEVEL_W'(emit);
    end
  end

  // An opening beat also enters the rounds skipped before it, up to 15 rounds
  // in one item, so the round count is paid out one round a cycle. Rounds
  // that have left stay counted through a flush.
  logic [OWED_W-1:0] owed_r;
  logic [       4:0] owed_add;

  assign owed_add = (emit && opens_nxt) ? 5'd1 + (head.opens ? 5'(head.erased) : '0) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(owed_add) - OWED_W'(owed_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      item_r <= item_nxt;
    end
  end

  assign o_level      = level_r;
  assign o_item_valid = item_valid_r;
  assign o_item       = item_r;
  assign o_rounds_inc = (owed_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> (32'(stored_r) < ITEM_LIMIT);
  endproperty
  property p_level_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) 32'(level_r) <= ITEM_LIMIT;
  endproperty
  property p_records_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      32'(stored_r) + 32'(head_valid_r) <= 32'(level_r);
  endproperty
  property p_pointers;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_addr_r == ADDR_W'(read_addr_r + stored_r);
  endproperty
  property p_record_items;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> (push_items != '0);
  endproperty
  property p_close_alone;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_push && i_close |-> (i_erased == '0) && (i_beats == '0) && !i_drain;
  endproperty
  property p_beats_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> (i_beats != 2'd3);
  endproperty
  property p_erased_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> (i_erased != 4'd15);
  endproperty
  property p_opens_beat;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push && i_opens |-> (i_beats != '0);
  endproperty
  property p_owed_room;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r) + 32'(owed_add) < (1 << OWED_W);
  endproperty
  a_push_room :
  assert property (p_push_room);
  a_level_bound :
  assert property (p_level_bound);
  a_records_bound :
  assert property (p_records_bound);
  a_pointers :
  assert property (p_pointers);
  a_record_items :
  assert property (p_record_items);
  a_close_alone :
  assert property (p_close_alone);
  a_beats_range :
  assert property (p_beats_range);
  a_erased_range :
  assert property (p_erased_range);
  a_opens_beat :
  assert property (p_opens_beat);
  a_owed_room :
  assert property (p_owed_room);
`endif

endmodule
