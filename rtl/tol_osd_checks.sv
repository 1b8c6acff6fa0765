// =============================================================================
// tol_osd_checks.sv : cluster check list of tol_osd
// =============================================================================

module tol_osd_checks #(
    parameter int unsigned CHECKS = tol_pkg::OSD_CHECKS,
    parameter int unsigned LANES  = tol_pkg::COL_CHECKS_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // checks of one variable, lane l in round i_add_round + i_add_next[l]
    input logic                                              i_add_valid,
    input logic                                              i_add_dedup,
    input logic [tol_pkg::ROUND_W-1:0]                       i_add_round,
    input logic [           LANES-1:0]                       i_add_lanes,
    input logic [           LANES-1:0]                       i_add_next,
    input logic [           LANES-1:0][tol_pkg::CHECK_W-1:0] i_add_check,

    output logic [$clog2(CHECKS+1)-1:0] o_count,
    output logic                        o_overflow,
    output logic                        o_busy,

    input  logic [  $clog2(CHECKS)-1:0] i_rd_index,
    output logic [tol_pkg::CHECK_W-1:0] o_rd_check,
    output logic [tol_pkg::ROUND_W-1:0] o_rd_round
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned CHECK_W = tol_pkg::CHECK_W;
  localparam int unsigned IDX_W = $clog2(CHECKS);
  localparam int unsigned CNT_W = $clog2(CHECKS + 1);
  localparam int unsigned SUM_W = $clog2(CHECKS + LANES + 1);
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);
  localparam int unsigned TREE = 1 << $clog2(LANES);

  // adder tree over the lanes
  function automatic logic [LANE_CNT_W-1:0] count_ones(input logic [LANES-1:0] bits);
    logic [LANE_CNT_W-1:0] sum[TREE];
    for (int unsigned l = 0; l < TREE; l++) begin
      sum[l] = (l < LANES) ? LANE_CNT_W'(bits[l]) : '0;
    end
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned l = 0; l < width; l++) begin
        sum[l] = sum[2*l] + sum[2*l+1];
      end
    end
    return sum[0];
  endfunction

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    logic [ROUND_W-1:0] round;
  } key_t;

  // ===========================================================================
  // Entries, in the order of the list
  // ===========================================================================
  logic [CHECK_W-1:0]             check_r    [CHECKS];
  logic [ROUND_W-1:0]             round_r    [CHECKS];
  logic [  CNT_W-1:0]             count_r;
  logic                           overflow_r;

  // ===========================================================================
  // Stage 1: lanes against the list
  // ===========================================================================
  key_t [  LANES-1:0]             key;
  logic [  LANES-1:0][CHECKS-1:0] hit;
  logic [  LANES-1:0]             in_list;
  logic [  LANES-1:0]             in_flight;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      key[l].check = i_add_check[l];
      key[l].round = i_add_round + ROUND_W'(i_add_next[l]);
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < CHECKS; e++) begin
      logic live;
      logic round_now;
      logic round_next;
      live       = (e < 32'(count_r));
      round_now  = live && (round_r[e] == i_add_round);
      round_next = live && (round_r[e] == i_add_round + 1'b1);
      for (int unsigned l = 0; l < LANES; l++) begin
        hit[l][e] = (i_add_next[l] ? round_next : round_now) && (check_r[e] == i_add_check[l]);
      end
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      in_list[l] = |hit[l];
    end
  end

  // ===========================================================================
  // Stage 2: append
  // ===========================================================================
  logic                        add2_valid_r;
  key_t [LANES-1:0]            key2_r;
  logic [LANES-1:0]            new2_r;
  logic [LANES-1:0][SUM_W-1:0] slot;
  logic [SUM_W-1:0]            count_sum;

  // The new checks of the word before are written in this cycle, so the
  // lanes are also compared against them.
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      in_flight[l] = 1'b0;
      for (int unsigned l2 = 0; l2 < LANES; l2++) begin
        if (add2_valid_r && new2_r[l2] && (key2_r[l2] == key[l])) begin
          in_flight[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      add2_valid_r <= 1'b0;
      new2_r       <= '0;
    end else begin
      add2_valid_r <= i_add_valid;
      for (int unsigned l = 0; l < LANES; l++) begin
        new2_r[l] <= i_add_valid && i_add_lanes[l]
            && (!i_add_dedup || (!in_list[l] && !in_flight[l]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    key2_r <= key;
  end

  // Each slot is the count plus the new lanes before it.
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      slot[l] = SUM_W'(count_r) + SUM_W'(count_ones(new2_r & LANES'((1 << l) - 1)));
    end
    count_sum = SUM_W'(count_r) + SUM_W'(count_ones(new2_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else if (add2_valid_r) begin
      count_r    <= (32'(count_sum) > CHECKS) ? CNT_W'(CHECKS) : CNT_W'(count_sum);
      overflow_r <= overflow_r || (32'(count_sum) > CHECKS);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (new2_r[l] && (32'(slot[l]) < CHECKS)) begin
        check_r[IDX_W'(slot[l])] <= key2_r[l].check;
        round_r[IDX_W'(slot[l])] <= key2_r[l].round;
      end
    end
  end

  assign o_count    = count_r;
  assign o_overflow = overflow_r;
  assign o_busy     = add2_valid_r;
  assign o_rd_check = check_r[i_rd_index];
  assign o_rd_round = round_r[i_rd_index];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [LANES-1:0] multi_hit;
  logic             lanes_repeat;

  always_comb begin
    lanes_repeat = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      multi_hit[l] = !$onehot0(hit[l]);
      for (int unsigned l2 = l + 1; l2 < LANES; l2++) begin
        if (i_add_lanes[l] && i_add_lanes[l2] && (key[l] == key[l2])) begin
          lanes_repeat = 1'b1;
        end
      end
    end
  end

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= CHECKS;
  endproperty
  property p_entry_unique;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_add_valid |-> (multi_hit == '0);
  endproperty
  property p_lanes_distinct;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_add_valid |-> !lanes_repeat;
  endproperty
  a_count_bound :
  assert property (p_count_bound);
  a_entry_unique :
  assert property (p_entry_unique);
  a_lanes_distinct :
  assert property (p_lanes_distinct);
`endif

endmodule
