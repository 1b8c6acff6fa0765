// =============================================================================
// tol_window_formal.sv : proof harness of the window sequence
// =============================================================================

module tol_window_formal #(
    parameter int unsigned N_MAX       = 8,
    parameter int unsigned M_MAX       = 8,
    parameter int unsigned W_MAX       = 3,
    parameter int unsigned NLANE       = 2,
    parameter int unsigned LLR_LATENCY = 1
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_run,
    input logic                                           i_item_valid,
    input tol_pkg::llr_item_t                             i_item,
    input tol_pkg::dec_cfg_t                              i_cfg,
    input tol_pkg::dec_cfg_t                              i_staged_cfg,
    input logic                  [  tol_pkg::CYCLE_W-1:0] i_cycle,
    input logic                                           i_swap_pending,
    input logic                                           i_swap_done,
    input logic                                           i_record_done,
    input logic                                           i_ldx_ready,
    input logic                                           i_ldz_ready,
    input logic                                           i_hdr_ready,
    input logic                                           i_done_x,
    input logic                                           i_done_z,
    input logic                                           i_converged_x,
    input logic                                           i_converged_z,
    input logic                                           i_budget_limited_x,
    input logic                                           i_budget_limited_z,
    input logic                  [   tol_pkg::ITER_W-1:0] i_iterations_x,
    input logic                  [   tol_pkg::ITER_W-1:0] i_iterations_z,
    input logic                  [tol_pkg::RESTART_W-1:0] i_restarts_x,
    input logic                  [tol_pkg::RESTART_W-1:0] i_restarts_z,
    input tol_pkg::osd_result_t                           i_osd_x,
    input tol_pkg::osd_result_t                           i_osd_z,
    input logic                                           i_rdx_ready,
    input logic                                           i_rdx_valid,
    input logic                  [             NLANE-1:0] i_rdx_bits,
    input logic                                           i_rdz_ready,
    input logic                                           i_rdz_valid,
    input logic                  [             NLANE-1:0] i_rdz_bits
);

  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned QUIET = LLR_LATENCY + 2;
  localparam int unsigned SKIP_MAX = 2;

  logic                  [tol_pkg::SEQ_W-1:0]      ring_head;
  logic                  [                4:0]     ring_level;
  logic                  [                4:0]     backlog;
  logic                                            busy;
  logic                                            drain_pending;
  logic                                            drain_done;
  logic                                            swap_grant;
  logic                                            ldx_valid;
  logic                                            ldz_valid;
  logic                                            ld_meas           [2];
  logic                  [      ROUND_W-1:0]       ld_round          [2];
  logic                  [tol_pkg::QUBIT_W-1:0]    ld_base           [2];
  tol_pkg::llr_t         [        NLANE-1:0]       ld_prior          [2];
  logic                  [        NLANE-1:0]       ld_det            [2];
  logic                  [        NLANE-1:0]       ld_lane           [2];
  logic                                            start;
  logic                  [      ROUND_W-1:0]       length;
  logic                  [      ROUND_W-1:0]       commit;
  logic                  [tol_pkg::CYCLE_W-1:0]    deadline;
  logic                  [tol_pkg::CYCLE_W-1:0]    queue_limit;
  logic                                            rdx_valid;
  logic                                            rdz_valid;
  logic                                            rd_meas           [2];
  logic                  [      ROUND_W-1:0]       rd_round          [2];
  logic                  [tol_pkg::QUBIT_W-1:0]    rd_base           [2];
  logic                                            release_pulse;
  logic                                            hdr_valid;
  tol_pkg::commit_hdr_t                            hdr;
  logic                                            word_valid;
  tol_pkg::commit_word_t                           word;

  tol_window #(
      .N_MAX      (N_MAX),
      .M_MAX      (M_MAX),
      .W_MAX      (W_MAX),
      .NLANE      (NLANE),
      .LLR_LATENCY(LLR_LATENCY)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_item_valid      (i_item_valid),
      .i_item            (i_item),
      .i_run             (i_run),
      .i_cfg             (i_cfg),
      .i_staged_cfg      (i_staged_cfg),
      .i_cycle           (i_cycle),
      .o_ring_head       (ring_head),
      .o_ring_level      (ring_level),
      .o_backlog         (backlog),
      .o_busy            (busy),
      .o_drain_pending   (drain_pending),
      .o_drain_done      (drain_done),
      .i_record_done     (i_record_done),
      .i_swap_pending    (i_swap_pending),
      .o_swap_grant      (swap_grant),
      .i_swap_done       (i_swap_done),
      .o_ldx_valid       (ldx_valid),
      .i_ldx_ready       (i_ldx_ready),
      .o_ldx_meas        (ld_meas[0]),
      .o_ldx_round       (ld_round[0]),
      .o_ldx_base        (ld_base[0]),
      .o_ldx_prior       (ld_prior[0]),
      .o_ldx_det         (ld_det[0]),
      .o_ldx_lane        (ld_lane[0]),
      .o_ldz_valid       (ldz_valid),
      .i_ldz_ready       (i_ldz_ready),
      .o_ldz_meas        (ld_meas[1]),
      .o_ldz_round       (ld_round[1]),
      .o_ldz_base        (ld_base[1]),
      .o_ldz_prior       (ld_prior[1]),
      .o_ldz_det         (ld_det[1]),
      .o_ldz_lane        (ld_lane[1]),
      .o_start           (start),
      .o_length          (length),
      .o_commit          (commit),
      .o_deadline        (deadline),
      .o_queue_limit     (queue_limit),
      .i_done_x          (i_done_x),
      .i_done_z          (i_done_z),
      .i_converged_x     (i_converged_x),
      .i_converged_z     (i_converged_z),
      .i_budget_limited_x(i_budget_limited_x),
      .i_budget_limited_z(i_budget_limited_z),
      .i_iterations_x    (i_iterations_x),
      .i_iterations_z    (i_iterations_z),
      .i_restarts_x      (i_restarts_x),
      .i_restarts_z      (i_restarts_z),
      .i_osd_x           (i_osd_x),
      .i_osd_z           (i_osd_z),
      .o_rdx_valid       (rdx_valid),
      .i_rdx_ready       (i_rdx_ready),
      .o_rdx_meas        (rd_meas[0]),
      .o_rdx_round       (rd_round[0]),
      .o_rdx_base        (rd_base[0]),
      .i_rdx_valid       (i_rdx_valid),
      .i_rdx_bits        (i_rdx_bits),
      .o_rdz_valid       (rdz_valid),
      .i_rdz_ready       (i_rdz_ready),
      .o_rdz_meas        (rd_meas[1]),
      .o_rdz_round       (rd_round[1]),
      .o_rdz_base        (rd_base[1]),
      .i_rdz_valid       (i_rdz_valid),
      .i_rdz_bits        (i_rdz_bits),
      .o_release         (release_pulse),
      .o_hdr_valid       (hdr_valid),
      .i_hdr_ready       (i_hdr_ready),
      .o_hdr             (hdr),
      .o_word_valid      (word_valid),
      .o_word            (word)
  );

  // ===========================================================================
  // Reset and stream
  // ===========================================================================
  // A stream is cleared by reset or by i_run low, and its first item comes
  // QUIET cycles after i_run rises, which is the guarantee of tol_ingest and
  // tol_gkp_llr in front of the window.
  logic                     init_r = 1'b1;
  logic                     clear;
  logic [              3:0] quiet_r;
  logic                     live;

  assign clear = !i_rst_n || !i_run;
  assign live  = !clear && (32'(quiet_r) >= QUIET);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (clear) begin
      quiet_r <= '0;
    end else if (32'(quiet_r) < QUIET) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // ===========================================================================
  // Item stream: the guarantee proven at the tol_ingest cut
  // ===========================================================================
  // Rounds are created in sequence order in consecutive ring slots, every
  // created round carries its sequence number as its tag, and an opening
  // beat may skip up to SKIP_MAX slots, which enter as erased rounds. A round
  // gets one beat here, because the other beats of a round only write the
  // ring and never move the numbering.
  logic [  SEQ_W-1:0] created_r;
  logic [ SLOT_W-1:0] created_slot_r;
  logic [ SLOT_W-1:0] create_slot;
  logic [  SEQ_W-1:0] closed_r;
  logic               open_r;
  logic [  SEQ_W-1:0] drain_point_r;
  logic               drain_r;
  logic               is_beat;
  logic               is_close;
  logic               is_erased;
  logic               is_drain;
  logic               creates;
  logic [SLOT_W-1:0]  skip;
  logic [  SEQ_W-1:0] create_seq;
  logic [  SEQ_W-1:0] new_created;
  logic [  SEQ_W-1:0] held;

  assign is_beat   = i_item_valid && live && (i_item.head.kind == tol_pkg::ITEM_BEAT);
  assign is_close  = i_item_valid && live && (i_item.head.kind == tol_pkg::ITEM_CLOSE);
  assign is_erased = i_item_valid && live && (i_item.head.kind == tol_pkg::ITEM_ERASED);
  assign is_drain  = i_item_valid && live && (i_item.head.kind == tol_pkg::ITEM_DRAIN);
  assign creates   = is_beat || is_erased;
  assign skip      = is_beat ? SLOT_W'(32'(i_item.head.tag - TAG_W'(created_r))) : '0;
  assign create_seq = created_r + SEQ_W'(skip);
  assign new_created = created_r + SEQ_W'(creates) + SEQ_W'(skip);
  assign held = new_created - ring_head;
  assign create_slot = (32'(created_slot_r) + 32'(skip) >= ROUNDS)
      ? SLOT_W'(32'(created_slot_r) + 32'(skip) - ROUNDS) : SLOT_W'(32'(created_slot_r) + 32'(skip));

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ((i_item.llr == '0) && (i_item.head.stamp == '0) && (i_item.head.erase == '0));
    if (i_item_valid) begin
      assume (!clear && (32'(quiet_r) >= QUIET));
      assume ((i_item.head.kind == tol_pkg::ITEM_BEAT) || (i_item.head.kind == tol_pkg::ITEM_CLOSE)
              || (i_item.head.kind == tol_pkg::ITEM_ERASED)
              || (i_item.head.kind == tol_pkg::ITEM_DRAIN));
    end
    if (is_beat) begin
      assume (32'(TAG_W'(i_item.head.tag - TAG_W'(created_r))) <= SKIP_MAX);
    end
    if (creates) begin
      assume (i_item.head.tag == TAG_W'(create_seq));
      assume (i_item.head.slot == create_slot);
      assume (32'(held) <= ROUNDS);
    end
    if (is_close) begin
      assume (open_r);
    end
    if (is_drain) begin
      assume (!drain_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      created_r <= '0;
      created_slot_r <= '0;
      closed_r  <= '0;
      open_r    <= 1'b0;
      drain_r   <= 1'b0;
    end else begin
      created_r <= new_created;
      if (creates) begin
        created_slot_r <= (32'(create_slot) == ROUNDS - 1) ? '0 : create_slot + 1'b1;
      end
      closed_r  <= closed_r + SEQ_W'(open_r && (creates || is_close || is_drain))
          + SEQ_W'(is_erased) + SEQ_W'(skip);
      if (is_beat) begin
        open_r <= 1'b1;
      end else if (is_close || is_erased || is_drain) begin
        open_r <= 1'b0;
      end
      if (is_drain) begin
        drain_r       <= 1'b1;
        drain_point_r <= created_r;
      end else if (drain_done) begin
        drain_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Configuration, swap and the engines
  // ===========================================================================
  // The configuration changes only at an accepted swap, which is the cycle
  // of i_swap_done while the grant is held (proven at the tol_csr cut).
  // Engines finish only a started window, the readout answers only requests,
  // and the output reports a record only for a header it took.
  logic             decoding_x_r;
  logic             decoding_z_r;
  logic [3:0]       reads_x_r;
  logic [3:0]       reads_z_r;
  logic [3:0]       records_r;
  tol_pkg::dec_cfg_t cfg_r;
  logic             hdr_fire;

  assign hdr_fire = hdr_valid && i_hdr_ready;

  always_comb begin
    assume ((i_cfg.w >= 2) && (32'(i_cfg.w) <= W_MAX));
    assume ((i_cfg.c >= 1) && (i_cfg.c < i_cfg.w));
    assume ((i_cfg.n >= 1) && (32'(i_cfg.n) <= N_MAX));
    assume ((i_cfg.m_x >= 1) && (32'(i_cfg.m_x) <= M_MAX));
    assume ((i_cfg.m_z >= 1) && (32'(i_cfg.m_z) <= M_MAX));
    if (!init_r && (i_cfg != cfg_r)) begin
      assume (i_swap_done && swap_grant);
    end
    if (i_swap_done) begin
      assume (swap_grant);
    end
    if (swap_grant && !i_swap_done) begin
      assume (i_swap_pending);
    end
    if (i_done_x) begin
      assume (decoding_x_r);
    end
    if (i_done_z) begin
      assume (decoding_z_r);
    end
    if (i_rdx_valid) begin
      assume (reads_x_r != '0);
    end
    if (i_rdz_valid) begin
      assume (reads_z_r != '0);
    end
    if (i_record_done) begin
      assume (records_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
    if (clear) begin
      decoding_x_r <= 1'b0;
      decoding_z_r <= 1'b0;
      reads_x_r    <= '0;
      reads_z_r    <= '0;
    end else begin
      if (start) begin
        decoding_x_r <= 1'b1;
        decoding_z_r <= 1'b1;
      end else begin
        decoding_x_r <= decoding_x_r && !i_done_x;
        decoding_z_r <= decoding_z_r && !i_done_z;
      end
      reads_x_r <= reads_x_r + 4'(rdx_valid && i_rdx_ready) - 4'(i_rdx_valid);
      reads_z_r <= reads_z_r + 4'(rdz_valid && i_rdz_ready) - 4'(i_rdz_valid);
    end
    // a record already being sent completes after a flush
    if (!i_rst_n) begin
      records_r <= '0;
    end else begin
      records_r <= records_r + 4'(hdr_fire && i_run) - 4'(i_record_done);
    end
  end

  logic grant_prev_r;
  logic done_prev_r;

  always_ff @(posedge i_clk) begin
    grant_prev_r <= i_rst_n && swap_grant;
    done_prev_r  <= i_swap_done;
  end

  // ===========================================================================
  // Committed rounds
  // ===========================================================================
  // next_r is the first round not yet committed by a header, windows_r the
  // number of headers of the stream and starts_r the number of starts.
  logic [SEQ_W-1:0] next_r;
  logic [     31:0] windows_r;
  logic [SEQ_W-1:0] hdr_end;
  logic             idle_drain_r;
  logic [SEQ_W-1:0] idle_point_r;

  assign hdr_end = next_r + SEQ_W'(hdr.length);

  // drain state in the cycle a window starts, which is the last idle cycle
  always_ff @(posedge i_clk) begin
    if (!busy) begin
      idle_drain_r <= drain_r;
      idle_point_r <= drain_point_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      next_r    <= '0;
      windows_r <= '0;
    end else if (hdr_fire) begin
      next_r    <= next_r + SEQ_W'(hdr.committed);
      windows_r <= windows_r + 1'b1;
    end
  end

  always_comb begin
`ifdef CHECK_SWAP
    // no window runs while the grant is up, the grant holds until the swap
    // is done, and no window starts in a cycle with the grant up
    if (i_rst_n && !init_r) begin
      if (swap_grant) begin
        a_grant_idle : assert (!busy);
      end
      if (grant_prev_r && !done_prev_r) begin
        a_grant_held : assert (swap_grant);
      end
      if (busy) begin
        a_no_start : assert (!grant_prev_r);
      end
    end
`endif
    if (!clear) begin
`ifdef CHECK_ORDER
      // a header names the first uncommitted round and its own number
      if (hdr_fire) begin
        a_first : assert (u_dut.window_base == next_r);
        a_number : assert (hdr.window == windows_r);
      end
`endif
`ifdef CHECK_TAG
      // the header carries the tag of that round
      if (hdr_fire) begin
        a_tag : assert (hdr.first_tag == TAG_W'(next_r));
      end
`endif
`ifdef CHECK_RANGE
      // an ordinary window has W rounds and commits C, a final one commits
      // every round it has, up to the drain point and no further
      if (hdr_fire && !hdr.final_window) begin
        a_ordinary : assert ((hdr.length == i_cfg.w) && (hdr.committed == i_cfg.c));
        a_before_drain : assert (!idle_drain_r || (idle_point_r - next_r > SEQ_W'(i_cfg.w)));
      end
      if (hdr_fire && hdr.final_window) begin
        a_final : assert (idle_drain_r && (hdr.committed == hdr.length) && (hdr.length != '0)
                          && (hdr_end == idle_point_r) && (hdr.length <= i_cfg.w));
      end
      // a window starts only on closed rounds that are still in the ring, and
      // a final window keeps only its last round there
      if (start) begin
        a_closed : assert ((length != '0) && (closed_r - next_r >= SEQ_W'(length))
                           && (ring_head == (u_dut.window_final ? next_r + SEQ_W'(length) - 1'b1
                                                                 : next_r)));
      end
      // the drain completes when every round up to its point is committed
      if (drain_done) begin
        a_drain : assert (drain_r && (next_r == drain_point_r));
      end
`endif
`ifdef COVER_WINDOW
      c_one : cover (hdr_fire);

      c_release : cover (release_pulse);
      c_drain : cover (drain_done && (windows_r == 1));

      c_start : cover (start);
      c_two : cover (hdr_fire && (windows_r == 1));
      c_final : cover (hdr_fire && hdr.final_window && (windows_r == 1));
`endif
    end
  end

endmodule
