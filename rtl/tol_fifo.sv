// =============================================================================
// tol_fifo.sv : synchronous FIFO with valid/ready on both sides
// =============================================================================

module tol_fifo #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================
  logic [WIDTH-1:0] data_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic push;
  logic pop;

  assign o_ready = (32'(level_r) < DEPTH);
  assign o_valid = (level_r != '0);
  assign o_data  = data_r[head_r];
  assign o_level = level_r;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == DEPTH - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_comb begin
    head_nxt  = pop ? next_ptr(head_r) : head_r;
    tail_nxt  = push ? next_ptr(tail_r) : tail_r;
    level_nxt = level_r + LEVEL_W'(push) - LEVEL_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      level_r <= level_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      data_r[tail_r] <= i_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // reference queue and count of accepted items
  logic [  WIDTH-1:0] model_q  [$];
  logic [LEVEL_W-1:0] count_r;
  logic [  WIDTH-1:0] oldest;
  logic               model_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      model_q.delete();
      count_r <= '0;
    end else begin
      if (pop) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(i_data);
      end
      count_r <= count_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_comb begin
    model_empty = (model_q.size() == 0);
    oldest      = model_empty ? '0 : model_q[0];
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(level_r) <= DEPTH;
  endproperty
  property p_flags;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_level == count_r) && (o_valid == (count_r != '0)) && (o_ready == (32'(count_r) < DEPTH));
  endproperty
  property p_no_duplicate;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !model_empty;
  endproperty
  property p_no_loss;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !model_empty |-> o_valid;
  endproperty
  property p_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) pop |-> (o_data == oldest);
  endproperty
  property p_hold_data;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_valid && !i_ready) |=> (o_valid && $stable(o_data));
  endproperty
  a_no_overflow : assert property (p_no_overflow);
  a_flags : assert property (p_flags);
  a_no_duplicate : assert property (p_no_duplicate);
  a_no_loss : assert property (p_no_loss);
  a_order : assert property (p_order);
  a_hold_data : assert property (p_hold_data);
`endif

endmodule
