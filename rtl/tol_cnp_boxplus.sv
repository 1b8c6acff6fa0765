// =============================================================================
// tol_cnp_boxplus.sv : two-stage sum-product box-plus with bypass
// =============================================================================

module tol_cnp_boxplus #(
    parameter int unsigned VALUE_W = 10,
    parameter int unsigned LATENCY = 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_a_has,
    input  logic [VALUE_W-1:0] i_a,
    input  logic               i_b_has,
    input  logic [VALUE_W-1:0] i_b,
    output logic               o_has,
    output logic [VALUE_W-1:0] o_value
);

  // a [+] b = lse(0, a + b) - lse(a, b), with lse at F = 4, R = 4. An operand
  // without a value passes the other one through with the same latency.
  localparam int unsigned FRAC = 4;
  localparam int unsigned IDX_FRAC = 4;
  localparam int unsigned SUM_W = VALUE_W + 1;
  localparam int unsigned LSE_W = SUM_W + 1;
  localparam int unsigned STRUCT_LATENCY = 2;
  localparam logic signed [VALUE_W-1:0] VALUE_MAX = {1'b0, {(VALUE_W - 1) {1'b1}}};

  // ===========================================================================
  // Stage 1: operands and their sum
  // ===========================================================================
  logic                      a_has1_r;
  logic                      b_has1_r;
  logic signed [VALUE_W-1:0] a1_r;
  logic signed [VALUE_W-1:0] b1_r;
  logic signed [  SUM_W-1:0] sum1_r;

  always_ff @(posedge i_clk) begin
    a_has1_r <= i_a_has;
    b_has1_r <= i_b_has;
    a1_r     <= signed'(i_a);
    b1_r     <= signed'(i_b);
    sum1_r   <= SUM_W'(signed'(i_a)) + SUM_W'(signed'(i_b));
  end

  // ===========================================================================
  // Stage 2: the two lse terms, or the pass-through value
  // ===========================================================================
  logic                      both1;
  logic                      both2;
  logic                      pair_valid2;
  logic signed [  LSE_W-1:0] zero_lse2;
  logic signed [  LSE_W-1:0] pair_lse2;
  logic                      has2_r;
  logic signed [VALUE_W-1:0] pass2_r;

  assign both1 = a_has1_r && b_has1_r;

  tol_lse #(
      .IN_W    (SUM_W),
      .FRAC    (FRAC),
      .IDX_FRAC(IDX_FRAC),
      .STAGES  (1)
  ) u_lse_zero (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(both1),
      .i_a    ('0),
      .i_b    (sum1_r),
      .o_valid(both2),
      .o_sum  (zero_lse2)
  );

  tol_lse #(
      .IN_W    (SUM_W),
      .FRAC    (FRAC),
      .IDX_FRAC(IDX_FRAC),
      .STAGES  (1)
  ) u_lse_pair (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(both1),
      .i_a    (SUM_W'(a1_r)),
      .i_b    (SUM_W'(b1_r)),
      .o_valid(pair_valid2),
      .o_sum  (pair_lse2)
  );

  always_ff @(posedge i_clk) begin
    has2_r  <= a_has1_r || b_has1_r;
    pass2_r <= a_has1_r ? a1_r : b1_r;
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  // The difference is never wider than the smaller operand, so it fits
  // VALUE_W. The subtraction belongs to the first stage of the next link.
  logic signed [LSE_W-1:0] difference;

  assign difference = zero_lse2 - pair_lse2;
  assign o_value    = both2 ? VALUE_W'(difference) : unsigned'(pass2_r);
  assign o_has      = has2_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (LATENCY != STRUCT_LATENCY) begin : g_bad_latency
    $fatal(1, "tol_cnp_boxplus: built for %0d stages, LATENCY is %0d", STRUCT_LATENCY, LATENCY);
  end

`ifndef SYNTHESIS
  function automatic logic [VALUE_W-1:0] magnitude(input logic signed [VALUE_W-1:0] value);
    return unsigned'(value < 0 ? -value : value);
  endfunction

  logic [VALUE_W-1:0] smaller2_r;
  logic [VALUE_W-1:0] out_magnitude;

  assign out_magnitude = magnitude(signed'(o_value));

  always_ff @(posedge i_clk) begin
    smaller2_r <= (magnitude(a1_r) < magnitude(b1_r)) ? magnitude(a1_r) : magnitude(b1_r);
  end

  property p_lse_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) both2 == pair_valid2;
  endproperty
  property p_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      both2 |-> (difference <= LSE_W'(VALUE_MAX)) && (difference >= -LSE_W'(VALUE_MAX));
  endproperty
  property p_no_growth;
    @(posedge i_clk) disable iff (!i_rst_n) both2 |-> out_magnitude <= smaller2_r;
  endproperty
  a_lse_aligned :
  assert property (p_lse_aligned);
  a_in_range :
  assert property (p_in_range);
  a_no_growth :
  assert property (p_no_growth);
`endif

endmodule
