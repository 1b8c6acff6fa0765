// =============================================================================
// tol_cover.sv : test plan cover points bound into the RTL
// =============================================================================

// Each module is bound into one RTL module and sees only the expressions its
// bind statement connects. A bind whose target a testbench does not compile
// is dropped, which lets every testbench take this one file.

/* verilator lint_off DECLFILENAME */

// A name in a bind that its target no longer declares must stop the build,
// not become an undriven implicit net.
`default_nettype none

// =============================================================================
// LLR pipeline
// =============================================================================
module tol_cover_gkp_llr (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_wrap,
    input logic [3:0] i_clamp_low,
    input logic [3:0] i_clamp_high
);
  c_wrap_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wrap != '0);
  c_noise_clamp_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamp_low != '0);
  c_noise_clamp_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamp_high != '0);
endmodule

// Lane-level terms of the bind below
`define TOL_COVER_LANE_WRAP(lane) \
  (i_item_valid && (i_item.head.kind == tol_pkg::ITEM_BEAT) && !i_item.head.erase[lane] \
   && (i_item.x[lane] == tol_pkg::XW_W'(13'h1000)))
`define TOL_COVER_WRITTEN(entry) \
  ((write_state_r == WRITE_COMMIT) ? merge_r[entry*ENTRY_W+:ENTRY_W] \
                                   : i_tab.wdata[entry*ENTRY_W+:ENTRY_W])
`define TOL_COVER_CLAMP_LOW(entry) \
  (host_write && (`TOL_COVER_WRITTEN(entry) < ENTRY_W'(tol_pkg::NOISE_C_MIN)))
`define TOL_COVER_CLAMP_HIGH(entry) \
  (host_write && (`TOL_COVER_WRITTEN(entry) > ENTRY_W'(tol_pkg::NOISE_C_MAX)))

// The clamp points look at the entry before its clamp: the request data of a
// full write or the merged word of a read-modify-write.
bind tol_gkp_llr tol_cover_gkp_llr u_tol_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wrap      ({
      `TOL_COVER_LANE_WRAP(7), `TOL_COVER_LANE_WRAP(6), `TOL_COVER_LANE_WRAP(5),
      `TOL_COVER_LANE_WRAP(4), `TOL_COVER_LANE_WRAP(3), `TOL_COVER_LANE_WRAP(2),
      `TOL_COVER_LANE_WRAP(1), `TOL_COVER_LANE_WRAP(0)
    }),
    .i_clamp_low ({
      `TOL_COVER_CLAMP_LOW(3), `TOL_COVER_CLAMP_LOW(2), `TOL_COVER_CLAMP_LOW(1),
      `TOL_COVER_CLAMP_LOW(0)
    }),
    .i_clamp_high({
      `TOL_COVER_CLAMP_HIGH(3), `TOL_COVER_CLAMP_HIGH(2), `TOL_COVER_CLAMP_HIGH(1),
      `TOL_COVER_CLAMP_HIGH(0)
    })
);

`undef TOL_COVER_LANE_WRAP
`undef TOL_COVER_WRITTEN
`undef TOL_COVER_CLAMP_LOW
`undef TOL_COVER_CLAMP_HIGH

// =============================================================================
// Input stream and round tags
// =============================================================================
module tol_cover_ingest (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_code_plus,
    input logic i_code_minus,
    input logic i_good,
    input logic i_create,
    input logic i_accept_held,
    input logic i_accept_in,
    input logic i_held_clipped,
    input logic i_in_clipped,
    input logic i_complete,
    input logic i_erased,
    input logic i_same_closed,
    input logic i_late,
    input logic i_skip,
    input logic i_hold,
    input logic i_held_valid,
    input logic i_held_next,
    input logic i_one_bit,
    input logic i_within_gap,
    input logic i_beyond_gap,
    input logic i_held_dropped,
    input logic i_resync_back,
    input logic i_resync_ahead,
    input logic i_wanted,
    input logic i_tokens_empty,
    input logic i_tlast_close,
    input logic i_timeout_close,
    input logic i_dup,
    input logic i_bad_type,
    input logic i_bad_index
);
  // round state, updated by every accepted beat
  logic clipped_r;
  logic clipped;
  logic skip_r;
  logic advance_r;
  logic held_one_bit_r;
  logic held_within_r;
  logic held_beyond_r;

  always_comb begin
    clipped = i_create ? 1'b1 : clipped_r;
    if (i_accept_held) begin
      clipped = clipped && i_held_clipped;
    end
    if (i_accept_in) begin
      clipped = clipped && i_in_clipped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      clipped_r      <= 1'b0;
      skip_r         <= 1'b0;
      advance_r      <= 1'b0;
      held_one_bit_r <= 1'b0;
      held_within_r  <= 1'b0;
      held_beyond_r  <= 1'b0;
    end else begin
      clipped_r <= clipped;
      if (i_create) begin
        skip_r <= i_skip;
      end
      if (i_good) begin
        advance_r <= i_hold && i_held_valid && i_held_next;
      end
      if (i_hold) begin
        held_one_bit_r <= i_one_bit;
        held_within_r  <= i_within_gap;
        held_beyond_r  <= i_beyond_gap;
      end
    end
  end

  c_wrap_code_plus :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_code_plus);
  c_wrap_code_minus :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_code_minus);
  c_round_all_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_complete && clipped);
  c_round_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_erased);
  c_tag_repeated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_same_closed);
  c_round_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_late);
  c_rounds_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_late && skip_r);
  c_tag_bit_within_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_held_dropped && held_one_bit_r && held_within_r);
  c_tag_bit_beyond_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_held_dropped && held_one_bit_r && held_beyond_r);
  c_resync_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_resync_back);
  c_resync_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_resync_ahead);
  // A new tag needs a second beat to confirm it, so a tag advancing on every
  // beat is seen as held beats replacing each other, never as created rounds.
  c_tag_advance_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_good && i_hold && i_held_valid && i_held_next && advance_r);
  c_token_bucket_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_wanted && i_tokens_empty);
  c_close_by_tlast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_tlast_close);
  c_close_by_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_timeout_close);
  c_beat_duplicated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_dup);
  c_malformed_type :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_bad_type);
  c_malformed_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_bad_index);
endmodule

// A corrupted tag is judged against the open round's tag and the next one.
// In the decision stage tag_r already holds the tag of a round created by the
// beat before, so the direction of a resynchronization is read from it.
bind tol_ingest tol_cover_ingest u_tol_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_run          (run_r),
    .i_code_plus    (i_s_tvalid && i_run && (i_s_tdata[15:0] == 16'h1000)),
    .i_code_minus   (i_s_tvalid && i_run && (i_s_tdata[15:0] == 16'hF000)),
    .i_good         (good),
    .i_create       (create),
    .i_accept_held  (accept_held),
    .i_accept_in    (accept_in),
    .i_held_clipped ((held_clip_r & held_lanes_r) == held_lanes_r),
    .i_in_clipped   ((in_clip_r & in_lanes) == in_lanes),
    .i_complete     (complete),
    .i_erased       (create && (erased_req != '0)),
    .i_same_closed  (same && !open_r),
    .i_late         (late),
    .i_skip         (near && (delta.low > 4'd1)),
    .i_hold         (hold),
    .i_held_valid   (held_valid_r),
    .i_held_next    (in_tag_r == held_tag_r + 1'b1),
    .i_one_bit      ($onehot(in_tag_r ^ tag_r) || $onehot(in_tag_r ^ (tag_r + 1'b1))),
    .i_within_gap   (started_r && delta.ahead && (delta.low <= gap_r)),
    .i_beyond_gap   (started_r && !delta.zero && !(delta.ahead && (delta.low <= gap_r))
        && !(delta.behind && (5'd16 - 5'(delta.low) <= 5'(gap_r)))),
    .i_held_dropped (held_dropped || (timeout && held_after)),
    .i_resync_back  (far && create && ((in_tag_r - tag_r) >= TAG_W'(1 << (TAG_W - 1)))),
    .i_resync_ahead (far && create && ((in_tag_r - tag_r) < TAG_W'(1 << (TAG_W - 1)))),
    .i_wanted       (wanted),
    .i_tokens_empty (tokens_avail == '0),
    .i_tlast_close  (tlast_close && !complete),
    .i_timeout_close(timeout_close),
    .i_dup          (dup),
    .i_bad_type     (malformed && in_type_r[1]),
    .i_bad_index    (malformed && !in_type_r[1])
);

module tol_cover_ingest_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_ring_full,
    input logic i_overflow,
    input logic i_entry
);
  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_ring_full);
  c_round_overflowed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_overflow);
  c_overflow_entered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_entry);
endmodule

bind tol_ingest_ring tol_cover_ingest_ring u_tol_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_run      (ring_on),
    .i_ring_full(free_r == '0),
    .i_overflow (overflow_rounds != '0),
    .i_entry    (entry)
);

// =============================================================================
// Window scheduling and drain
// =============================================================================
module tol_cover_window (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_drain_backlog,
    input logic i_drain_late
);
  c_drain_w12_c1_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_drain_backlog);
  c_drain_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_drain_late);
endmodule

// A late drain arrives with the engines idle and no ordinary window left.
bind tol_window tol_cover_window u_tol_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_run          (i_run),
    .i_drain_backlog(is_drain && (i_cfg.w == 12) && (i_cfg.c == 1) && (o_backlog != '0)),
    .i_drain_late   (is_drain && (state_r == WIN_IDLE) && (u_start.available < SEQ_W'(i_cfg.w)))
);

// =============================================================================
// Message memory and graph
// =============================================================================
module tol_cover_msgmem_arb (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_split,
    input logic i_longest
);
  c_slot_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_split);
  c_lane_wait_longest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_longest);
endmodule

// The longest wait is a grant in subset NLANE - 1, the bound of a_wait_bound.
bind tol_msgmem_arb tol_cover_msgmem_arb u_tol_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_flush  (i_flush),
    .i_split  (accept && (left != '0)),
    .i_longest(issue && (grant != '0) && (32'(subset) == NLANE - 1))
);

module tol_cover_msgmem_msg (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_odd_end
);
  c_iteration_odd_slots :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_odd_end);
endmodule

// Slot addresses count from 0, so an even last address means an odd count.
bind tol_msgmem_msg tol_cover_msgmem_msg u_tol_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_flush  (i_flush),
    .i_odd_end(i_ws_valid && i_ws_first && i_ws_end && !i_ws_addr[0])
);

module tol_cover_vnp #(
    parameter int unsigned NLANE = 2
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_flush,
    input logic          [NLANE-1:0]             i_valid,
    input tol_pkg::llr_t [NLANE-1:0]             i_posterior
);
  logic [NLANE-1:0] high;
  logic [NLANE-1:0] low;

  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      high[lane] = i_valid[lane] && (i_posterior[lane] == tol_pkg::llr_t'(tol_pkg::LLR_MAX));
      low[lane]  = i_valid[lane] && (i_posterior[lane] == tol_pkg::llr_t'(-tol_pkg::LLR_MAX));
    end
  end

  c_posterior_sat_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) high != '0);
  c_posterior_sat_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) low != '0);
endmodule

// The LLR stage cannot reach +/-LLR_MAX with a clamped noise entry, so the
// saturated LLR is observed where a posterior is written.
bind tol_vnp tol_cover_vnp #(
    .NLANE(NLANE)
) u_tol_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (i_flush),
    .i_valid    (wr_valid_r),
    .i_posterior(wr_lnew)
);

module tol_cover_graph_hazard (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_dep_hold
);
  c_layer_dep_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_dep_hold);
endmodule

bind tol_graph_hazard tol_cover_graph_hazard u_tol_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_flush   (i_flush),
    .i_dep_hold(i_st_waits && pad_first_ok && dep_block)
);

// =============================================================================
// Iteration control and decimation
// =============================================================================
module tol_cover_iterctl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_layered_blocked,
    input logic i_flooding_converged,
    input logic i_best_older,
    input logic i_oscillation,
    input logic i_restart,
    input logic i_restarts_reached,
    input logic i_budget_stop,
    input logic i_zero_iterations
);
  c_layered_sign_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_layered_blocked);
  c_flooding_converged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_flooding_converged);
  c_best_older_than_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_best_older);
  c_oscillation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_oscillation);
  c_restart_decimation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_restart);
  c_restart_count_reached :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_restarts_reached);
  c_budget_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_budget_stop);
  c_zero_iterations :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_zero_iterations);
endmodule

// The best-decision bit is read out when the best state is the priors after a
// restart or a copy that a later iteration of the same parity overwrote.
bind tol_iterctl tol_cover_iterctl u_tol_cover (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_run               (i_run),
    .i_layered_blocked   (decide && !i_cfg.flooding && (head.count == '0) && head.changed),
    .i_flooding_converged(decide && i_cfg.flooding && dec_converged),
    .i_best_older        ((state_r == ST_FINISH) && best_valid_r
        && ((best_prior_r && !prior_intact_r) || (!best_prior_r && best_over_r))),
    .i_oscillation       (decide && dec_osc),
    .i_restart           (new_run),
    .i_restarts_reached  (decide && !dec_converged && (dec_osc || dec_cap)
        && (i_cfg.restarts != '0) && (restarts_r >= i_cfg.restarts)),
    .i_budget_stop       ((decide && dec_refused) || (run_end && blocked_r)),
    .i_zero_iterations   ((state_r == ST_FINISH) && (iterations_r == '0))
);

module tol_cover_decimate (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_tie
);
  c_decimate_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_tie);
endmodule

// Two candidates of equal magnitude meet in the running minimum.
bind tol_decimate tol_cover_decimate u_tol_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_tie  (s2_valid_r && acc_r.valid && s3.valid && (s3.cand.mag == acc_r.cand.mag)
        && (s3.cand.variable != acc_r.cand.variable))
);

// =============================================================================
// Post-processing
// =============================================================================
module tol_cover_osd (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_busy,
    input logic i_in_sweep,
    input logic i_decide,
    input logic i_no_seed,
    input logic i_seeds_at_vars,
    input logic i_seeds_over_vars,
    input logic i_seeds_at_checks,
    input logic i_seeds_over_checks,
    input logic i_gathered,
    input logic i_vars_full,
    input logic i_vars_over,
    input logic i_built,
    input logic i_checks_full,
    input logic i_checks_over,
    input logic i_solved,
    input logic i_consistent
);
  // outcomes, one for every result and failure reason
  c_osd_sweep_satisfied :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_decide && i_no_seed);
  c_osd_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_solved && i_consistent);
  c_osd_fail_inconsistent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_solved && !i_consistent);
  c_osd_fail_seeds_checks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_decide && i_seeds_over_checks);
  c_osd_fail_seeds_vars :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_decide && i_seeds_over_vars && !i_seeds_over_checks);
  c_osd_fail_vars :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_gathered && i_vars_over);
  c_osd_fail_checks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_built && i_checks_over);

  // flushes, during the sweep and after it
  c_osd_flush_in_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && i_in_sweep);
  c_osd_flush_after_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && i_busy && !i_in_sweep);

  // list limits
  c_osd_seeds_at_vars :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_decide && i_seeds_at_vars);
  c_osd_seeds_at_checks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_decide && i_seeds_at_checks);
  c_osd_vars_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_gathered && !i_vars_over && i_vars_full);
  c_osd_checks_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_built && !i_checks_over && i_checks_full);
endmodule

// A phase ends where the state machine of tol_osd leaves it. The gathering
// ends with every variable read and the build with the last matrix row.
bind tol_osd tol_cover_osd u_tol_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_flush            (i_flush),
    .i_busy             (state_r != ST_IDLE),
    .i_in_sweep         ((state_r == ST_SWEEP) || (state_r == ST_SETTLE)),
    .i_decide           (state_r == ST_DECIDE),
    .i_no_seed          (seed_count == '0),
    .i_seeds_at_vars    (32'(seed_count) == VARS),
    .i_seeds_over_vars  (32'(seed_count) > VARS),
    .i_seeds_at_checks  (32'(seed_count) == CHECKS),
    .i_seeds_over_checks(32'(seed_count) > CHECKS),
    .i_gathered         ((state_r == ST_GATHER) && gather_quiet
        && (var_overflow || (requested == var_count))),
    .i_vars_full        (32'(var_count) == VARS),
    .i_vars_over        (var_overflow),
    .i_built            ((state_r == ST_BUILD) && ((build_quiet && check_overflow) || elim_start)),
    .i_checks_full      (32'(check_count) == CHECKS),
    .i_checks_over      (check_overflow),
    .i_solved           ((state_r == ST_ELIM) && elim_done),
    .i_consistent       (elim_consistent)
);

module tol_cover_osd_elim (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_step,
    input logic i_found
);
  c_osd_pivot_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_step && i_found);
  c_osd_column_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_step && !i_found);
endmodule

bind tol_osd_elim tol_cover_osd_elim u_tol_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_step (xor_step),
    .i_found(found_r)
);

module tol_cover_osd_seeds (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_dropped
);
  c_osd_seed_records_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_dropped);
endmodule

// A layer with seeds that finds every record in use is counted but not kept.
bind tol_osd_seeds tol_cover_osd_seeds u_tol_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (i_clear),
    .i_dropped(strobe_r && !record_wr)
);

module tol_cover_iterctl_osd (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_start,
    input logic i_enabled,
    input logic i_osd_start,
    input logic i_done,
    input logic i_converged,
    input logic i_limited
);
  // post-processing started in the current window
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      started_r <= 1'b0;
    end else if (i_osd_start) begin
      started_r <= 1'b1;
    end
  end

  c_osd_budget_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_done && i_enabled && !i_converged && i_limited && !started_r);
endmodule

// Only ports of tol_iterctl are read, so the point survives a change of its
// internals. An unconverged window with OSD enabled that ends budget-limited
// without a start is the skip for L_osd.
bind tol_iterctl tol_cover_iterctl_osd u_tol_cover_osd (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_run      (i_run),
    .i_start    (i_start),
    .i_enabled  (i_cfg.osd),
    .i_osd_start(o_osd_start),
    .i_done     (o_done),
    .i_converged(o_converged),
    .i_limited  (o_budget_limited)
);

// =============================================================================
// Registers, tables and counters
// =============================================================================
module tol_cover_csr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_refuse_crc,
    input logic i_refuse_geometry,
    input logic i_refuse_change,
    input logic i_size_swap
);
  c_swap_refused_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_crc);
  c_swap_refused_geometry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_geometry);
  c_swap_refused_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_change);
  c_swap_size_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_size_swap);
endmodule

bind tol_csr tol_cover_csr u_tol_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_refuse_crc     (swap_refuse && (check_reason_r == REFUSE_CRC)),
    .i_refuse_geometry(swap_refuse && (check_reason_r == REFUSE_GEOMETRY)),
    .i_refuse_change  (swap_refuse && (check_reason_r == REFUSE_CHANGE)),
    .i_size_swap      (swap_accept && tables_valid_r
        && ((candidate_cfg_r.n != cfg_r.n) || (candidate_cfg_r.m_x != cfg_r.m_x)
        || (candidate_cfg_r.m_z != cfg_r.m_z) || (candidate_cfg_r.k_x != cfg_r.k_x)
        || (candidate_cfg_r.k_z != cfg_r.k_z)))
);

module tol_cover_csr_table (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked_write
);
  c_shadow_write_pending_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_locked_write);
endmodule

bind tol_csr_table tol_cover_csr_table u_tol_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_locked_write(w_fire && i_shadow_lock && !wr_addr_r[TAB_COPY_BIT])
);

module tol_cover_csr_counters #(
    parameter int unsigned INC_W = 5
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic [tol_pkg::COUNTER_NUM-1:0][INC_W-1:0] i_count_inc,
    input logic [tol_pkg::COUNTER_NUM-1:0]            i_count_clear,
    input logic [  tol_pkg::IRQ_NUM-1:0]            i_irq_clear,
    input logic [  tol_pkg::IRQ_NUM-1:0]            i_irq_set
);
  logic [tol_pkg::COUNTER_NUM-1:0] counted;

  always_comb begin
    for (int unsigned index = 0; index < tol_pkg::COUNTER_NUM; index++) begin
      counted[index] = i_count_inc[index] != '0;
    end
  end

  c_counter_write_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_count_clear & counted) != '0);
  c_w1c_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_irq_clear & i_irq_set) != '0);
endmodule

bind tol_csr_counters tol_cover_csr_counters #(
    .INC_W(INC_W)
) u_tol_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_count_inc  (i_count_inc),
    .i_count_clear(i_count_clear),
    .i_irq_clear  (i_irq_clear),
    .i_irq_set    (irq_set)
);

// =============================================================================
// Output records
// =============================================================================
module tol_cover_commit (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input logic i_last
);
  // a record in which every beat waited at least one cycle for tready
  logic in_record_r;
  logic beat_stalled_r;
  logic all_stalled_r;
  logic beat_stalled;

  assign beat_stalled = beat_stalled_r || (i_valid && !i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_record_r    <= 1'b0;
      beat_stalled_r <= 1'b0;
      all_stalled_r  <= 1'b1;
    end else begin
      beat_stalled_r <= beat_stalled && !(i_valid && i_ready);
      if (i_valid && i_ready) begin
        in_record_r   <= !i_last;
        all_stalled_r <= i_last ? 1'b1 : (all_stalled_r && beat_stalled);
      end
    end
  end

  c_record_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ready && i_last && in_record_r && all_stalled_r && beat_stalled);
endmodule

bind tol_commit tol_cover_commit u_tol_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_m_tvalid),
    .i_ready(i_m_tready),
    .i_last (o_m_tlast)
);

// =============================================================================
// Top level
// =============================================================================
module tol_cover_top (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_traffic,
    input logic i_access,
    input logic i_swap_busy,
    input logic i_flush_beat
);
  // Reset and the cycle after it are sequences without disable iff.
  c_reset_mid_traffic :
  cover property (@(posedge i_clk) (i_rst_n && i_traffic) ##1 !i_rst_n);
  c_access_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_access));
  c_swap_mid_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_busy);
  c_flush_with_beats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_beat);
endmodule

bind tol_top tol_cover_top u_tol_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_traffic   (i_s_tvalid || o_m_tvalid || busy),
    .i_access    (i_axil_awvalid || i_axil_wvalid || i_axil_arvalid || i_axi_awvalid
        || i_axi_arvalid),
    .i_swap_busy (u_csr.ctrl_swap_write && busy),
    .i_flush_beat(u_csr.ctrl_flush_r && u_csr.ctrl_enable_r && i_s_tvalid)
);

`default_nettype wire
