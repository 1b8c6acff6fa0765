// =============================================================================
// tol_msgmem_msg_formal.sv : proof harness of the message word memory
// =============================================================================

module tol_msgmem_msg_formal #(
    parameter int unsigned MSG_WORDS = `FORMAL_MSG_WORDS,
    parameter int unsigned PENDING   = 2 * MSG_WORDS
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_flush,
    input logic                         i_pop,
    input logic [tol_pkg::MSGADR_W-1:0] i_pop_addr,
    input logic                         i_pop_end,
    input logic                         i_pop_run_first,
    input logic                         i_ws_valid,
    input logic                         i_ws_first,
    input logic                         i_ws_last,
    input logic [tol_pkg::MSGADR_W-1:0] i_ws_addr,
    input logic                         i_ws_end,
    input logic                         i_ws_run_first,
    input logic [                  0:0] i_wr_valid,
    input tol_pkg::msg_t [          0:0] i_wr_msg
);

  localparam int unsigned ADDR_W = tol_pkg::MSGADR_W;
  localparam int unsigned COUNT_W = $clog2(PENDING + 1);

  tol_pkg::msg_t [0:0] rd_msg;

  tol_msgmem_msg #(
      .NLANE    (1),
      .MSG_WORDS(MSG_WORDS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_pop          (i_pop),
      .i_pop_addr     (i_pop_addr),
      .i_pop_end      (i_pop_end),
      .i_pop_run_first(i_pop_run_first),
      .o_rd_msg       (rd_msg),
      .i_ws_valid     (i_ws_valid),
      .i_ws_first     (i_ws_first),
      .i_ws_last      (i_ws_last),
      .i_ws_addr      (i_ws_addr),
      .i_ws_end       (i_ws_end),
      .i_ws_run_first (i_ws_run_first),
      .i_wr_valid     (i_wr_valid),
      .i_wr_msg       (i_wr_msg)
  );

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic init_r = 1'b1;
  logic clear;

  assign clear = !i_rst_n || i_flush;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Slots read and not yet written, oldest first
  // ===========================================================================
  logic [ COUNT_W-1:0]             pending_r;
  logic [ PENDING-1:0][ADDR_W-1:0] pending_addr_r;
  logic [ PENDING-1:0]             pending_end_r;
  logic [ PENDING-1:0]             pending_run_first_r;
  logic                            incoming;

  assign incoming = i_ws_valid && i_ws_last;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + COUNT_W'(i_pop) - COUNT_W'(incoming);
    end
    for (int unsigned k = 0; k < PENDING; k++) begin
      int unsigned source;
      source = incoming ? k + 1 : k;
      if (source < PENDING) begin
        pending_addr_r[k]      <= pending_addr_r[source];
        pending_end_r[k]       <= pending_end_r[source];
        pending_run_first_r[k] <= pending_run_first_r[source];
      end
      if (i_pop && source == 32'(pending_r)) begin
        pending_addr_r[k]      <= i_pop_addr;
        pending_end_r[k]       <= i_pop_end;
        pending_run_first_r[k] <= i_pop_run_first;
      end
    end
  end

  // ===========================================================================
  // Read stream: slots in order, a new run at slot 0
  // ===========================================================================
  // A pop of slot 0 marked first of its run starts a new run, at the end of
  // an iteration or cutting one. The first iteration of a run sets its slot
  // count, and every later one repeats it.
  logic              run_r;
  logic              first_r;
  logic [ADDR_W-1:0] next_r;
  logic [ADDR_W-1:0] slots_r;
  logic              pop_prev_r;
  logic              new_run;

  assign new_run = (i_pop_addr == '0) && i_pop_run_first;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      run_r      <= 1'b0;
      first_r    <= 1'b1;
      next_r     <= '0;
      pop_prev_r <= 1'b0;
    end else begin
      pop_prev_r <= i_pop;
      if (i_pop) begin
        run_r   <= 1'b1;
        first_r <= i_pop_run_first && !i_pop_end;
        next_r  <= i_pop_end ? '0 : i_pop_addr + 1'b1;
        if (i_pop_end && i_pop_run_first) begin
          slots_r <= i_pop_addr + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_pop && !clear) begin
      assume (new_run || (run_r && i_pop_addr == next_r && i_pop_run_first == first_r));
      assume (32'(i_pop_addr) < MSG_WORDS);
      assume (!i_pop_end || i_pop_addr != '0);
      if (i_pop_run_first) begin
        assume (i_pop_end || 32'(i_pop_addr) < MSG_WORDS - 1);
      end else begin
        assume (i_pop_end == (i_pop_addr + 1'b1 == slots_r));
        // a slot is read after the previous iteration has written it
        assume (pending_r < slots_r);
      end
      // the lone last slot of an odd iteration follows an idle cycle
      if (i_pop_end && !i_pop_addr[0]) begin
        assume (!pop_prev_r);
      end
      assume (32'(pending_r) < PENDING - 1);
    end
  end

  // ===========================================================================
  // Write stream: the slots read, in order, over one or more subsets
  // ===========================================================================
  logic          open_r;
  logic          incoming_prev_r;
  tol_pkg::msg_t word_r;
  tol_pkg::msg_t word;

  assign word = i_wr_valid[0] ? i_wr_msg[0] : (i_ws_first ? '0 : word_r);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      open_r          <= 1'b0;
      incoming_prev_r <= 1'b0;
    end else begin
      incoming_prev_r <= incoming;
      if (i_ws_valid) begin
        open_r <= !i_ws_last;
      end
    end
    if (i_ws_valid) begin
      word_r <= word;
    end
  end

  always_comb begin
    if (i_ws_valid && !clear) begin
      assume (pending_r != '0);
      assume (i_ws_first == !open_r);
      assume (i_ws_addr == pending_addr_r[0]);
      assume (i_ws_end == pending_end_r[0]);
      assume (i_ws_run_first == pending_run_first_r[0]);
      if (i_ws_last && i_ws_end && !i_ws_addr[0]) begin
        assume (!incoming_prev_r);
      end
    end
  end

  // ===========================================================================
  // Word last written to every slot
  // ===========================================================================
  tol_pkg::msg_t [MSG_WORDS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (incoming && !clear) begin
      written_r[i_ws_addr] <= word;
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================
  // R_old of a slot read outside the first iteration of its run is at the
  // read output four cycles after the pop.
  logic          [3:0]       check_r;
  tol_pkg::msg_t [3:0]       expect_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[2:0], i_pop && !i_pop_run_first};
    end
    expect_r <= {expect_r[2:0], written_r[i_pop_addr]};
  end

`ifdef CHECK_LATEST
  always_comb begin
    if (!init_r && !clear && check_r[3]) begin
      a_latest : assert (rd_msg[0] == expect_r[3]);
    end
  end
`endif

endmodule
