// =============================================================================
// tol_iterctl_budget_formal.sv : proof harness of the cycle budget check
// =============================================================================

module tol_iterctl_budget_formal (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic [tol_pkg::CYCLE_W-1:0] i_deadline,
    input logic [tol_pkg::CYCLE_W-1:0] i_queue_limit,
    input logic [                 4:0] i_backlog,
    input logic [                15:0] i_tail,
    input logic [                15:0] i_step,
    input logic [                15:0] i_iter_len,
    input logic [                15:0] i_write_len,
    input logic                        i_osd
);

  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned SETTLE = 3;
  localparam int unsigned NEAR = 1 << 28;  // cycles between now and a limit
  localparam logic [CYCLE_W-1:0] RESTART_SETTLE = CYCLE_W'(tol_pkg::RESTART_SETTLE);
  localparam logic [CYCLE_W-1:0] OSD_SETTLE = CYCLE_W'(tol_pkg::OSD_SETTLE);
  localparam logic [CYCLE_W-1:0] OSD_COST = CYCLE_W'(tol_pkg::OSD_COST);

  // modular a <= b for cycle numbers less than 2^31 apart
  function automatic logic not_after(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic [CYCLE_W-1:0] diff;
    diff = b - a;
    return !diff[CYCLE_W-1];
  endfunction

  function automatic logic near(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic signed [CYCLE_W-1:0] diff;
    diff = $signed(b - a);
    return (diff < $signed(CYCLE_W'(NEAR))) && (diff > -$signed(CYCLE_W'(NEAR)));
  endfunction

  // ===========================================================================
  // Cycle counter and reset
  // ===========================================================================
  // The counter starts anywhere and counts every cycle, as the free-running
  // cycle number of tol_top does.
  logic               init_r = 1'b1;
  logic [CYCLE_W-1:0] cycle_r;
  logic [CYCLE_W-1:0] cycle_1ago_r;
  logic [CYCLE_W-1:0] cycle_2ago_r;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    cycle_r      <= cycle_r + 1'b1;
    cycle_1ago_r <= cycle_r;
    cycle_2ago_r <= cycle_1ago_r;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic valid;
  logic iter_ok;
  logic restart_ok;
  logic osd_ok;

  tol_iterctl_budget u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cycle      (cycle_r),
      .i_deadline   (i_deadline),
      .i_queue_limit(i_queue_limit),
      .i_backlog    (i_backlog),
      .i_tail       (i_tail),
      .i_step       (i_step),
      .i_iter_len   (i_iter_len),
      .i_write_len  (i_write_len),
      .i_osd        (i_osd),
      .o_valid      (valid),
      .o_iter_ok    (iter_ok),
      .o_restart_ok (restart_ok),
      .o_osd_ok     (osd_ok)
  );

  // ===========================================================================
  // Input limits
  // ===========================================================================
  // Deadlines and queue limits less TAIL lie within 2^28 cycles of now. The
  // window latency bound is 16 bits, so real values are far closer.
  logic [CYCLE_W-1:0] deadline_tail;
  logic [CYCLE_W-1:0] queue_tail;

  assign deadline_tail = i_deadline - CYCLE_W'(i_tail);
  assign queue_tail    = i_queue_limit - CYCLE_W'(i_tail);

  always_comb begin
    assume (near(cycle_r, deadline_tail));
    assume (near(cycle_r, queue_tail));
  end

  // ===========================================================================
  // Input history
  // ===========================================================================
  // Entry k of each history holds the input of k cycles ago.
  localparam int unsigned HISTORY = 4;

  logic [HISTORY:1][CYCLE_W-1:0] deadline_r;
  logic [HISTORY:1][CYCLE_W-1:0] queue_limit_r;
  logic [HISTORY:1][        4:0] backlog_r;
  logic [HISTORY:1][       15:0] tail_r;
  logic [HISTORY:1][       15:0] step_r;
  logic [HISTORY:1][       15:0] iter_len_r;
  logic [HISTORY:1][       15:0] write_len_r;
  logic [HISTORY:1]              osd_r;
  logic [HISTORY:1][       20:0] product_r;
  logic [      3:0]              same_r;
  logic                          same;

  assign same = (i_deadline == deadline_r[1]) && (i_queue_limit == queue_limit_r[1])
      && (i_backlog == backlog_r[1]) && (i_tail == tail_r[1]) && (i_step == step_r[1])
      && (i_iter_len == iter_len_r[1]) && (i_write_len == write_len_r[1]) && (i_osd == osd_r[1]);

  always_ff @(posedge i_clk) begin
    deadline_r    <= {deadline_r[HISTORY-1:1], i_deadline};
    queue_limit_r <= {queue_limit_r[HISTORY-1:1], i_queue_limit};
    backlog_r     <= {backlog_r[HISTORY-1:1], i_backlog};
    tail_r        <= {tail_r[HISTORY-1:1], i_tail};
    step_r        <= {step_r[HISTORY-1:1], i_step};
    iter_len_r    <= {iter_len_r[HISTORY-1:1], i_iter_len};
    write_len_r   <= {write_len_r[HISTORY-1:1], i_write_len};
    osd_r         <= {osd_r[HISTORY-1:1], i_osd};
    product_r     <= {product_r[HISTORY-1:1], 21'(i_backlog) * 21'(i_step)};
    if (!i_rst_n || !same) begin
      same_r <= '0;
    end else if (same_r != '1) begin
      same_r <= same_r + 1'b1;
    end
  end

  // ===========================================================================
  // Reference
  // ===========================================================================
  // The formula of the cycle budget, once on the current inputs for the fit
  // properties, and once on the inputs as the pipeline sampled them for the
  // flag properties: the limit terms and the drain of 4 cycles ago, the
  // iteration length of 3, and now written as the cycle of 2 cycles ago plus
  // 2. The valid property makes both the same whenever the flags count.
  // The BACKLOG x STEP product is taken in the cycle of its inputs and then
  // delayed, because the solvers cannot match a product of delayed inputs
  // with the design's delayed product. An iteration needs I + P, so that
  // its last write lands by the limit, and a restart its drain I + P +
  // RESTART_SETTLE and then such an iteration. With post-processing on, an
  // iteration and a restart keep L_osd = I + P + OSD_SETTLE + OSD_COST in
  // reserve, and the post-processing run itself needs L_osd.
  logic [CYCLE_W-1:0] osd_len;
  logic [CYCLE_W-1:0] reserve;
  logic [CYCLE_W-1:0] room;
  logic [CYCLE_W-1:0] iter_end;
  logic [CYCLE_W-1:0] restart_end;
  logic [CYCLE_W-1:0] osd_end;
  logic [CYCLE_W-1:0] past_deadline_tail;
  logic [CYCLE_W-1:0] past_queue_tail;
  logic [CYCLE_W-1:0] past_nearest;
  logic [       20:0] past_product;
  logic [CYCLE_W-1:0] past_limit;
  logic [CYCLE_W-1:0] past_drain;
  logic [CYCLE_W-1:0] past_iter_end;
  logic [CYCLE_W-1:0] past_restart_end;
  logic [CYCLE_W-1:0] past_osd_len;
  logic [CYCLE_W-1:0] past_reserve;
  logic [CYCLE_W-1:0] past_osd_end;

  assign osd_len = CYCLE_W'(19'(i_iter_len) + 19'(i_write_len) + 19'(OSD_SETTLE) + 19'(OSD_COST));
  assign reserve = i_osd ? osd_len : '0;
  assign room = CYCLE_W'(i_iter_len) + (i_osd ? CYCLE_W'((19'(i_iter_len) << 1)
      + (19'(i_write_len) * 19'd3) + 19'(RESTART_SETTLE) + 19'(OSD_SETTLE) + 19'(OSD_COST))
      : CYCLE_W'(i_iter_len) + 2 * CYCLE_W'(i_write_len) + RESTART_SETTLE);
  assign iter_end = cycle_r + CYCLE_W'(i_iter_len) + CYCLE_W'(i_write_len) + reserve;
  assign restart_end = cycle_r + room;
  assign osd_end = cycle_r + osd_len;

  assign past_deadline_tail = deadline_r[4] - CYCLE_W'(tail_r[4]);
  assign past_queue_tail = queue_limit_r[4] - CYCLE_W'(tail_r[4]);
  assign past_nearest = not_after(
      past_deadline_tail, past_queue_tail
  ) ? past_deadline_tail : past_queue_tail;
  assign past_product = product_r[4];
  assign past_limit = past_nearest - CYCLE_W'(past_product);
  assign past_drain = osd_r[4] ? CYCLE_W'((19'(iter_len_r[4]) << 1) + (19'(write_len_r[4]) * 19'd3)
      + 19'(RESTART_SETTLE) + 19'(OSD_SETTLE) + 19'(OSD_COST))
      : CYCLE_W'(iter_len_r[4]) + 2 * CYCLE_W'(write_len_r[4]) + RESTART_SETTLE;
  assign past_osd_len = CYCLE_W'(19'(iter_len_r[4]) + 19'(write_len_r[4]) + 19'(OSD_SETTLE)
      + 19'(OSD_COST));
  assign past_reserve = osd_r[4] ? past_osd_len : '0;
  assign past_iter_end = cycle_2ago_r + (CYCLE_W'(iter_len_r[3]) + CYCLE_W'(write_len_r[3])
      + past_reserve + 2);
  assign past_restart_end = cycle_2ago_r + (CYCLE_W'(iter_len_r[3]) + past_drain + 2);
  assign past_osd_end = cycle_2ago_r + (past_osd_len + 2);

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r && i_rst_n) begin
`ifdef CHECK_VALID
      // valid exactly when the inputs have not changed for SETTLE + 1 cycles
      a_valid : assert (valid == (same && 32'(same_r) > SETTLE));
      // and then the inputs the pipeline sampled are the current ones
      a_valid_inputs :
      assert (!valid || (deadline_r[4] == i_deadline && queue_limit_r[4] == i_queue_limit &&
                         backlog_r[4] == i_backlog && tail_r[4] == i_tail &&
                         step_r[4] == i_step && iter_len_r[3] == i_iter_len &&
                         iter_len_r[4] == i_iter_len && write_len_r[3] == i_write_len &&
                         write_len_r[4] == i_write_len &&
                         osd_r[4] == i_osd && cycle_2ago_r + 2 == cycle_r));
`endif
`ifdef CHECK_ITER_FLAG
      a_iter_flag : assert (!valid || iter_ok == not_after(past_iter_end, past_limit));
`endif
`ifdef CHECK_RESTART_FLAG
      a_restart_flag : assert (!valid || restart_ok == not_after(past_restart_end, past_limit));
`endif
`ifdef CHECK_OSD_FLAG
      a_osd_flag : assert (!valid || osd_ok == not_after(past_osd_end, past_limit));
`endif
`ifdef CHECK_ITER_FITS
      // an allowed iteration writes last by the deadline less TAIL
      a_iter_fits : assert (!(valid && iter_ok) || not_after(iter_end, deadline_tail));
`endif
`ifdef CHECK_RESTART_FITS
      // an allowed restart drains and runs its first iteration by then too
      a_restart_fits : assert (!(valid && restart_ok) || not_after(restart_end, deadline_tail));
`endif
`ifdef CHECK_OSD_FITS
      // an allowed post-processing run ends by then too
      a_osd_fits : assert (!(valid && osd_ok) || not_after(osd_end, deadline_tail));
`endif
    end
  end

`ifdef COVER_BUDGET
  always_comb begin
    if (!init_r && i_rst_n) begin
      c_iter_ok : cover (valid && iter_ok && !restart_ok);
      c_iter_refused : cover (valid && !iter_ok);
      c_restart_ok : cover (valid && restart_ok && i_backlog != '0);
      c_osd_ok : cover (valid && i_osd && osd_ok && !iter_ok);
    end
  end
`endif

endmodule
