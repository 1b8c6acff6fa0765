// =============================================================================
// tol_gkp_llr_lane.sv : one lane of the GKP LLR pipeline
// =============================================================================

module tol_gkp_llr_lane (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  tol_pkg::xw_t    i_x,             // stage 0
    // the noise range ends below the top bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::noise_t i_noise,         // stage 2
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            i_energy_valid,  // stage 6
    input  logic            i_pair_valid,    // stage 9
    input  logic            i_erase,         // stage 13
    output tol_pkg::llr_t   o_llr            // stage 14
);

  // ===========================================================================
  // Sizes and formats
  // ===========================================================================
  localparam int unsigned LSE_LATENCY = 3;  // tol_lse, checked by a_lse_valid
  localparam int unsigned X_W = tol_pkg::XW_W;
  localparam int unsigned X_FRAC = X_W - 1;
  localparam int unsigned CQ_W = $clog2(tol_pkg::NOISE_C_MAX + 1);
  localparam int unsigned PROD_W = CQ_W + X_W;  // c*x
  localparam int unsigned SPLIT = PROD_W / 2;  // c*x times x in two halves
  localparam int unsigned HIGH_W = PROD_W - SPLIT;
  localparam int unsigned CROSS_SHIFT = X_FRAC + 1;  // the 2*n*x term of (x+n)^2
  localparam int unsigned TAIL_SHIFT = 2 * X_FRAC - CROSS_SHIFT;
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned ENERGY_W = TERM_W - TAIL_SHIFT;  // Q.8
  localparam int unsigned PAIR_W = ENERGY_W + 1;
  localparam int unsigned EVEN_W = ENERGY_W + 2;
  localparam int unsigned DIFF_W = EVEN_W + 1;
  localparam int unsigned LLR_SHIFT = 6;  // Q.8 to Q.2
  localparam int signed LLR_MAX = tol_pkg::LLR_MAX;
  localparam int signed DIFF_HIGH = (LLR_MAX + 1) * (1 << LLR_SHIFT) - (1 << (LLR_SHIFT - 1));
  localparam int signed DIFF_LOW = -DIFF_HIGH - 1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ENERGY_W-1:0] energy_t;
  typedef logic signed [PAIR_W-1:0] pair_t;

  // ===========================================================================
  // Stage 1, 2: sample waits for its noise entry
  // ===========================================================================
  logic signed [X_W-1:0] x1_r;
  logic signed [X_W-1:0] x2_r;

  always_ff @(posedge i_clk) begin
    x1_r <= i_x;
    x2_r <= x1_r;
  end

  // ===========================================================================
  // Stage 3: c*x
  // ===========================================================================
  logic signed [PROD_W-1:0] product3_r;
  logic signed [   X_W-1:0] x3_r;
  logic        [  CQ_W-1:0] cq3_r;

  always_ff @(posedge i_clk) begin
    product3_r <= $signed({1'b0, i_noise[CQ_W-1:0]}) * x2_r;
    x3_r       <= x2_r;
    cq3_r      <= i_noise[CQ_W-1:0];
  end

  // ===========================================================================
  // Stage 4: c*x*x in two halves, cross terms n*c*x + 2^11*n^2*c
  // ===========================================================================
  // floor((floor(cX^2 / 2^13) + ncX + 2^11 n^2 c) / 2^11) equals the floor of
  // c(X + 4096n)^2 / 2^24 exactly, because the terms added after the first
  // floor are integers.
  logic signed [HIGH_W+X_W-1:0] high4_r;
  logic signed [   SPLIT+X_W:0] low4_r;
  term_t       [           3:0] cross4_r;
  logic signed [    TERM_W-1:0] cq_one;
  logic signed [    TERM_W-1:0] cq_four;
  logic signed [    TERM_W-1:0] cx_one;
  logic signed [    TERM_W-1:0] cx_two;

  assign cq_one  = TERM_W'({cq3_r, TAIL_SHIFT'(0)});
  assign cq_four = TERM_W'({cq3_r, (TAIL_SHIFT + 2)'(0)});
  assign cx_one  = TERM_W'(product3_r);
  assign cx_two  = cx_one <<< 1;

  always_ff @(posedge i_clk) begin
    high4_r     <= $signed(product3_r[PROD_W-1:SPLIT]) * x3_r;
    low4_r      <= $signed({1'b0, product3_r[SPLIT-1:0]}) * x3_r;
    cross4_r[0] <= cq_four - cx_two;  // n = -2
    cross4_r[1] <= cq_one - cx_one;  // n = -1
    cross4_r[2] <= cq_one + cx_one;  // n = +1
    cross4_r[3] <= cq_four + cx_two;  // n = +2
  end

  // ===========================================================================
  // Stage 5: c*x^2 / 2^13
  // ===========================================================================
  logic signed [TERM_W-1:0] square5_r;
  term_t       [       3:0] cross5_r;

  always_ff @(posedge i_clk) begin
    square5_r <= (TERM_W'(high4_r) <<< (SPLIT - CROSS_SHIFT)) + TERM_W'(low4_r >>> CROSS_SHIFT);
    cross5_r  <= cross4_r;
  end

  // ===========================================================================
  // Stage 6: energies E_n - 1
  // ===========================================================================
  // The LSE tree gets ~floor(term / 2^11), which is E_n - 1. The offset is
  // common to every term and cancels in the even - odd difference.
  term_t   [4:0] term;
  energy_t [4:0] energy6_r;

  assign term[0] = square5_r + cross5_r[0];
  assign term[1] = square5_r + cross5_r[1];
  assign term[2] = square5_r;
  assign term[3] = square5_r + cross5_r[2];
  assign term[4] = square5_r + cross5_r[3];

  always_ff @(posedge i_clk) begin
    for (int unsigned n = 0; n < 5; n++) begin
      energy6_r[n] <= ~term[n][TERM_W-1:TAIL_SHIFT];
    end
  end

  // ===========================================================================
  // Stages 7 to 12: LSE tree
  // ===========================================================================
  logic        [            2:0] lse_valid;
  logic signed [     PAIR_W-1:0] pair_sum;
  logic signed [     PAIR_W-1:0] odd_sum;
  logic signed [     EVEN_W-1:0] even_sum;
  energy_t     [LSE_LATENCY-1:0] far_r;
  pair_t       [LSE_LATENCY-1:0] odd_r;

  tol_lse #(
      .IN_W    (ENERGY_W),
      .FRAC    (8),
      .IDX_FRAC(5)
  ) u_lse_pair (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_energy_valid),
      .i_a    (energy6_r[0]),
      .i_b    (energy6_r[2]),
      .o_valid(lse_valid[0]),
      .o_sum  (pair_sum)
  );

  tol_lse #(
      .IN_W    (ENERGY_W),
      .FRAC    (8),
      .IDX_FRAC(5)
  ) u_lse_odd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_energy_valid),
      .i_a    (energy6_r[1]),
      .i_b    (energy6_r[3]),
      .o_valid(lse_valid[1]),
      .o_sum  (odd_sum)
  );

  always_ff @(posedge i_clk) begin
    far_r[0] <= energy6_r[4];
    odd_r[0] <= odd_sum;
    for (int unsigned stage = 1; stage < LSE_LATENCY; stage++) begin
      far_r[stage] <= far_r[stage-1];
      odd_r[stage] <= odd_r[stage-1];
    end
  end

  tol_lse #(
      .IN_W    (PAIR_W),
      .FRAC    (8),
      .IDX_FRAC(5)
  ) u_lse_even (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pair_valid),
      .i_a    (pair_sum),
      .i_b    (PAIR_W'(far_r[LSE_LATENCY-1])),
      .o_valid(lse_valid[2]),
      .o_sum  (even_sum)
  );

  // ===========================================================================
  // Stage 13: even - odd
  // ===========================================================================
  logic signed [DIFF_W-1:0] diff13_r;

  always_ff @(posedge i_clk) begin
    diff13_r <= DIFF_W'(even_sum) - DIFF_W'(odd_r[LSE_LATENCY-1]);
  end

  // ===========================================================================
  // Stage 14: round, saturate, erase
  // ===========================================================================
  // Saturation compares the Q.8 difference itself so that the rounding
  // increment and the range check run side by side.
  tol_pkg::llr_t rounded;
  tol_pkg::llr_t llr14_r;

  assign rounded = diff13_r[LLR_SHIFT+:tol_pkg::LLR_W] + tol_pkg::llr_t'(diff13_r[LLR_SHIFT-1]);

  always_ff @(posedge i_clk) begin
    if (i_erase) begin
      llr14_r <= '0;
    end else if (diff13_r >= DIFF_W'(DIFF_HIGH)) begin
      llr14_r <= tol_pkg::llr_t'(LLR_MAX);
    end else if (diff13_r <= DIFF_W'(DIFF_LOW)) begin
      llr14_r <= tol_pkg::llr_t'(-LLR_MAX);
    end else begin
      llr14_r <= rounded;
    end
  end

  assign o_llr = llr14_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The pair valid of the parent must meet the first two sums, and the delay
  // line of the odd sum must meet the even sum. The odd valid is delayed
  // here with a reset, because $past would reach back before a short reset.
  logic [LSE_LATENCY-1:0] sva_odd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_odd_valid_r <= '0;
    end else begin
      sva_odd_valid_r <= LSE_LATENCY'({sva_odd_valid_r, lse_valid[1]});
    end
  end

  property p_lse_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      (lse_valid[0] == i_pair_valid) && (lse_valid[1] == i_pair_valid)
      && (lse_valid[2] == sva_odd_valid_r[LSE_LATENCY-1]);
  endproperty
  a_lse_valid :
  assert property (p_lse_valid);
`endif

endmodule
