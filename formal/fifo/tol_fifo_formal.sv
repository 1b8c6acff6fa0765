// =============================================================================
// tol_fifo_formal.sv : proof harness of the synchronous FIFO
// =============================================================================

module tol_fifo_formal #(
    parameter int unsigned DEPTH   = `FORMAL_DEPTH,
    parameter int unsigned WIDTH   = 2,
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  logic               ready;
  logic               valid;
  logic [  WIDTH-1:0] data;
  logic [LEVEL_W-1:0] level;

  tol_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data),
      .o_level(level)
  );

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Two tagged values
  // ===========================================================================
  // The tags are free constants. Each enters at most once between flushes,
  // tag A before tag B, and every other value is arbitrary.
  logic [WIDTH-1:0] tag_a_r;
  logic [WIDTH-1:0] tag_b_r;
  logic             clear;
  logic             push;
  logic             pop;
  logic             push_a;
  logic             push_b;
  logic             pop_a;
  logic             pop_b;

  always_ff @(posedge i_clk) begin
    tag_a_r <= tag_a_r;
    tag_b_r <= tag_b_r;
  end

  assign clear  = !i_rst_n || i_flush;
  assign push   = i_valid && ready;
  assign pop    = valid && i_ready;
  assign push_a = push && i_data == tag_a_r;
  assign push_b = push && i_data == tag_b_r;
  assign pop_a  = pop && data == tag_a_r;
  assign pop_b  = pop && data == tag_b_r;

  // ===========================================================================
  // Reference count and tag positions
  // ===========================================================================
  logic [LEVEL_W-1:0] count_r;
  logic [LEVEL_W-1:0] count_nxt;
  logic               a_in_r;
  logic               a_out_r;
  logic               b_in_r;
  logic               b_out_r;
  logic [LEVEL_W-1:0] a_ahead_r;
  logic [LEVEL_W-1:0] b_ahead_r;
  logic [  WIDTH-1:0] hold_data_r;
  logic               hold_r;

  assign count_nxt = count_r + LEVEL_W'(push) - LEVEL_W'(pop);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      count_r <= '0;
      a_in_r  <= 1'b0;
      a_out_r <= 1'b0;
      b_in_r  <= 1'b0;
      b_out_r <= 1'b0;
      hold_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      a_in_r  <= a_in_r || push_a;
      a_out_r <= a_out_r || pop_a;
      b_in_r  <= b_in_r || push_b;
      b_out_r <= b_out_r || pop_b;
      hold_r  <= valid && !i_ready;
    end
    hold_data_r <= data;

    if (push_a) begin
      a_ahead_r <= count_r - LEVEL_W'(pop);
    end else if (pop && a_ahead_r != '0) begin
      a_ahead_r <= a_ahead_r - 1'b1;
    end
    if (push_b) begin
      b_ahead_r <= count_r - LEVEL_W'(pop);
    end else if (pop && b_ahead_r != '0) begin
      b_ahead_r <= b_ahead_r - 1'b1;
    end
  end

  always_comb begin
    assume (tag_a_r != tag_b_r);
    if (!clear) begin
      if (push_a) begin
        assume (!a_in_r);
      end
      if (push_b) begin
        assume (a_in_r && !b_in_r);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r && i_rst_n) begin
`ifdef CHECK_FLAGS
      a_flags :
      assert (level == count_r && valid == (count_r != '0) &&
              ready == (32'(count_r) < DEPTH));
`endif
`ifdef CHECK_NO_DUPLICATE
      // a tag leaves at most once and only after it entered
      a_no_duplicate_a : assert (!pop_a || (a_in_r && !a_out_r));
      a_no_duplicate_b : assert (!pop_b || (b_in_r && !b_out_r));
`endif
`ifdef CHECK_NO_LOSS
      // a tag with nothing ahead of it is at the output
      a_no_loss_a : assert (!(a_in_r && !a_out_r && a_ahead_r == '0) || (valid && data == tag_a_r));
      a_no_loss_b : assert (!(b_in_r && !b_out_r && b_ahead_r == '0) || (valid && data == tag_b_r));
`endif
`ifdef CHECK_ORDER
      a_order : assert (!pop_b || a_out_r);
      // strengthening for the proof
      a_order_ahead : assert (!(b_in_r && !b_out_r && !a_out_r) || (a_in_r && a_ahead_r < b_ahead_r));
      a_order_in : assert (!(b_in_r && !b_out_r) || 32'(b_ahead_r) < 32'(count_r));
`endif
`ifdef CHECK_HOLD
      a_hold : assert (!hold_r || i_flush || (valid && data == hold_data_r));
`endif
    end
  end

endmodule
