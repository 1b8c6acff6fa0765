// =============================================================================
// tol_iterctl.sv : iterations, runs, best state and cycle budget
// =============================================================================

module tol_iterctl #(
    parameter int unsigned NCP          = tol_pkg::NCP,
    parameter int unsigned CHANGE_DELAY = 2,
    parameter int unsigned OSD_CYCLES   = tol_pkg::OSD_COST
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    // only the schedule, iteration and budget fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::dec_cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         i_active_copy,
    input  logic                [  tol_pkg::CYCLE_W-1:0] i_cycle,
    input  logic                                         i_start,
    input  logic                [  tol_pkg::ROUND_W-1:0] i_commit,
    input  logic                [  tol_pkg::CYCLE_W-1:0] i_deadline,
    input  logic                [  tol_pkg::CYCLE_W-1:0] i_queue_limit,
    input  logic                [                   4:0] i_backlog,
    input  logic                                         i_release,
    output logic                                         o_idle,
    output logic                                         o_done,
    output logic                                         o_converged,
    output logic                                         o_budget_limited,
    output logic                [   tol_pkg::ITER_W-1:0] o_iterations,
    output logic                [tol_pkg::RESTART_W-1:0] o_restarts,
    output logic                [                  15:0] o_iter_len,
    output tol_pkg::state_src_e                          o_rd_source,
    output logic                                         o_iter_start,
    output tol_pkg::slot_info_t                          o_iter_info,
    output logic                                         o_iter_go,
    output logic                                         o_iter_cancel,
    output logic                                         o_iter_abort,
    output logic                                         o_iter_flush,
    input  logic                                         i_iter_begin,
    input  logic                                         i_iter_wait,
    input  logic                                         i_iter_issued,
    input  logic                [                  15:0] i_iter_cycles,
    input  logic                                         i_pipe_idle,
    input  logic                [               NCP-1:0] i_row_valid,
    input  logic                [               NCP-1:0] i_row_unsat,
    // only the iteration and sweep fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::slot_info_t                          i_row_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         i_wr_any,
    // only the iteration, sweep and last-slot fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::slot_info_t                          i_wr_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         i_wr_subset_last,
    input  logic                                         i_wr_changed,
    input  logic                                         i_cand_done,
    input  logic                [   tol_pkg::ITER_W-1:0] i_cand_iter,
    input  logic                                         i_cand_found,
    input  tol_pkg::cand_t                               i_cand,
    output logic                                         o_fix_valid,
    output tol_pkg::cand_t                               o_fix_cand,
    output tol_pkg::state_src_e                          o_fix_copy,
    output logic                                         o_fix_keep,
    input  logic                                         i_fix_done,

    // post-processing
    output logic o_osd_start,
    output logic o_sweep_done,
    input  logic i_osd_done
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================
  localparam int unsigned ITER_W = tol_pkg::ITER_W;
  localparam int unsigned RESTART_W = tol_pkg::RESTART_W;
  localparam int unsigned COUNT_W = 16;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN,
    ST_FIX,
    ST_FINISH,
    ST_DONE,
    ST_SWEEP,
    ST_OSD
  } state_e;

  // results of one iteration, kept by iteration parity
  typedef struct packed {
    logic               count_valid;
    logic [ITER_W-1:0]  count_iter;
    logic [COUNT_W-1:0] count;
    logic               change_valid;
    logic               changed;
    logic               cand_valid;
    logic [ITER_W-1:0]  cand_iter;
    logic               cand_found;
    tol_pkg::cand_t     cand;
  } result_t;

  // ===========================================================================
  // Window state
  // ===========================================================================
  state_e                              state_r;
  logic                                restart_r;
  logic                [   ITER_W-1:0] next_iter_r;
  logic                [   ITER_W-1:0] decide_iter_r;
  logic                [   ITER_W-1:0] last_begun_r;
  logic                                last_capture_r;
  logic                                pend_r;
  logic                [   ITER_W-1:0] pend_iter_r;
  logic                                pend_capture_r;
  logic                [   ITER_W-1:0] run_begun_r;
  logic                [   ITER_W-1:0] run_decided_r;
  logic                [   ITER_W-1:0] iterations_r;
  logic                [RESTART_W-1:0] restarts_r;
  logic                                best_valid_r;
  logic                [  COUNT_W-1:0] best_count_r;
  logic                                best_prior_r;
  logic                [   ITER_W-1:0] best_iter_r;
  logic                                best_over_r;
  logic                                best_captured_r;
  logic                                best_last_r;
  logic                                prior_intact_r;
  logic                                capture_r;
  tol_pkg::state_src_e                 capture_src_r;
  logic                                low_valid_r;
  logic                [  COUNT_W-1:0] low_r;
  logic                [   ITER_W-1:0] stale_r;
  logic                                watch_r;
  logic                                converged_r;
  logic                                limited_r;
  logic                                blocked_r;
  tol_pkg::cand_t                      fix_cand_r;
  logic                                fix_copy_r;
  logic                                fix_valid_r;
  logic                                fix_keep_r;
  tol_pkg::state_src_e                 source_r;
  result_t                             result_r        [2];
  logic                                done_r;
  logic                                new_run;
  logic                                begin_run;
  logic                                osd_due;
  logic                                osd_decide;
  logic                                osd_go;
  logic                                sweep_start_r;
  logic                                sweep_begun_r;
  logic                                sweep_done;
  logic                                sweep_done_r;
  logic                                swept_r;

  // ===========================================================================
  // Iteration measurements
  // ===========================================================================
  logic                [   ITER_W-1:0] rows_iter_r;
  logic                [  COUNT_W-1:0] row_sum;
  logic                                count_done;
  logic                                flush;
  logic                                change_any;
  logic                                change_done;
  // only the iteration number is read
  /* verilator lint_off UNUSEDSIGNAL */
  tol_pkg::slot_info_t                 change_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [         15:0] iter_len_r;
  logic                [         15:0] write_len_r;

  assign flush = !i_run || i_start;

  tol_iterctl_measure #(
      .NCP         (NCP),
      .CHANGE_DELAY(CHANGE_DELAY)
  ) u_measure (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_start         (i_start),
      .i_cfg           (i_cfg),
      .i_active_copy   (i_active_copy),
      .i_cycle         (i_cycle),
      .i_new_run       (new_run),
      .i_last_begun    (last_begun_r),
      .i_iter_issued   (i_iter_issued),
      .i_iter_cycles   (i_iter_cycles),
      .i_row_valid     (i_row_valid),
      .i_row_unsat     (i_row_unsat),
      .i_row_info      (i_row_info),
      .i_wr_any        (i_wr_any),
      .i_wr_info       (i_wr_info),
      .i_wr_subset_last(i_wr_subset_last),
      .o_count_done    (count_done),
      .o_rows_iter     (rows_iter_r),
      .o_row_sum       (row_sum),
      .o_change_any    (change_any),
      .o_change_done   (change_done),
      .o_change_info   (change_info),
      .o_iter_len      (iter_len_r),
      .o_write_len     (write_len_r)
  );

  // ===========================================================================
  // Tail of the window
  // ===========================================================================
  // A final window commits more rounds than C, and each extra round adds
  // ceil(N/64) readout requests per type ahead of its record, so its tail is
  // TAIL + 2 ceil(N/64) (R - C). The commit count is set when the window is
  // scheduled, long before its start, so the tail is steady when the first
  // iteration is tested. The sum saturates, because TAIL may be set to any
  // 16-bit value.
  localparam int unsigned WORDS_W = tol_pkg::QUBIT_W - 5;
  localparam int unsigned EXTRA_W = WORDS_W + tol_pkg::ROUND_W + 1;

  logic [tol_pkg::QUBIT_W:0] words_sum;
  logic [       WORDS_W-1:0] words;
  logic [tol_pkg::ROUND_W-1:0] extra_rounds;
  logic [       EXTRA_W-1:0] extra_tail_r;
  logic [              16:0] tail_sum;
  logic [              15:0] tail_r;

  assign words_sum    = (tol_pkg::QUBIT_W + 1)'(i_cfg.n) + (tol_pkg::QUBIT_W + 1)'(63);
  assign words        = WORDS_W'(words_sum >> 6);
  assign extra_rounds = (i_commit > i_cfg.c) ? i_commit - i_cfg.c : '0;
  assign tail_sum     = 17'(i_cfg.tail_cost) + 17'(extra_tail_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      extra_tail_r <= '0;
      tail_r       <= '0;
    end else begin
      extra_tail_r <= EXTRA_W'({words, 1'b0}) * EXTRA_W'(extra_rounds);
      tail_r       <= tail_sum[16] ? '1 : tail_sum[15:0];
    end
  end

  // ===========================================================================
  // Cycle budget
  // ===========================================================================
  logic budget_valid;
  logic budget_iter_ok;
  logic budget_restart_ok;
  logic budget_osd_ok;

  tol_iterctl_budget #(
      .OSD_CYCLES(OSD_CYCLES)
  ) u_budget (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cycle      (i_cycle),
      .i_deadline   (i_deadline),
      .i_queue_limit(i_queue_limit),
      .i_backlog    (i_backlog),
      .i_tail       (tail_r),
      .i_step       (i_cfg.backlog_step),
      .i_iter_len   (iter_len_r),
      .i_write_len  (write_len_r),
      .i_osd        (i_cfg.osd),
      .o_valid      (budget_valid),
      .o_iter_ok    (budget_iter_ok),
      .o_restart_ok (budget_restart_ok),
      .o_osd_ok     (budget_osd_ok)
  );

  assign o_iter_len = iter_len_r;

  // ===========================================================================
  // Decision of the oldest open iteration
  // ===========================================================================
  // Layered: the count is credited to the state the iteration leaves, unless
  // it is 0 and a decision changed. Flooding: the count belongs to the state
  // the iteration read, the priors for the first iteration of a run.
  result_t               head;
  logic    [ ITER_W-1:0] outstanding;
  logic                  head_ready;
  logic                  head_restart_check;
  logic                  decide;
  logic                  dec_converged;
  logic                  dec_credited;
  logic                  dec_best;
  logic                  dec_osc;
  logic                  dec_cap;
  logic                  dec_restart_possible;
  logic                  dec_restart;
  logic                  dec_refused;
  logic                  dec_end;
  logic    [COUNT_W-1:0] dec_low;
  logic    [ ITER_W-1:0] dec_stale;
  logic                  dec_prior_state;
  logic    [ ITER_W-1:0] dec_state_iter;

  assign head        = result_r[decide_iter_r[0]];
  assign outstanding = run_begun_r - run_decided_r;

  always_comb begin
    logic ready;
    ready = head.count_valid && (head.count_iter == decide_iter_r) && head.cand_valid
        && (head.cand_iter == decide_iter_r);
    if (!i_cfg.flooding && (head.count == '0)) begin
      ready = ready && head.change_valid;
    end

    dec_converged   = (head.count == '0) && (i_cfg.flooding || !head.changed);
    dec_credited    = i_cfg.flooding || (head.count != '0) || !head.changed;
    dec_best        = dec_credited && (!best_valid_r || (head.count < best_count_r));
    dec_prior_state = i_cfg.flooding && (run_decided_r == '0);
    dec_state_iter  = i_cfg.flooding ? decide_iter_r - 1'b1 : decide_iter_r;

    if (!low_valid_r || (head.count < low_r)) begin
      dec_low   = head.count;
      dec_stale = '0;
    end else begin
      dec_low   = low_r;
      dec_stale = (stale_r == '1) ? stale_r : stale_r + 1'b1;
    end
    dec_osc = watch_r && (i_cfg.osc_window != '0) && (dec_stale >= ITER_W'(i_cfg.osc_window));
    dec_cap = (run_decided_r + 1'b1 == i_cfg.iter_cap);
    dec_restart_possible = (restarts_r < i_cfg.restarts) && head.cand_found;

    // a restart is tried on oscillation and again at the cap
    head_restart_check = !dec_converged && (dec_osc || dec_cap) && dec_restart_possible;
    dec_restart = head_restart_check && budget_restart_ok;
    dec_refused = head_restart_check && !budget_restart_ok;
    dec_end = dec_converged || (dec_cap && !dec_restart);

    head_ready = ready && (!head_restart_check || budget_valid);
  end

  assign decide = (state_r == ST_RUN) && (outstanding != '0) && head_ready;

  // ===========================================================================
  // Iteration grants
  // ===========================================================================
  // Layered iteration g+2 overwrites the copy that holds state g, and
  // flooding iteration g+1 the copy that holds state g-1, so those wait for
  // the decision of iteration g. A new best state is copied into the
  // best-decision bit by the next iteration granted after its decision.
  logic grant;
  logic lag_ok;
  logic budget_cancel;
  logic stop;
  logic cancel;

  assign lag_ok = i_cfg.flooding ? (outstanding == '0) : (outstanding <= ITER_W'(1'b1));
  assign stop = decide && (dec_end || dec_restart);
  assign grant  = (state_r == ST_RUN) && !pend_r && !blocked_r && !stop && lag_ok
      && (run_begun_r < i_cfg.iter_cap);
  assign budget_cancel = pend_r && i_iter_wait && budget_valid && !budget_iter_ok;
  assign cancel = pend_r && (budget_cancel || stop);

  always_comb begin
    o_iter_info           = '0;
    o_iter_info.iter      = next_iter_r;
    o_iter_info.epoch     = next_iter_r[tol_pkg::EPOCH_W-1:0];
    o_iter_info.run_first = (run_begun_r == '0);
    o_iter_info.copy_best = capture_r;
    o_iter_info.best_src  = capture_src_r;
    if (sweep_start_r) begin
      o_iter_info.sweep     = 1'b1;
      o_iter_info.run_first = 1'b1;
      o_iter_info.copy_best = 1'b0;
      o_iter_info.best_src  = source_r;
    end
  end

  // An iteration still running when the run stops is cut at its next layer,
  // unless it copies a best state that a later restart may read back.
  logic in_flight;

  assign in_flight = outstanding > ITER_W'(1'b1);

  assign o_iter_start = grant || sweep_start_r;
  assign o_iter_cancel = cancel;
  assign o_iter_abort = decide && in_flight && (dec_converged || (dec_restart && !last_capture_r));
  assign o_iter_flush = new_run;

  // ===========================================================================
  // Control
  // ===========================================================================
  logic run_end;

  // an iteration refused by the budget ends the run once the open decisions
  // have not stopped it otherwise
  assign run_end = (state_r == ST_RUN) && !pend_r && (outstanding == '0)
      && (blocked_r || (i_cfg.iter_cap == '0));

  // ===========================================================================
  // Post-processing
  // ===========================================================================
  // An unconverged window is swept and handed to tol_osd when L_osd fits
  // before the limit, and is flagged budget-limited otherwise. The sweep is
  // one iteration outside the run, so its begin is kept out of the run's
  // bookkeeping.
  assign osd_due = i_cfg.osd && !converged_r;
  assign osd_decide = (state_r == ST_DRAIN) && !pend_r && i_pipe_idle && !restart_r && osd_due
      && budget_valid;
  assign osd_go = osd_decide && budget_osd_ok;
  assign sweep_done = (state_r == ST_SWEEP) && sweep_begun_r && i_pipe_idle;
  assign begin_run = i_iter_begin && (state_r != ST_SWEEP);

  // the sweep was admitted by the post-processing fit test
  assign o_iter_go = (budget_valid && budget_iter_ok) || (state_r == ST_SWEEP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      sweep_start_r <= 1'b0;
      sweep_begun_r <= 1'b0;
      sweep_done_r  <= 1'b0;
      swept_r       <= 1'b0;
    end else begin
      sweep_start_r <= osd_go;
      sweep_done_r  <= sweep_done;
      if ((state_r == ST_SWEEP) && i_iter_begin) begin
        sweep_begun_r <= 1'b1;
      end
      if (osd_go) begin
        swept_r <= 1'b1;
      end
    end
  end

  assign o_osd_start  = sweep_start_r;
  assign o_sweep_done = sweep_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_r     <= ST_IDLE;
      done_r      <= 1'b0;
      fix_valid_r <= 1'b0;
    end else begin
      done_r      <= 1'b0;
      fix_valid_r <= (state_r == ST_DRAIN) && !pend_r && i_pipe_idle && restart_r;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (stop || run_end) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!pend_r && i_pipe_idle) begin
            if (restart_r) begin
              state_r <= ST_FIX;
            end else if (!osd_due) begin
              state_r <= ST_FINISH;
            end else if (budget_valid) begin
              state_r <= budget_osd_ok ? ST_SWEEP : ST_FINISH;
            end
          end
        end
        ST_SWEEP: begin
          if (sweep_done) begin
            state_r <= ST_OSD;
          end
        end
        ST_OSD: begin
          if (i_osd_done) begin
            state_r <= ST_FINISH;
          end
        end
        ST_FIX: begin
          if (i_fix_done) begin
            state_r <= ST_RUN;
          end
        end
        ST_FINISH: begin
          state_r <= ST_DONE;
          done_r  <= 1'b1;
        end
        ST_DONE: begin
          if (i_release) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Iteration bookkeeping
  // ===========================================================================
  assign new_run = (state_r == ST_FIX) && i_fix_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      next_iter_r    <= '0;
      decide_iter_r  <= '0;
      last_begun_r   <= '0;
      last_capture_r <= 1'b0;
      pend_r         <= 1'b0;
      pend_capture_r <= 1'b0;
      run_begun_r    <= '0;
      run_decided_r  <= '0;
      iterations_r   <= '0;
      restarts_r     <= '0;
      restart_r      <= 1'b0;
      blocked_r      <= 1'b0;
      converged_r    <= 1'b0;
      limited_r      <= 1'b0;
      low_valid_r    <= 1'b0;
      low_r          <= '0;
      stale_r        <= '0;
      watch_r        <= 1'b1;
    end else begin
      // grants, begins and cancels
      if (grant) begin
        pend_r         <= 1'b1;
        pend_iter_r    <= next_iter_r;
        pend_capture_r <= capture_r;
        next_iter_r    <= next_iter_r + 1'b1;
      end else if (begin_run) begin
        pend_r         <= 1'b0;
        run_begun_r    <= run_begun_r + 1'b1;
        last_begun_r   <= pend_iter_r;
        last_capture_r <= pend_capture_r;
      end else if (cancel) begin
        pend_r      <= 1'b0;
        next_iter_r <= pend_iter_r;
        if (budget_cancel) begin
          blocked_r <= 1'b1;
        end
      end
      if (decide && dec_best) begin
        pend_capture_r <= 1'b0;
      end

      // decisions
      if (decide) begin
        decide_iter_r <= decide_iter_r + 1'b1;
        run_decided_r <= run_decided_r + 1'b1;
        if (iterations_r != '1) begin
          iterations_r <= iterations_r + 1'b1;
        end
        low_valid_r <= 1'b1;
        low_r       <= dec_low;
        stale_r     <= dec_stale;
        if (dec_osc && !dec_restart) begin
          watch_r <= 1'b0;
        end
        if (dec_converged) begin
          converged_r <= 1'b1;
        end
        if (dec_refused) begin
          limited_r <= 1'b1;
        end
        if (dec_restart) begin
          restart_r  <= 1'b1;
          fix_cand_r <= head.cand;
          fix_copy_r <= decide_iter_r[0];
        end
      end

      // the window ends with an iteration the budget refused, or without
      // the post-processing it was due
      if ((run_end && blocked_r) || (osd_decide && !budget_osd_ok)) begin
        limited_r <= 1'b1;
      end

      // next run after the fix, every epoch of the last one stale
      if (new_run) begin
        restart_r      <= 1'b0;
        restarts_r     <= restarts_r + 1'b1;
        next_iter_r    <= last_begun_r + ITER_W'(2'd2);
        decide_iter_r  <= last_begun_r + ITER_W'(2'd2);
        last_capture_r <= 1'b0;
        blocked_r      <= 1'b0;
        run_begun_r    <= '0;
        run_decided_r  <= '0;
        low_valid_r    <= 1'b0;
        stale_r        <= '0;
        watch_r        <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Best state
  // ===========================================================================
  // State i stays in copy i mod 2 until an iteration of the same parity
  // begins. The priors state of a flooding run stays in the priors until
  // the next restart fixes one of them. When that fix comes before the
  // priors are copied, the fixed word takes its old prior sign as its best
  // bit and the copy passes over it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      best_valid_r    <= 1'b0;
      best_count_r    <= '0;
      best_prior_r    <= 1'b0;
      best_iter_r     <= '0;
      best_over_r     <= 1'b0;
      best_captured_r <= 1'b0;
      best_last_r     <= 1'b0;
      prior_intact_r  <= 1'b1;
      capture_r       <= 1'b0;
      capture_src_r   <= tol_pkg::SRC_PRIOR;
      fix_keep_r      <= 1'b0;
    end else begin
      if ((state_r == ST_DRAIN) && !pend_r && i_pipe_idle && restart_r) begin
        fix_keep_r <= capture_r && (capture_src_r == tol_pkg::SRC_PRIOR);
      end

      if (grant) begin
        capture_r <= 1'b0;
      end else if (cancel && pend_capture_r) begin
        capture_r <= 1'b1;
      end

      if (begin_run) begin
        if (pend_capture_r) begin
          best_captured_r <= 1'b1;
        end
        if (!best_prior_r && (pend_iter_r[0] == best_iter_r[0]) && (pend_iter_r != best_iter_r)) begin
          best_over_r <= 1'b1;
        end
      end

      if (decide) begin
        best_last_r <= dec_best;
      end

      if (decide && dec_best) begin
        best_valid_r    <= 1'b1;
        best_count_r    <= head.count;
        best_prior_r    <= dec_prior_state;
        best_iter_r     <= dec_state_iter;
        best_over_r     <= 1'b0;
        best_captured_r <= 1'b0;
        prior_intact_r  <= 1'b1;
        capture_r       <= 1'b1;
        fix_keep_r      <= 1'b0;
        if (dec_prior_state) begin
          capture_src_r <= tol_pkg::SRC_PRIOR;
        end else begin
          capture_src_r <= dec_state_iter[0] ? tol_pkg::SRC_COPY1 : tol_pkg::SRC_COPY0;
        end
      end

      if (new_run) begin
        best_last_r    <= 1'b0;
        prior_intact_r <= 1'b0;
      end
    end
  end

  // readout source, also the sign source of a sweep, after which the
  // readout takes the best bit
  tol_pkg::state_src_e best_source;

  always_comb begin
    if (!best_valid_r) begin
      best_source = tol_pkg::SRC_PRIOR;
    end else if (best_prior_r) begin
      best_source = prior_intact_r ? tol_pkg::SRC_PRIOR : tol_pkg::SRC_BEST;
    end else if (!best_over_r) begin
      best_source = best_iter_r[0] ? tol_pkg::SRC_COPY1 : tol_pkg::SRC_COPY0;
    end else begin
      best_source = tol_pkg::SRC_BEST;
    end
  end

  // Reliability source of post-processing, taken once the sweep has written
  // the best bits. Only a state credited by the window's last decision, with
  // no restart after it, keeps the value that supplied its sign. Any other
  // state takes the newest posterior, which is the prior of the last run when
  // that run has begun no iteration.
  tol_pkg::state_src_e post_source;

  always_comb begin
    if (!best_valid_r || best_last_r) begin
      post_source = best_source;
    end else if (run_begun_r == '0) begin
      post_source = tol_pkg::SRC_PRIOR;
    end else begin
      post_source = tol_pkg::SRC_BEST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r <= tol_pkg::SRC_PRIOR;
    end else if (osd_go) begin
      source_r <= best_source;
    end else if (sweep_done) begin
      source_r <= post_source;
    end else if (state_r == ST_FINISH) begin
      source_r <= swept_r ? tol_pkg::SRC_BEST : best_source;
    end
  end

  // ===========================================================================
  // Iteration results
  // ===========================================================================
  // A nonzero count is decided before the last writes of its iteration, and
  // those are dropped instead of landing on iteration + 2 of the same parity.
  logic [ITER_W-1:0] change_ahead;
  logic              change_live;

  assign change_ahead = change_info.iter - decide_iter_r;
  assign change_live  = ((change_ahead == '0) && !decide) || (change_ahead == ITER_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || new_run) begin
      result_r[0] <= '0;
      result_r[1] <= '0;
    end else begin
      if (decide) begin
        result_r[decide_iter_r[0]].count_valid  <= 1'b0;
        result_r[decide_iter_r[0]].change_valid <= 1'b0;
        result_r[decide_iter_r[0]].changed      <= 1'b0;
        result_r[decide_iter_r[0]].cand_valid   <= 1'b0;
      end
      if (count_done) begin
        result_r[rows_iter_r[0]].count_valid <= 1'b1;
        result_r[rows_iter_r[0]].count_iter  <= rows_iter_r;
        result_r[rows_iter_r[0]].count       <= row_sum;
      end
      if (change_any && i_wr_changed && change_live) begin
        result_r[change_info.iter[0]].changed <= 1'b1;
      end
      if (change_done && change_live) begin
        result_r[change_info.iter[0]].change_valid <= 1'b1;
      end
      if (i_cand_done) begin
        result_r[i_cand_iter[0]].cand_valid <= 1'b1;
        result_r[i_cand_iter[0]].cand_iter  <= i_cand_iter;
        result_r[i_cand_iter[0]].cand_found <= i_cand_found;
        result_r[i_cand_iter[0]].cand       <= i_cand;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_idle           = (state_r == ST_IDLE) && i_pipe_idle;
  assign o_done           = done_r;
  assign o_converged      = converged_r;
  assign o_budget_limited = limited_r;
  assign o_iterations     = iterations_r;
  assign o_restarts       = restarts_r;
  assign o_rd_source      = source_r;
  assign o_fix_valid      = fix_valid_r;
  assign o_fix_cand       = fix_cand_r;
  assign o_fix_copy       = fix_copy_r ? tol_pkg::SRC_COPY1 : tol_pkg::SRC_COPY0;
  assign o_fix_keep       = fix_keep_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [tol_pkg::CYCLE_W-1:0] ref_limit;
  logic [tol_pkg::CYCLE_W-1:0] ref_osd_len;
  logic [tol_pkg::CYCLE_W-1:0] ref_reserve;
  logic [tol_pkg::CYCLE_W-1:0] ref_need;
  logic [tol_pkg::CYCLE_W-1:0] ref_slack;
  logic                        ref_late;
  logic [tol_pkg::CYCLE_W-1:0] ref_osd_slack;
  logic                        open_r;

  assign ref_slack = ref_limit - ref_need;
  assign ref_late  = ref_slack[tol_pkg::CYCLE_W-1];

  always_comb begin
    logic [tol_pkg::CYCLE_W-1:0] deadline_tail;
    logic [tol_pkg::CYCLE_W-1:0] queue_tail;
    logic [tol_pkg::CYCLE_W-1:0] diff;
    deadline_tail = i_deadline - tol_pkg::CYCLE_W'(tail_r);
    queue_tail = i_queue_limit - tol_pkg::CYCLE_W'(tail_r);
    diff = queue_tail - deadline_tail;
    ref_limit     = (diff[tol_pkg::CYCLE_W-1] ? queue_tail : deadline_tail)
        - (32'(i_backlog) * 32'(i_cfg.backlog_step));
    ref_osd_len = tol_pkg::CYCLE_W'(iter_len_r) + tol_pkg::CYCLE_W'(write_len_r)
        + tol_pkg::CYCLE_W'(tol_pkg::OSD_SETTLE) + tol_pkg::CYCLE_W'(OSD_CYCLES);
    ref_reserve = i_cfg.osd ? ref_osd_len : '0;
    ref_need = i_cycle + tol_pkg::CYCLE_W'(iter_len_r) + tol_pkg::CYCLE_W'(write_len_r)
        + ref_reserve;
    ref_osd_slack = ref_limit - (i_cycle + ref_osd_len);
  end

  // one done per start while the stream runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      open_r <= 1'b0;
    end else if (i_start) begin
      open_r <= 1'b1;
    end else if (done_r) begin
      open_r <= 1'b0;
    end
  end

  // a restart drains and begins the next run within its reserve
  logic                        restart_wait_r;
  logic [tol_pkg::CYCLE_W-1:0] restart_at_r;
  logic [tol_pkg::CYCLE_W-1:0] restart_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      restart_wait_r <= 1'b0;
    end else if (decide && dec_restart) begin
      restart_wait_r <= 1'b1;
      restart_at_r <= i_cycle;
      restart_room_r <= tol_pkg::CYCLE_W'(iter_len_r) + tol_pkg::CYCLE_W'(write_len_r)
          + tol_pkg::CYCLE_W'(tol_pkg::RESTART_SETTLE);
    end else if (begin_run) begin
      restart_wait_r <= 1'b0;
    end
  end

  // post-processing ends within L_osd of its decision
  logic [tol_pkg::CYCLE_W-1:0] osd_at_r;
  logic [tol_pkg::CYCLE_W-1:0] osd_room_r;

  always_ff @(posedge i_clk) begin
    if (osd_go) begin
      osd_at_r   <= i_cycle;
      osd_room_r <= ref_osd_len;
    end
  end

  property p_restart_drain;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (restart_wait_r && begin_run) |-> (i_cycle - restart_at_r <= restart_room_r);
  endproperty
  property p_budget_at_begin;
    @(posedge i_clk) disable iff (!i_rst_n) begin_run |-> !ref_late;
  endproperty
  property p_osd_budget;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) osd_go |-> !ref_osd_slack[tol_pkg::CYCLE_W-1];
  endproperty
  // The sweep hands over to tol_osd within I + P + OSD_SETTLE - 2 of the
  // decision, and the window ends 2 cycles after tol_osd, so a run of at most
  // OSD_COST cycles in tol_osd keeps the whole within L_osd.
  property p_sweep_length;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      sweep_done_r |-> (i_cycle - osd_at_r
        <= osd_room_r - tol_pkg::CYCLE_W'(OSD_CYCLES) - tol_pkg::CYCLE_W'(2));
  endproperty
  property p_osd_length;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (done_r && swept_r) |-> (i_cycle - osd_at_r <= osd_room_r);
  endproperty
  property p_sweep_quiet;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      sweep_start_r |-> (i_pipe_idle && !pend_r && (outstanding == '0) && !restart_r);
  endproperty
  property p_osd_done_awaited;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_osd_done |-> (state_r == ST_OSD);
  endproperty
  property p_cap;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN) |-> (32'(run_begun_r) <= 32'(i_cfg.iter_cap));
  endproperty
  property p_done_once;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) done_r |-> open_r;
  endproperty
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_start |-> (state_r == ST_IDLE);
  endproperty
  property p_begin_granted;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) begin_run |-> pend_r;
  endproperty
  property p_best_captured;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      ((state_r == ST_FINISH) && best_valid_r && ((best_prior_r && !prior_intact_r)
       || (!best_prior_r && best_over_r))) |-> best_captured_r;
  endproperty
  property p_result_free;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      count_done |-> !result_r[rows_iter_r[0]].count_valid;
  endproperty
  property p_fix_once;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) fix_valid_r |=> !fix_valid_r;
  endproperty
  property p_keep_prior;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      fix_keep_r |-> (best_prior_r && (capture_src_r == tol_pkg::SRC_PRIOR));
  endproperty
  property p_lag;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) begin_run |-> (outstanding <= ITER_W'(1'b1));
  endproperty

  // Post-processing keeps the reliability of the value that supplied the
  // sweep's sign only for a state credited by the window's last decision
  // with no restart after it, and otherwise reads the newest posterior.
  int unsigned         sva_decisions_r;
  int unsigned         sva_credit_r;
  logic                sva_restarted_r;
  logic                sva_run_began_r;
  tol_pkg::state_src_e sva_sweep_source_r;
  logic                sva_credit_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sva_decisions_r <= 0;
      sva_credit_r    <= 0;
      sva_restarted_r <= 1'b0;
      sva_run_began_r <= 1'b0;
    end else begin
      if (decide) begin
        sva_decisions_r <= sva_decisions_r + 1;
      end
      if (decide && dec_best) begin
        sva_credit_r    <= sva_decisions_r + 1;
        sva_restarted_r <= 1'b0;
      end
      if (new_run) begin
        sva_restarted_r <= 1'b1;
        sva_run_began_r <= 1'b0;
      end
      if (begin_run) begin
        sva_run_began_r <= 1'b1;
      end
    end
    if (sweep_start_r) begin
      sva_sweep_source_r <= o_iter_info.best_src;
    end
  end

  assign sva_credit_last = (sva_credit_r == sva_decisions_r) && !sva_restarted_r;

  property p_post_kept;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run || i_start)
      ((state_r == ST_OSD) && (!best_valid_r || sva_credit_last))
        |-> (source_r == sva_sweep_source_r);
  endproperty
  property p_post_newest;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run || i_start)
      ((state_r == ST_OSD) && best_valid_r && !sva_credit_last)
        |-> (source_r == (sva_run_began_r ? tol_pkg::SRC_BEST : tol_pkg::SRC_PRIOR));
  endproperty

  // An iteration begins only when its last write lands by the deadline less
  // the window's tail. Once the
  // engine is quiet and the budget inputs are steady, the controller begins
  // an iteration or reports done within QUIET_MAX cycles.
  localparam int unsigned QUIET_MAX = 24;
  localparam int unsigned STEADY_MIN = 8;
  logic signed [tol_pkg::CYCLE_W-1:0] sva_end_slack;
  logic        [                 4:0] sva_backlog_r;
  logic        [tol_pkg::CYCLE_W-1:0] sva_queue_r;
  logic        [                 3:0] sva_steady_r;
  logic                               sva_quiet;
  logic        [                 5:0] sva_quiet_age_r;

  assign sva_end_slack = $signed(i_deadline - tol_pkg::CYCLE_W'(tail_r) - ref_need);
  assign sva_quiet = open_r && (state_r != ST_IDLE) && (state_r != ST_DONE) && (state_r != ST_FIX)
      && (state_r != ST_SWEEP) && (state_r != ST_OSD)
      && i_pipe_idle && (outstanding == '0) && (!pend_r || i_iter_wait) && !i_iter_begin
      && !fix_valid_r && (32'(sva_steady_r) >= STEADY_MIN);

  always_ff @(posedge i_clk) begin
    sva_backlog_r <= i_backlog;
    sva_queue_r   <= i_queue_limit;
    if (!i_rst_n || (i_backlog != sva_backlog_r) || (i_queue_limit != sva_queue_r)) begin
      sva_steady_r <= '0;
    end else if (sva_steady_r != '1) begin
      sva_steady_r <= sva_steady_r + 1'b1;
    end
    if (!i_rst_n || !i_run || i_start || !sva_quiet) begin
      sva_quiet_age_r <= '0;
    end else if (sva_quiet_age_r != '1) begin
      sva_quiet_age_r <= sva_quiet_age_r + 1'b1;
    end
  end

  property p_iter_fits;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) begin_run |-> (sva_end_slack >= 0);
  endproperty
  property p_settle;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(sva_quiet_age_r) <= QUIET_MAX;
  endproperty
  a_iter_fits :
  assert property (p_iter_fits);
  a_settle :
  assert property (p_settle);
  a_budget_at_begin :
  assert property (p_budget_at_begin);
  a_cap :
  assert property (p_cap);
  a_done_once :
  assert property (p_done_once);
  a_start_idle :
  assert property (p_start_idle);
  a_begin_granted :
  assert property (p_begin_granted);
  a_best_captured :
  assert property (p_best_captured);
  a_result_free :
  assert property (p_result_free);
  a_lag :
  assert property (p_lag);
  a_fix_once :
  assert property (p_fix_once);
  a_keep_prior :
  assert property (p_keep_prior);
  a_restart_drain :
  assert property (p_restart_drain);
  a_osd_budget :
  assert property (p_osd_budget);
  a_sweep_length :
  assert property (p_sweep_length);
  a_osd_length :
  assert property (p_osd_length);
  a_sweep_quiet :
  assert property (p_sweep_quiet);
  a_osd_done_awaited :
  assert property (p_osd_done_awaited);
  a_post_kept :
  assert property (p_post_kept);
  a_post_newest :
  assert property (p_post_newest);
`endif

endmodule

