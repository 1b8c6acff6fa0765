// =============================================================================
// tol_iterctl_budget.sv : cycle budget check of the iteration controller
// =============================================================================

module tol_iterctl_budget #(
    parameter int unsigned OSD_CYCLES = tol_pkg::OSD_COST
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [tol_pkg::CYCLE_W-1:0] i_cycle,
    input  logic [tol_pkg::CYCLE_W-1:0] i_deadline,
    input  logic [tol_pkg::CYCLE_W-1:0] i_queue_limit,
    input  logic [                 4:0] i_backlog,
    input  logic [                15:0] i_tail,
    input  logic [                15:0] i_step,
    input  logic [                15:0] i_iter_len,
    input  logic [                15:0] i_write_len,
    input  logic                        i_osd,
    output logic                        o_valid,
    output logic                        o_iter_ok,
    output logic                        o_restart_ok,
    output logic                        o_osd_ok
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned SETTLE = 3;
  localparam logic [CYCLE_W-1:0] ITER_AHEAD = 2;
  localparam logic [18:0] RESTART_SETTLE = 19'(tol_pkg::RESTART_SETTLE);
  localparam logic [18:0] OSD_FIXED = 19'(tol_pkg::OSD_SETTLE + OSD_CYCLES);

  // modular a <= b for cycle numbers less than 2^31 apart
  function automatic logic not_after(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic [CYCLE_W-1:0] diff;
    diff = b - a;
    return !diff[CYCLE_W-1];
  endfunction

  // ===========================================================================
  // Limit pipeline
  // ===========================================================================
  // limit = min(D - TAIL, Q - TAIL) - BACKLOG * STEP, one add or one product
  // per stage. The check is exact only once the inputs have been steady for
  // the depth of the pipeline, so it reports not valid until then.
  logic [CYCLE_W-1:0] deadline_tail_r;
  logic [CYCLE_W-1:0] queue_tail_r;
  logic [       20:0] product_r;
  logic [       20:0] product2_r;
  logic [CYCLE_W-1:0] nearest_r;
  logic [CYCLE_W-1:0] limit_r;
  logic [CYCLE_W-1:0] iter_add_r;
  logic [       18:0] drain_r;
  logic [CYCLE_W-1:0] restart_add_r;
  logic [CYCLE_W-1:0] osd_add_r;
  logic [CYCLE_W-1:0] iter_need_r;
  logic [CYCLE_W-1:0] restart_need_r;
  logic [CYCLE_W-1:0] osd_need_r;
  logic               iter_ok_r;
  logic               restart_ok_r;
  logic               osd_ok_r;
  logic [       18:0] osd_len_r;
  logic [       18:0] reserve;
  logic [       18:0] drain_plain;
  logic [       18:0] drain_osd;
  logic               osd_r;

  always_ff @(posedge i_clk) begin
    deadline_tail_r <= i_deadline - CYCLE_W'(i_tail);
    queue_tail_r    <= i_queue_limit - CYCLE_W'(i_tail);
    product_r       <= 21'(i_backlog) * 21'(i_step);
    nearest_r       <= not_after(deadline_tail_r, queue_tail_r) ? deadline_tail_r : queue_tail_r;
    product2_r      <= product_r;
    limit_r         <= nearest_r - CYCLE_W'(product2_r);
  end

  // The need registers hold now + 1 + I + P, so the flags below are valid
  // for the cycle in which they are read and an admitted iteration writes
  // last by the limit. A restart needs its drain, at most I + P +
  // RESTART_SETTLE, and the first iteration of the next run with its write
  // phase, which drain_r carries. With post-processing on, both keep L_osd =
  // I + P + OSD_SETTLE + OSD_COST in reserve, the restart inside its drain,
  // and the post-processing run itself needs L_osd.
  assign reserve     = osd_r ? osd_len_r : '0;
  assign drain_plain = 19'(i_iter_len) + (19'(i_write_len) << 1) + RESTART_SETTLE;
  assign drain_osd   = (19'(i_iter_len) << 1) + (19'(i_write_len) * 19'd3) + RESTART_SETTLE
      + OSD_FIXED;

  always_ff @(posedge i_clk) begin
    osd_len_r      <= 19'(i_iter_len) + 19'(i_write_len) + OSD_FIXED;
    drain_r        <= i_osd ? drain_osd : drain_plain;
    iter_add_r     <= CYCLE_W'(i_iter_len) + CYCLE_W'(i_write_len) + CYCLE_W'(reserve) + ITER_AHEAD;
    osd_add_r      <= CYCLE_W'(osd_len_r) + ITER_AHEAD;
    restart_add_r  <= CYCLE_W'(i_iter_len) + CYCLE_W'(drain_r) + ITER_AHEAD;
    iter_need_r    <= i_cycle + iter_add_r;
    restart_need_r <= i_cycle + restart_add_r;
    osd_need_r     <= i_cycle + osd_add_r;
    iter_ok_r      <= not_after(iter_need_r, limit_r);
    restart_ok_r   <= not_after(restart_need_r, limit_r);
    osd_ok_r       <= not_after(osd_need_r, limit_r);
  end

  // ===========================================================================
  // Input steadiness
  // ===========================================================================
  logic [CYCLE_W-1:0] deadline_r;
  logic [CYCLE_W-1:0] queue_limit_r;
  logic [        4:0] backlog_r;
  logic [       15:0] tail_r;
  logic [       15:0] step_r;
  logic [       15:0] iter_len_r;
  logic [       15:0] write_len_r;
  logic [        2:0] steady_r;
  logic               changed;

  assign changed = (i_deadline != deadline_r) || (i_queue_limit != queue_limit_r)
      || (i_backlog != backlog_r) || (i_tail != tail_r) || (i_step != step_r)
      || (i_iter_len != iter_len_r) || (i_write_len != write_len_r) || (i_osd != osd_r);

  always_ff @(posedge i_clk) begin
    deadline_r    <= i_deadline;
    queue_limit_r <= i_queue_limit;
    backlog_r     <= i_backlog;
    tail_r        <= i_tail;
    step_r        <= i_step;
    iter_len_r    <= i_iter_len;
    write_len_r   <= i_write_len;
    osd_r         <= i_osd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || changed) begin
      steady_r <= '0;
    end else if (32'(steady_r) <= SETTLE) begin
      steady_r <= steady_r + 1'b1;
    end
  end

  assign o_valid      = (32'(steady_r) > SETTLE) && !changed;
  assign o_iter_ok    = iter_ok_r;
  assign o_restart_ok = restart_ok_r;
  assign o_osd_ok     = osd_ok_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the flags agree with the formula on the current inputs
  logic [CYCLE_W-1:0] ref_limit;
  logic [CYCLE_W-1:0] ref_deadline;
  logic [CYCLE_W-1:0] ref_queue;
  logic [CYCLE_W-1:0] ref_room;
  logic [CYCLE_W-1:0] ref_osd;
  logic [CYCLE_W-1:0] ref_reserve;

  always_comb begin
    ref_deadline = i_deadline - CYCLE_W'(i_tail);
    ref_queue = i_queue_limit - CYCLE_W'(i_tail);
    ref_limit = (not_after(ref_deadline, ref_queue) ? ref_deadline : ref_queue) -
        (32'(i_backlog) * 32'(i_step));
    ref_osd = CYCLE_W'(i_iter_len) + CYCLE_W'(i_write_len) + CYCLE_W'(OSD_FIXED);
    ref_reserve = i_osd ? ref_osd : '0;
    ref_room = 2 * CYCLE_W'(i_iter_len) + 2 * CYCLE_W'(i_write_len) + CYCLE_W'(RESTART_SETTLE)
        + ref_reserve;
  end

  property p_cycle_counts;
    @(posedge i_clk) disable iff (!i_rst_n) ##1 (i_cycle == $past(
        i_cycle
    ) + 1'b1);
  endproperty
  property p_iter_flag;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_iter_ok == not_after(
        i_cycle + CYCLE_W'(i_iter_len) + CYCLE_W'(i_write_len) + ref_reserve, ref_limit
    ));
  endproperty
  property p_restart_flag;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_restart_ok == not_after(
        i_cycle + ref_room, ref_limit
    ));
  endproperty
  property p_osd_flag;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_osd_ok == not_after(
        i_cycle + ref_osd, ref_limit
    ));
  endproperty
  // an allowed iteration writes last by the deadline less TAIL, a restart
  // with its drain too, and each leaves L_osd when post-processing is on
  logic signed [CYCLE_W-1:0] ref_iter_slack;
  logic signed [CYCLE_W-1:0] ref_restart_slack;
  logic signed [CYCLE_W-1:0] ref_osd_slack;

  assign ref_iter_slack = $signed(
      i_deadline - CYCLE_W'(i_tail) - i_cycle - CYCLE_W'(i_iter_len) - CYCLE_W'(i_write_len)
      - ref_reserve
  );
  assign ref_restart_slack = $signed(i_deadline - CYCLE_W'(i_tail) - i_cycle - ref_room);
  assign ref_osd_slack = $signed(i_deadline - CYCLE_W'(i_tail) - i_cycle - ref_osd);

  property p_iter_fits;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_iter_ok |-> (ref_iter_slack >= 0);
  endproperty
  property p_restart_fits;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_restart_ok |-> (ref_restart_slack >= 0);
  endproperty
  property p_osd_fits;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_osd_ok |-> (ref_osd_slack >= 0);
  endproperty
  a_iter_fits :
  assert property (p_iter_fits);
  a_restart_fits :
  assert property (p_restart_fits);
  a_cycle_counts :
  assert property (p_cycle_counts);
  a_iter_flag :
  assert property (p_iter_flag);
  a_restart_flag :
  assert property (p_restart_flag);
  a_osd_flag :
  assert property (p_osd_flag);
  a_osd_fits :
  assert property (p_osd_fits);
`endif

endmodule
