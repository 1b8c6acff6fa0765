// =============================================================================
// tol_iterctl_formal.sv : proof harness of the window cycle budget
// =============================================================================

module tol_iterctl_formal #(
    parameter int unsigned NCP       = 2,
    parameter int unsigned ITER_MAX  = 8,
    parameter int unsigned FIX_MAX   = 8,
    parameter int unsigned OSD_MAX   = 8,
    parameter int unsigned OSD_COST  = 16,
    parameter int unsigned K_END     = 24
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_run,
    input tol_pkg::dec_cfg_t                    i_cfg,
    input logic                                 i_active_copy,
    input logic              [tol_pkg::CYCLE_W-1:0] i_cycle,
    input logic                                 i_start,
    input logic              [tol_pkg::ROUND_W-1:0] i_commit,
    input logic              [tol_pkg::CYCLE_W-1:0] i_deadline,
    input logic              [tol_pkg::CYCLE_W-1:0] i_queue_limit,
    input logic              [               4:0] i_backlog,
    input logic                                 i_release,
    input logic                                 i_issue_end,
    input logic                                 i_report,
    input logic              [           NCP-1:0] i_row_unsat,
    input logic                                 i_changed,
    input logic                                 i_cand_found,
    input tol_pkg::cand_t                       i_cand,
    input logic                                 i_fix_end,
    input logic                                 i_osd_end
);

  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned ITER_W = tol_pkg::ITER_W;
  localparam int unsigned AGE_W = 5;

  // signed distance b - a of two cycle numbers
  function automatic logic signed [CYCLE_W-1:0] distance(input logic [CYCLE_W-1:0] a,
                                                         input logic [CYCLE_W-1:0] b);
    return $signed(b - a);
  endfunction

  // ===========================================================================
  // Engine model
  // ===========================================================================
  // A granted iteration begins as soon as the previous one has issued and the
  // budget lets it. It issues for 1 to I cycles and reports its row count,
  // decision changes and candidate together in one cycle at most I cycles
  // after it began, in begin order. The pipeline is idle when nothing is
  // issuing or unreported. A restart fix takes 1 to FIX_MAX cycles. A sweep
  // is an iteration like the others, reported with its sweep flag, and the
  // post-processing after it takes 1 to OSD_MAX cycles. Its cost in the
  // budget is OSD_COST here, below the design's, because the cost only moves
  // how far ahead a deadline must lie for post-processing to fit.
  logic                     idle;
  logic                     done;
  logic                     converged;
  logic                     budget_limited;
  logic [ ITER_W-1:0]       iterations;
  logic [tol_pkg::RESTART_W-1:0] restarts;
  logic [           15:0]   iter_len;
  tol_pkg::state_src_e      rd_source;
  logic                     iter_start;
  tol_pkg::slot_info_t      iter_info;
  logic                     iter_go;
  logic                     iter_cancel;
  logic                     iter_abort;
  logic                     iter_flush;
  logic                     fix_valid;
  tol_pkg::cand_t           fix_cand;
  tol_pkg::state_src_e      fix_copy;
  logic                     fix_keep;
  logic                     osd_start;
  logic                     sweep_done;
  logic                     osd_run_r;
  logic [  AGE_W-1:0]       osd_age_r;
  logic                     osd_done;
  logic                     pend_sweep_r;
  logic [            1:0]   queue_sweep_r;

  logic                     pend_r;
  logic [ ITER_W-1:0]       pend_iter_r;
  logic                     issuing_r;
  logic [  AGE_W-1:0]       issue_age_r;
  logic                     issued_r;
  logic [           15:0]   issued_cycles_r;
  logic [            1:0]   queue_valid_r;
  logic [ ITER_W-1:0]       queue_iter_r  [2];
  logic [  AGE_W-1:0]       queue_age_r   [2];
  logic                     fixing_r;
  logic [  AGE_W-1:0]       fix_age_r;
  logic                     iter_wait;
  logic                     iter_begin;
  logic                     issue_end;
  logic                     report;
  logic                     fix_done;
  logic                     pipe_idle;
  logic [           15:0]   iter_limit;
  logic [    NCP-1:0]       row_valid;
  tol_pkg::slot_info_t      report_info;

  assign iter_limit = i_cfg.iter_cycles;
  assign iter_wait  = pend_r && !issuing_r;
  assign iter_begin = iter_wait && iter_go && !iter_cancel;
  assign issue_end  = issuing_r && (i_issue_end || (16'(issue_age_r) + 1'b1 >= iter_limit));
  assign report     = queue_valid_r[0] && (i_report || (16'(queue_age_r[0]) >= iter_limit));
  assign fix_done   = fixing_r && (i_fix_end || (32'(fix_age_r) + 1 >= FIX_MAX));
  assign pipe_idle  = !issuing_r && (queue_valid_r == '0);
  assign osd_done   = osd_run_r && (i_osd_end || (32'(osd_age_r) + 1 >= OSD_MAX));
  assign row_valid  = report ? NCP'(1) : '0;

  always_comb begin
    report_info           = '0;
    report_info.iter      = queue_iter_r[0];
    report_info.iter_last = 1'b1;
    report_info.last_slot = 1'b1;
    report_info.sweep     = queue_sweep_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      pend_r        <= 1'b0;
      issuing_r     <= 1'b0;
      issued_r      <= 1'b0;
      queue_valid_r <= '0;
      fixing_r      <= 1'b0;
      osd_run_r     <= 1'b0;
    end else begin
      if (iter_start) begin
        pend_r       <= 1'b1;
        pend_iter_r  <= iter_info.iter;
        pend_sweep_r <= iter_info.sweep;
      end else if (iter_begin || iter_cancel) begin
        pend_r <= 1'b0;
      end

      issued_r <= issue_end;
      if (issue_end) begin
        issued_cycles_r <= 16'(issue_age_r) + 1'b1;
      end
      if (iter_begin) begin
        issuing_r   <= 1'b1;
        issue_age_r <= '0;
      end else if (issue_end) begin
        issuing_r <= 1'b0;
      end else if (issuing_r) begin
        issue_age_r <= issue_age_r + 1'b1;
      end

      // report queue in begin order, ages counted from the begin
      for (int unsigned q = 0; q < 2; q++) begin
        queue_age_r[q] <= queue_age_r[q] + AGE_W'(queue_valid_r[q]);
      end
      if (report) begin
        queue_valid_r    <= {1'b0, queue_valid_r[1]};
        queue_sweep_r[0] <= queue_sweep_r[1];
        queue_iter_r[0]  <= queue_iter_r[1];
        queue_age_r[0]  <= queue_age_r[1] + AGE_W'(queue_valid_r[1]);
      end
      if (iter_begin) begin
        if (report ? !queue_valid_r[1] : !queue_valid_r[0]) begin
          queue_valid_r[0] <= 1'b1;
          queue_sweep_r[0] <= pend_sweep_r;
          queue_iter_r[0]  <= pend_iter_r;
          queue_age_r[0]   <= AGE_W'(1);
        end else begin
          queue_valid_r[1] <= 1'b1;
          queue_sweep_r[1] <= pend_sweep_r;
          queue_iter_r[1]  <= pend_iter_r;
          queue_age_r[1]   <= AGE_W'(1);
        end
      end

      if (fix_valid) begin
        fixing_r  <= 1'b1;
        fix_age_r <= '0;
      end else if (fix_done) begin
        fixing_r <= 1'b0;
      end else if (fixing_r) begin
        fix_age_r <= fix_age_r + 1'b1;
      end

      if (sweep_done) begin
        osd_run_r <= 1'b1;
        osd_age_r <= '0;
      end else if (osd_done) begin
        osd_run_r <= 1'b0;
      end else if (osd_run_r) begin
        osd_age_r <= osd_age_r + 1'b1;
      end
    end
  end

  tol_iterctl #(
      .NCP       (NCP),
      .OSD_CYCLES(OSD_COST)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (i_run),
      .i_cfg           (i_cfg),
      .i_active_copy   (i_active_copy),
      .i_cycle         (i_cycle),
      .i_start         (i_start),
      .i_commit        (i_commit),
      .i_deadline      (i_deadline),
      .i_queue_limit   (i_queue_limit),
      .i_backlog       (i_backlog),
      .i_release       (i_release),
      .o_idle          (idle),
      .o_done          (done),
      .o_converged     (converged),
      .o_budget_limited(budget_limited),
      .o_iterations    (iterations),
      .o_restarts      (restarts),
      .o_iter_len      (iter_len),
      .o_rd_source     (rd_source),
      .o_iter_start    (iter_start),
      .o_iter_info     (iter_info),
      .o_iter_go       (iter_go),
      .o_iter_cancel   (iter_cancel),
      .o_iter_abort    (iter_abort),
      .o_iter_flush    (iter_flush),
      .i_iter_begin    (iter_begin),
      .i_iter_wait     (iter_wait),
      .i_iter_issued   (issued_r),
      .i_iter_cycles   (issued_cycles_r),
      .i_pipe_idle     (pipe_idle),
      .i_row_valid     (row_valid),
      .i_row_unsat     (i_row_unsat),
      .i_row_info      (report_info),
      .i_wr_any        (report),
      .i_wr_info       (report_info),
      .i_wr_subset_last(report),
      .i_wr_changed    (i_changed),
      .i_cand_done     (report),
      .i_cand_iter     (queue_iter_r[0]),
      .i_cand_found    (i_cand_found),
      .i_cand          (i_cand),
      .o_fix_valid     (fix_valid),
      .o_fix_cand      (fix_cand),
      .o_fix_copy      (fix_copy),
      .o_fix_keep      (fix_keep),
      .i_fix_done      (fix_done),
      .o_osd_start     (osd_start),
      .o_sweep_done    (sweep_done),
      .i_osd_done      (osd_done)
  );

  // ===========================================================================
  // Window side: the guarantee of tol_window
  // ===========================================================================
  // A window starts when the engines are idle, keeps its deadline until it is
  // released after done, and the queue limit and backlog move at most once
  // every SPACING cycles, so the budget check settles. The commit count is
  // held like the configuration, as tol_window sets it before a start.
  localparam int unsigned SPACING = 8;
  logic                   init_r = 1'b1;
  logic                   open_r;
  logic                   done_seen_r;
  logic [CYCLE_W-1:0]     deadline_r;
  logic [CYCLE_W-1:0]     queue_r;
  logic [          4:0]   backlog_r;
  logic [          3:0]   steady_r;
  tol_pkg::dec_cfg_t      cfg_r;
  logic [tol_pkg::ROUND_W-1:0] commit_r;
  logic [CYCLE_W-1:0]     cycle_r;
  logic                   copy_r;

  always_ff @(posedge i_clk) begin
    init_r    <= 1'b0;
    cfg_r     <= i_cfg;
    commit_r  <= i_commit;
    cycle_r   <= i_cycle;
    copy_r    <= i_active_copy;
    queue_r   <= i_queue_limit;
    backlog_r <= i_backlog;
    if (!i_rst_n || !i_run) begin
      open_r      <= 1'b0;
      done_seen_r <= 1'b0;
    end else if (i_start) begin
      open_r        <= 1'b1;
      done_seen_r   <= 1'b0;
      deadline_r    <= i_deadline;
    end else begin
      if (done) begin
        done_seen_r <= 1'b1;
      end
      if (i_release) begin
        open_r <= 1'b0;
      end
    end
    if ((i_queue_limit != queue_r) || (i_backlog != backlog_r)) begin
      steady_r <= '0;
    end else if (steady_r != '1) begin
      steady_r <= steady_r + 1'b1;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_cycle == cycle_r + 1'b1);
      assume (i_cfg == cfg_r);
      assume (i_commit == commit_r);
      assume (i_active_copy == copy_r);
    end
    assume ((i_cfg.iter_cycles >= 1) && (32'(i_cfg.iter_cycles) <= ITER_MAX));
    assume (i_cfg.tail_cost <= 16'd64);
    assume (i_cfg.backlog_step <= 16'd8);
`ifdef OSD_ON
    assume (i_cfg.osd);
`else
    assume (!i_cfg.osd);
`endif
    if (i_start) begin
      assume (i_run && !open_r && idle);
      assume ((distance(i_cycle, i_deadline) >= -32'sd64)
              && (distance(i_cycle, i_deadline) <= 32'sd512));
    end
    if (open_r && !i_start) begin
      assume (i_deadline == deadline_r);
    end
    assume ((distance(i_cycle, i_queue_limit) >= -32'sd64)
            && (distance(i_cycle, i_queue_limit) <= 32'sd1024));
    if ((i_queue_limit != queue_r) || (i_backlog != backlog_r)) begin
      assume (32'(steady_r) >= SPACING);
    end
    if (i_release) begin
      assume (open_r && done_seen_r);
    end
  end

  // ===========================================================================
  // Cycle budget
  // ===========================================================================
  // Once the engine is quiet (nothing issuing, unreported, being fixed or
  // post-processed) the controller either begins another iteration or
  // signals done within K_END cycles, so done comes at most K_END cycles
  // after the last report, fix or post-processing run.
  logic                      quiet;
  logic [              5:0]  quiet_age_r;

  assign quiet = open_r && !done_seen_r && !issuing_r && (queue_valid_r == '0) && !fixing_r
      && !fix_valid && !iter_begin && !osd_run_r && !sweep_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start || !quiet) begin
      quiet_age_r <= '0;
    end else if (quiet_age_r != '1) begin
      quiet_age_r <= quiet_age_r + 1'b1;
    end
  end

  // a window that ran post-processing
  logic osd_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      osd_seen_r <= 1'b0;
    end else if (osd_done) begin
      osd_seen_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Tail of the window
  // ===========================================================================
  // Two cycles into a run the budget check works on T = TAIL + 2 ceil(N/64)
  // (R - C), saturated to 16 bits, which is worked out here from the
  // configuration and the commit count. The check's tail input is read by
  // hierarchical reference, and the budget proof shows that an admitted
  // iteration writes last by D - T for any tail it is given. The property is
  // stated for every cycle of the run rather than at the start of each
  // iteration, because bmc3 took 15 s a step by step 17 on the latter.
  logic [1:0] run_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      run_age_r <= '0;
    end else if (run_age_r != '1) begin
      run_age_r <= run_age_r + 1'b1;
    end
  end

  logic [                 5:0] words_ref;
  logic [tol_pkg::ROUND_W-1:0] extra_rounds_ref;
  logic [                16:0] tail_sum_ref;
  logic [                15:0] tail_ref;

  // 2 ceil(N/64) once for every round committed beyond C
  always_comb begin
    words_ref        = 6'((12'(i_cfg.n) + 12'd63) >> 6);
    extra_rounds_ref = (i_commit > i_cfg.c) ? i_commit - i_cfg.c : '0;
    tail_sum_ref     = 17'(i_cfg.tail_cost);
    for (int unsigned r = 0; r < (1 << tol_pkg::ROUND_W); r++) begin
      if (r < 32'(extra_rounds_ref)) begin
        tail_sum_ref = tail_sum_ref + 17'({words_ref, 1'b0});
      end
    end
    tail_ref = tail_sum_ref[16] ? 16'hFFFF : tail_sum_ref[15:0];
  end

  always_comb begin
    if (i_rst_n && i_run && !init_r) begin
`ifdef CHECK_TAIL
      a_tail : assert ((run_age_r < 2'd2) || (u_dut.u_budget.i_tail == tail_ref));
`endif
`ifdef CHECK_SETTLE
      a_settle : assert (32'(quiet_age_r) <= K_END);
`endif
`ifdef COVER_OSD
      c_osd_done : cover (done && osd_seen_r);
      c_osd_limited : cover (done && budget_limited && i_cfg.osd);
`endif
    end
  end

endmodule
