// =============================================================================
// tol_msgmem_msg.sv : message memory, one word per slot
// =============================================================================

module tol_msgmem_msg #(
    parameter int unsigned NLANE     = tol_pkg::NLANE,
    parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // first subset of an engine slot, two cycles after its issue
    input logic                         i_pop,
    input logic [tol_pkg::MSGADR_W-1:0] i_pop_addr,
    input logic                         i_pop_end,
    input logic                         i_pop_run_first,

    // R_old of the subset at the read outputs, RD_LATENCY after its issue
    output tol_pkg::msg_t [NLANE-1:0] o_rd_msg,

    // replayed subset at the write stage
    input logic                                  i_ws_valid,
    input logic                                  i_ws_first,
    input logic                                  i_ws_last,
    input logic          [tol_pkg::MSGADR_W-1:0] i_ws_addr,
    input logic                                  i_ws_end,
    input logic                                  i_ws_run_first,
    input logic          [            NLANE-1:0] i_wr_valid,
    input tol_pkg::msg_t [            NLANE-1:0] i_wr_msg
);

  localparam int unsigned ADDR_W = tol_pkg::MSGADR_W;
  localparam int unsigned WORD_W = NLANE * tol_pkg::MSG_W;
  localparam int unsigned PAIRS = MSG_WORDS / 2;
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;

  typedef logic [WORD_W-1:0] word_t;

  // ===========================================================================
  // Slot word assembly
  // ===========================================================================
  // A slot's messages arrive over its replayed subsets. Lanes that no subset
  // writes are stored as 0.
  word_t asm_r;
  word_t merged;
  logic  incoming;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (i_wr_valid[l]) begin
        merged[l*tol_pkg::MSG_W+:tol_pkg::MSG_W] = i_wr_msg[l];
      end else if (i_ws_first) begin
        merged[l*tol_pkg::MSG_W+:tol_pkg::MSG_W] = '0;
      end else begin
        merged[l*tol_pkg::MSG_W+:tol_pkg::MSG_W] = asm_r[l*tol_pkg::MSG_W+:tol_pkg::MSG_W];
      end
    end
  end

  assign incoming = i_ws_valid && i_ws_last;

  always_ff @(posedge i_clk) begin
    if (i_ws_valid) begin
      asm_r <= merged;
    end
  end

  // ===========================================================================
  // Read-ahead and write buffers, two words each
  // ===========================================================================
  // The one-port RAM holds a pair of slot words per row. The read-ahead
  // fetches the next pair as soon as it runs empty and has priority over
  // the write of a pair. A word in the read-ahead is updated by every later
  // write of its slot, because an iteration can be shorter than the write
  // latency and the next iteration's first pair is then fetched before this
  // iteration writes it. For the same reason a fetch takes the words of its
  // pair that still wait in the write buffer. The last slot of an iteration
  // with an odd slot count is written alone.
  logic  [         1:0]             rb_count_r;
  logic  [         1:0][ADDR_W-1:0] rb_addr_r;
  word_t [         1:0]             rb_data_r;
  logic  [         1:0]             rb_fill_r;
  logic  [  PAIR_W-1:0]             fetch_pair_r;
  logic  [         1:0]             wb_count_r;
  logic  [         1:0][ADDR_W-1:0] wb_addr_r;
  word_t [         1:0]             wb_data_r;
  logic  [         1:0]             wb_end_r;
  logic  [2*WORD_W-1:0]             ram_data;

  // words as seen in this cycle, with a fetch of the last cycle filled in
  word_t [         1:0]             rb_word;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      rb_word[k] = rb_fill_r[k] ? ram_data[k*WORD_W+:WORD_W] : rb_data_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Pop of the slot read
  // ---------------------------------------------------------------------------
  // A pop of slot 0 that does not find it at the head realigns the
  // read-ahead, which happens at the first iteration of a run, when R_old is
  // not used. The realignment leaves slot 1 at the head without fetching
  // it, so that the port stays free for the write buffer, and the next
  // fetch is that of pair 1.
  logic                           realign;
  logic                           pop_hit;
  logic  [       1:0]             kept_count;
  logic  [       1:0][ADDR_W-1:0] kept_addr;
  word_t [       1:0]             kept_word;
  logic                           fetch;
  logic  [PAIR_W-1:0]             fetch_pair;

  assign pop_hit = (rb_count_r != '0) && (rb_addr_r[0] == i_pop_addr);
  assign realign = i_pop && !pop_hit && (i_pop_addr == '0);

  always_comb begin
    kept_count = rb_count_r;
    kept_addr  = rb_addr_r;
    kept_word  = rb_word;
    if (i_pop && i_pop_end) begin
      kept_count = '0;
    end else if (realign) begin
      kept_count   = 2'd1;
      kept_addr[0] = ADDR_W'(1);
    end else if (i_pop) begin
      kept_count   = rb_count_r - 1'b1;
      kept_addr[0] = rb_addr_r[1];
      kept_word[0] = rb_word[1];
    end
  end

  assign fetch      = (kept_count == '0);
  assign fetch_pair = (i_pop && i_pop_end) ? '0 : fetch_pair_r;

  // ---------------------------------------------------------------------------
  // Write queue: buffered words, then this cycle's word
  // ---------------------------------------------------------------------------
  logic  [1:0]             count;
  logic  [3:0][ADDR_W-1:0] queue_addr;
  word_t [3:0]             queue_data;
  logic  [3:0]             queue_end;
  logic  [1:0]             take;
  logic                    write;

  // An iteration stopped early can leave the first word of a pair whose
  // second word never comes. It is dropped when the next run writes its
  // slot 0, because that run does not read it. Complete pairs and the lone
  // last word of an iteration are always written.
  logic                    tail_odd;
  logic                    tail_end;
  logic                    drop;
  logic  [1:0]             held;

  assign tail_odd = (wb_count_r == 2'd2) ? wb_addr_r[1][0] : wb_addr_r[0][0];
  assign tail_end = (wb_count_r == 2'd2) ? wb_end_r[1] : wb_end_r[0];
  assign drop = incoming && (i_ws_addr == '0) && (wb_count_r != '0) && !tail_odd && !tail_end;
  assign held = wb_count_r - 2'(drop);

  always_comb begin
    queue_addr = '0;
    queue_data = '0;
    queue_end  = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      queue_addr[k] = wb_addr_r[k];
      queue_data[k] = wb_data_r[k];
      queue_end[k]  = wb_end_r[k];
    end
    if (incoming) begin
      queue_addr[held] = i_ws_addr;
      queue_data[held] = merged;
      queue_end[held]  = i_ws_end;
    end
    count = held + 2'(incoming);
    take  = '0;
    if (!fetch && count != '0) begin
      if (queue_end[0]) begin
        take = 2'd1;
      end else if (count >= 2'd2) begin
        take = 2'd2;
      end
    end
    write = (take != '0);
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  logic [PAIR_W-1:0] ram_addr;

  assign ram_addr = fetch ? fetch_pair : PAIR_W'(queue_addr[0] >> 1);

  tol_ram_1p #(
      .DEPTH(PAIRS),
      .WIDTH(2 * WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_en     ((fetch || write) && i_rst_n),
      .i_we     (write),
      .i_addr   (ram_addr),
      .i_wr_data({queue_data[1], queue_data[0]}),
      .o_rd_data(ram_data)
  );

  // ---------------------------------------------------------------------------
  // Buffer update
  // ---------------------------------------------------------------------------
  logic [1:0][ADDR_W-1:0] fetch_addr;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      fetch_addr[k] = ADDR_W'({fetch_pair, 1'(k)});
    end
  end

  logic  [1:0]             rb_count_nxt;
  logic  [1:0][ADDR_W-1:0] rb_addr_nxt;
  word_t [1:0]             rb_data_nxt;
  logic  [1:0]             rb_fill_nxt;

  always_comb begin
    rb_count_nxt = kept_count;
    rb_addr_nxt  = kept_addr;
    rb_data_nxt  = kept_word;
    rb_fill_nxt  = '0;
    if (fetch) begin
      for (int unsigned k = 0; k < 2; k++) begin
        rb_addr_nxt[k] = fetch_addr[k];
        rb_fill_nxt[k] = 1'b1;
      end
      rb_count_nxt = 2'd2;
      // words still in the write buffer are newer than the RAM
      for (int unsigned k = 0; k < 2; k++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if (j < 32'(held) && wb_addr_r[j] == fetch_addr[k]) begin
            rb_data_nxt[k] = wb_data_r[j];
            rb_fill_nxt[k] = 1'b0;
          end
        end
      end
    end
    if (incoming) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (k < 32'(rb_count_nxt) && rb_addr_nxt[k] == i_ws_addr) begin
          rb_data_nxt[k] = merged;
          rb_fill_nxt[k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rb_count_r   <= '0;
      rb_fill_r    <= '0;
      fetch_pair_r <= '0;
      wb_count_r   <= '0;
    end else begin
      rb_count_r <= rb_count_nxt;
      rb_fill_r  <= rb_fill_nxt;
      if (fetch) begin
        fetch_pair_r <= (32'(fetch_pair) == PAIRS - 1) ? '0 : fetch_pair + 1'b1;
      end else if (realign) begin
        fetch_pair_r <= PAIR_W'(PAIRS > 1);
      end
      wb_count_r <= count - take;
    end
  end

  always_ff @(posedge i_clk) begin
    rb_addr_r <= rb_addr_nxt;
    rb_data_r <= rb_data_nxt;
    for (int unsigned k = 0; k < 2; k++) begin
      wb_addr_r[k] <= queue_addr[32'(take)+k];
      wb_data_r[k] <= queue_data[32'(take)+k];
      wb_end_r[k]  <= queue_end[32'(take)+k];
    end
  end

  // ===========================================================================
  // R_old to the read outputs
  // ===========================================================================
  // The popped word follows its slot's first subset to the output register,
  // which keeps it for the slot's later subsets.
  word_t w3_r;
  word_t w4_r;
  word_t w5_r;
  logic  p3_r;
  logic  p4_r;
  logic  p5_r;
  word_t msg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p3_r <= 1'b0;
      p4_r <= 1'b0;
      p5_r <= 1'b0;
    end else begin
      p3_r <= i_pop;
      p4_r <= p3_r;
      p5_r <= p4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w3_r <= rb_word[0];
    w4_r <= w3_r;
    w5_r <= w4_r;
    if (p5_r) begin
      msg_r <= w5_r;
    end
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_out
    assign o_rd_msg[l] = tol_pkg::msg_t'(msg_r[l*tol_pkg::MSG_W+:tol_pkg::MSG_W]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the word of every slot read is at the head of the read-ahead
  property p_pop_hit;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (i_pop && !realign) |-> pop_hit;
  endproperty
  property p_realign_unused;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) realign |-> i_pop_run_first;
  endproperty
  // no write is lost: what is not written fits the write buffer
  property p_no_write_lost;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (32'(count) - 32'(take)) <= 2;
  endproperty
  property p_pair_even;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) write |-> !queue_addr[0][0];
  endproperty
  property p_pair_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (take == 2'd2) |-> (queue_addr[1] == queue_addr[0] + 1'b1);
  endproperty
  property p_pair_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_pop || incoming) |-> (32'(i_pop ? i_pop_addr : i_ws_addr) < MSG_WORDS);
  endproperty
  property p_drop_unused;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) drop |-> i_ws_run_first;
  endproperty
  // two buffered words are a pair, or a lone last word and the word after it
  property p_buffer_pair;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (wb_count_r == 2'd2) |-> (wb_end_r[0] || (wb_addr_r[1] == wb_addr_r[0] + 1'b1));
  endproperty
  // R_old of a slot read outside the first iteration of its run is the word
  // last written to the slot
  localparam int unsigned SLOT_W = (MSG_WORDS > 1) ? $clog2(MSG_WORDS) : 1;

  word_t                 model_word_r   [MSG_WORDS];
  logic  [MSG_WORDS-1:0] model_set_r;
  logic  [          3:0] model_check_r;
  word_t [          3:0] model_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      model_set_r   <= '0;
      model_check_r <= '0;
    end else begin
      if (incoming) begin
        model_set_r[SLOT_W'(i_ws_addr)]  <= 1'b1;
        model_word_r[SLOT_W'(i_ws_addr)] <= merged;
      end
      model_check_r <= {
        model_check_r[2:0], i_pop && !i_pop_run_first && model_set_r[SLOT_W'(i_pop_addr)]
      };
    end
    model_expect_r <= {model_expect_r[2:0], model_word_r[SLOT_W'(i_pop_addr)]};
  end

  property p_read_latest;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      model_check_r[3] |-> (WORD_W'(o_rd_msg) == model_expect_r[3]);
  endproperty
  a_pop_hit :
  assert property (p_pop_hit);
  a_drop_unused :
  assert property (p_drop_unused);
  a_realign_unused :
  assert property (p_realign_unused);
  a_no_write_lost :
  assert property (p_no_write_lost);
  a_buffer_pair :
  assert property (p_buffer_pair);
  a_pair_even :
  assert property (p_pair_even);
  a_pair_order :
  assert property (p_pair_order);
  a_pair_range :
  assert property (p_pair_range);
  a_read_latest :
  assert property (p_read_latest);
`endif

endmodule
