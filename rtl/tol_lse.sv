// =============================================================================
// tol_lse.sv : pipelined two-input log-sum-exp
// =============================================================================

module tol_lse #(
    parameter int unsigned IN_W     = 12,
    parameter int unsigned FRAC     = 4,
    parameter int unsigned IDX_FRAC = 4,
    parameter int unsigned STAGES   = 3
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [IN_W-1:0] i_a,
    input  logic signed [IN_W-1:0] i_b,
    output logic                   o_valid,
    output logic signed [  IN_W:0] o_sum
);

  localparam int unsigned LSE_LATENCY = STAGES;
  localparam int unsigned RANGE_LSB = FRAC + 3;  // distances of 8 and more
  localparam int unsigned INDEX_LSB = FRAC - IDX_FRAC;
  localparam int unsigned INDEX_W = IDX_FRAC + 3;
  localparam int unsigned DIFF_W = IN_W + 1;
  localparam int unsigned OUT_W = IN_W + 1;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (IDX_FRAC > FRAC || IN_W < RANGE_LSB + 1) begin : g_bad_params
    $fatal(1, "tol_lse: unsupported IN_W %0d, FRAC %0d, IDX_FRAC %0d", IN_W, FRAC, IDX_FRAC);
  end

  if (STAGES < 1 || STAGES > 3) begin : g_bad_stages
    $fatal(1, "tol_lse: STAGES %0d outside 1 to 3", STAGES);
  end

  // ===========================================================================
  // Stage 1: larger input and distance
  // ===========================================================================
  // STAGES 3 and 2 register this stage. With one stage the whole lse sits
  // in front of the output register, for the sequential check-node chain.
  logic signed [DIFF_W-1:0] diff_ab;
  logic signed [DIFF_W-1:0] diff_ba;
  logic                     a_larger;
  logic signed [  IN_W-1:0] max1;
  logic        [DIFF_W-1:0] dist1;
  logic signed [  IN_W-1:0] stage2_max;
  // Distance bits below the table step never reach the lookup.
  // verilator lint_off UNUSEDSIGNAL
  logic        [DIFF_W-1:0] stage2_dist;
  // verilator lint_on UNUSEDSIGNAL

  assign diff_ab  = DIFF_W'(i_a) - DIFF_W'(i_b);
  assign diff_ba  = DIFF_W'(i_b) - DIFF_W'(i_a);
  assign a_larger = !diff_ab[DIFF_W-1];
  assign max1     = a_larger ? i_a : i_b;
  assign dist1    = a_larger ? diff_ab : diff_ba;

  if (STAGES >= 2) begin : g_stage1_reg
    logic signed [  IN_W-1:0] max1_r;
    logic        [DIFF_W-1:0] dist1_r;

    always_ff @(posedge i_clk) begin
      max1_r  <= max1;
      dist1_r <= dist1;
    end

    assign stage2_max  = max1_r;
    assign stage2_dist = dist1_r;
  end else begin : g_stage1_wire
    assign stage2_max  = max1;
    assign stage2_dist = dist1;
  end

  // ===========================================================================
  // Stage 2: correction lookup
  // ===========================================================================
  logic                      near;
  logic        [INDEX_W-1:0] table_index;
  logic        [   FRAC-1:0] table_value;
  logic        [   FRAC-1:0] correction2;
  logic signed [   IN_W-1:0] stage3_max;
  logic        [   FRAC-1:0] stage3_correction;

  assign near        = (stage2_dist[DIFF_W-1:RANGE_LSB] == '0);
  assign table_index = stage2_dist[RANGE_LSB-1:INDEX_LSB];
  assign correction2 = near ? table_value : '0;

  if (FRAC == 8 && IDX_FRAC == 5) begin : g_table_f8_i5
    assign table_value = tol_lse_table::LSE_TABLE_F8_I5[table_index];
  end else if (FRAC == 4 && IDX_FRAC == 4) begin : g_table_f4_i4
    assign table_value = tol_lse_table::LSE_TABLE_F4_I4[table_index];
  end else begin : g_table_missing
    $fatal(1, "tol_lse: no generated table for FRAC %0d, IDX_FRAC %0d", FRAC, IDX_FRAC);
  end

  if (STAGES == 3) begin : g_stage2_reg
    logic signed [IN_W-1:0] max2_r;
    logic        [FRAC-1:0] correction2_r;

    always_ff @(posedge i_clk) begin
      max2_r        <= stage2_max;
      correction2_r <= correction2;
    end

    assign stage3_max        = max2_r;
    assign stage3_correction = correction2_r;
  end else begin : g_stage2_wire
    assign stage3_max        = stage2_max;
    assign stage3_correction = correction2;
  end

  // ===========================================================================
  // Stage 3: sum
  // ===========================================================================
  logic signed [OUT_W-1:0] sum3_r;

  always_ff @(posedge i_clk) begin
    sum3_r <= OUT_W'(stage3_max) + OUT_W'(stage3_correction);
  end

  assign o_sum = sum3_r;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic [LSE_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= LSE_LATENCY'({valid_r, i_valid});
    end
  end

  assign o_valid = valid_r[LSE_LATENCY-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_valid_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LSE_LATENCY o_valid;
  endproperty
  property p_idle_latency;
    @(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LSE_LATENCY !o_valid;
  endproperty
  property p_sum_bounds;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LSE_LATENCY(o_sum >= OUT_W'($past(
        i_a, LSE_LATENCY
    ))) && (o_sum >= OUT_W'($past(
        i_b, LSE_LATENCY
    ))) && ((o_sum < OUT_W'($past(
        i_a, LSE_LATENCY
    )) + OUT_W'(1 << FRAC)) || (o_sum < OUT_W'($past(
        i_b, LSE_LATENCY
    )) + OUT_W'(1 << FRAC)));
  endproperty
  a_valid_latency :
  assert property (p_valid_latency);
  a_idle_latency :
  assert property (p_idle_latency);
  a_sum_bounds :
  assert property (p_sum_bounds);
`endif

endmodule
