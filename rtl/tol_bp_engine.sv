// =============================================================================
// tol_bp_engine.sv : belief-propagation engine of one Pauli type
// =============================================================================

module tol_bp_engine #(
    parameter int unsigned TYPE      = 0,
    parameter int unsigned N_MAX     = tol_pkg::N_MAX,
    parameter int unsigned M_MAX     = tol_pkg::M_MAX,
    parameter int unsigned W_MAX     = tol_pkg::W_MAX,
    parameter int unsigned G_MAX     = tol_pkg::G_MAX,
    parameter int unsigned NCP       = tol_pkg::NCP,
    parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_run,
    input  logic              [   tol_pkg::CYCLE_W-1:0] i_cycle,
    input  tol_pkg::dec_cfg_t                           i_cfg,
    input  logic                                        i_active_copy,
    input  logic                                        i_tab_valid,
    input  tol_pkg::tab_req_t                           i_tab,
    output logic                                        o_tab_ready,
    output logic                                        o_tab_rvalid,
    output logic              [tol_pkg::AXI_DATA_W-1:0] o_tab_rdata,
    input  logic              [   tol_pkg::GROUP_W-1:0] i_shadow_g,
    output logic                                        o_shadow_ok,
    output logic              [                    9:0] o_shadow_slots,
    input  logic                                        i_ld_valid,
    output logic                                        o_ld_ready,
    input  logic                                        i_ld_meas,
    input  logic              [   tol_pkg::ROUND_W-1:0] i_ld_round,
    input  logic              [   tol_pkg::QUBIT_W-1:0] i_ld_base,
    input  tol_pkg::llr_t     [              2*NCP-1:0] i_ld_prior,
    input  logic              [              2*NCP-1:0] i_ld_det,
    input  logic              [              2*NCP-1:0] i_ld_lane,
    output logic                                        o_idle,
    input  logic                                        i_start,
    input  logic              [   tol_pkg::ROUND_W-1:0] i_length,
    input  logic              [   tol_pkg::CYCLE_W-1:0] i_deadline,
    input  logic              [   tol_pkg::CYCLE_W-1:0] i_queue_limit,
    input  logic              [                    4:0] i_backlog,
    output logic                                        o_done,
    output logic                                        o_converged,
    output logic                                        o_budget_limited,
    output logic              [    tol_pkg::ITER_W-1:0] o_iterations,
    output logic              [ tol_pkg::RESTART_W-1:0] o_restarts,
    input  logic                                        i_rd_valid,
    output logic                                        o_rd_ready,
    input  logic                                        i_rd_meas,
    input  logic              [   tol_pkg::ROUND_W-1:0] i_rd_round,
    input  logic              [   tol_pkg::QUBIT_W-1:0] i_rd_base,
    output logic                                        o_rd_valid,
    output logic              [              2*NCP-1:0] o_rd_bits,
    input  logic                                        i_release,
    output logic              [                   15:0] o_iter_len,

    // post-processing
    input  logic                 [tol_pkg::ROUND_W-1:0] i_commit,
    output tol_pkg::osd_result_t                        o_osd
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NLANE = 2 * NCP;
  localparam int unsigned RES_EDGES = tol_pkg::RES_EDGES;
  localparam int unsigned CMAP_BLOCKS = (M_MAX + NLANE - 1) / NLANE;
  localparam int unsigned CMAP_BLOCK_W = (CMAP_BLOCKS > 1) ? $clog2(CMAP_BLOCKS) : 1;
  localparam int unsigned ROW_COLS = tol_pkg::ROW_COLS_MAX;
  localparam int unsigned COL_CHECKS = tol_pkg::COL_CHECKS_MAX;

  // the last replay lands at most this long after its write phase ends
  localparam int unsigned IDLE_MARGIN = 8;

  logic flush;

  assign flush = !i_run;

  // ===========================================================================
  // Engine signals
  // ===========================================================================
  logic                                                             slot_valid;
  logic                                                             slot_ready;
  tol_pkg::lane_req_t  [           NLANE-1:0]                       slot_lane;
  tol_pkg::slot_info_t                                              slot_info;
  logic                                                             slot_done;
  logic                [           NLANE-1:0]                       rd_valid;
  tol_pkg::post_word_t [           NLANE-1:0]                       rd_word;
  tol_pkg::msg_t       [           NLANE-1:0]                       rd_msg;
  tol_pkg::lane_req_t  [           NLANE-1:0]                       rd_lane;
  tol_pkg::slot_info_t                                              rd_info;
  logic                                                             rd_subset_last;
  logic                [           NLANE-1:0]                       cnp_valid;
  tol_pkg::msg_t       [           NLANE-1:0]                       cnp_q;
  logic                [           NLANE-1:0]                       cnp_hd;
  logic                [           NLANE-1:0][                 7:0] cnp_mag;
  tol_pkg::lane_req_t  [           NLANE-1:0]                       cnp_lane;
  tol_pkg::slot_info_t                                              cnp_info;
  logic                                                             cnp_subset_last;
  logic                [             NCP-1:0]                       cnp_det;
  logic                [             NCP-1:0]                       res_valid;
  tol_pkg::msg_t       [             NCP-1:0][       RES_EDGES-1:0] res_msg;
  logic                                                             res_pop;
  logic                [             NCP-1:0]                       row_valid;
  logic                [             NCP-1:0]                       row_unsat;
  tol_pkg::cand_t      [             NCP-1:0]                       row_cand;
  tol_pkg::slot_info_t                                              row_info;
  logic                [           NLANE-1:0]                       wr_replay;
  tol_pkg::slot_info_t                                              wr_info;
  logic                                                             wr_subset_last;
  logic                [           NLANE-1:0]                       wr_valid;
  tol_pkg::post_word_t [           NLANE-1:0]                       wr_word;
  tol_pkg::msg_t       [           NLANE-1:0]                       wr_msg;
  logic                                                             wr_changed;
  logic                                                             iter_start;
  tol_pkg::slot_info_t                                              iter_info;
  logic                                                             iter_go;
  logic                                                             iter_cancel;
  logic                                                             iter_abort;
  logic                                                             iter_flush;
  logic                                                             iter_begin;
  logic                                                             iter_wait;
  logic                                                             iter_issued;
  logic                [                15:0]                       iter_cycles;
  logic                                                             pipe_idle;
  logic                                                             cmap_rd_en;
  logic                [tol_pkg::CHECK_W-1:0]                       cmap_rd_word;
  logic                [           NLANE-1:0][tol_pkg::GROUP_W-1:0] cmap_group;
  logic                [           NLANE-1:0][  tol_pkg::POS_W-1:0] cmap_pos;
  logic                                                             fix_valid;
  tol_pkg::cand_t                                                   fix_cand;
  tol_pkg::state_src_e                                              fix_copy;
  logic                                                             fix_keep;
  logic                                                             fix_done;
  tol_pkg::state_src_e                                              rd_source;
  logic                                                             cand_done;
  logic                [ tol_pkg::ITER_W-1:0]                       cand_iter;
  logic                                                             cand_found;
  tol_pkg::cand_t                                                   cand;
  logic                                                             iter_idle;
  logic                                                             osd_start;
  logic                                                             sweep_done;
  logic                                                             osd_done;
  logic                                                             osd_row_rd_en;
  logic                [tol_pkg::GROUP_W-1:0]                       osd_row_rd_group;
  logic                [  tol_pkg::POS_W-1:0]                       osd_row_rd_pos;
  logic                [tol_pkg::CHECK_W-1:0]                       osd_row_check;
  logic                [        ROW_COLS-1:0][tol_pkg::QUBIT_W-1:0] osd_row_cols;
  logic                                                             osd_cmap_rd_en;
  logic                [tol_pkg::CHECK_W-1:0]                       osd_cmap_rd_check;
  logic                [tol_pkg::GROUP_W-1:0]                       osd_cmap_group;
  logic                [  tol_pkg::POS_W-1:0]                       osd_cmap_pos;
  logic                                                             col_rd_en;
  logic                [tol_pkg::QUBIT_W-1:0]                       col_rd_qubit;
  logic                [                 3:0]                       col_count;
  logic                [      COL_CHECKS-1:0][tol_pkg::CHECK_W-1:0] col_checks;
  logic                                                             post_rd_valid;
  logic                                                             post_rd_ready;
  tol_pkg::osd_var_t                                                post_rd_var;
  logic                                                             post_ret_valid;
  logic                                                             post_ret_hd;
  logic                [                 8:0]                       post_ret_rel;
  tol_pkg::post_word_t                                              post_ret_word;
  logic                                                             post_wr_valid;
  logic                                                             post_wr_ready;
  tol_pkg::osd_var_t                                                post_wr_var;
  tol_pkg::post_word_t                                              post_wr_word;
  logic                                                             post_wr_idle;
  // probed by the engine testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [                31:0]                       dep_stalls;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Tables and sequencer
  // ===========================================================================
  tol_graph #(
      .TYPE        (TYPE),
      .NCP         (NCP),
      .N_MAX       (N_MAX),
      .M_MAX       (M_MAX),
      .W_MAX       (W_MAX),
      .G_MAX       (G_MAX),
      .NLANE       (NLANE),
      .CMAP_BLOCKS (CMAP_BLOCKS),
      .CMAP_BLOCK_W(CMAP_BLOCK_W),
      .IDLE_MARGIN (IDLE_MARGIN)
  ) u_graph (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_cfg              (i_cfg),
      .i_active_copy      (i_active_copy),
      .i_tab_valid        (i_tab_valid),
      .i_tab              (i_tab),
      .o_tab_ready        (o_tab_ready),
      .o_tab_rvalid       (o_tab_rvalid),
      .o_tab_rdata        (o_tab_rdata),
      .i_shadow_g         (i_shadow_g),
      .o_shadow_ok        (o_shadow_ok),
      .o_shadow_slots     (o_shadow_slots),
      .i_cmap_rd_en       (cmap_rd_en),
      .i_cmap_rd_word     (CMAP_BLOCK_W'(cmap_rd_word)),
      .o_cmap_group       (cmap_group),
      .o_cmap_pos         (cmap_pos),
      .i_start            (i_start),
      .i_length           (i_length),
      .i_done             (o_done),
      .o_slot_valid       (slot_valid),
      .i_slot_ready       (slot_ready),
      .o_slot_lane        (slot_lane),
      .o_slot_info        (slot_info),
      .i_slot_done        (slot_done),
      .i_iter_start       (iter_start),
      .i_iter_info        (iter_info),
      .i_iter_go          (iter_go),
      .i_iter_cancel      (iter_cancel),
      .i_iter_abort       (iter_abort),
      .i_iter_flush       (iter_flush),
      .o_iter_begin       (iter_begin),
      .o_iter_wait        (iter_wait),
      .o_iter_issued      (iter_issued),
      .o_iter_cycles      (iter_cycles),
      .o_pipe_idle        (pipe_idle),
      .o_dep_stalls       (dep_stalls),
      .i_osd_row_rd_en    (osd_row_rd_en),
      .i_osd_row_rd_group (osd_row_rd_group),
      .i_osd_row_rd_pos   (osd_row_rd_pos),
      .o_osd_row_check    (osd_row_check),
      .o_osd_row_cols     (osd_row_cols),
      .i_osd_cmap_rd_en   (osd_cmap_rd_en),
      .i_osd_cmap_rd_check(osd_cmap_rd_check),
      .o_osd_cmap_group   (osd_cmap_group),
      .o_osd_cmap_pos     (osd_cmap_pos),
      .i_col_rd_en        (col_rd_en),
      .i_col_rd_qubit     (col_rd_qubit),
      .o_col_count        (col_count),
      .o_col_checks       (col_checks)
  );

  // ===========================================================================
  // Message memory
  // ===========================================================================
  tol_msgmem #(
      .TYPE     (TYPE),
      .NCP      (NCP),
      .N_MAX    (N_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .MSG_WORDS(MSG_WORDS)
  ) u_msgmem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_cfg           (i_cfg),
      .i_slot_valid    (slot_valid),
      .o_slot_ready    (slot_ready),
      .i_slot_lane     (slot_lane),
      .i_slot_info     (slot_info),
      .o_slot_done     (slot_done),
      .o_rd_valid      (rd_valid),
      .o_rd_word       (rd_word),
      .o_rd_msg        (rd_msg),
      .o_rd_lane       (rd_lane),
      .o_rd_info       (rd_info),
      .o_rd_subset_last(rd_subset_last),
      .o_wr_replay     (wr_replay),
      .o_wr_info       (wr_info),
      .o_wr_subset_last(wr_subset_last),
      .i_wr_valid      (wr_valid),
      .i_wr_word       (wr_word),
      .i_wr_msg        (wr_msg),
      .i_ld_valid      (i_ld_valid),
      .o_ld_ready      (o_ld_ready),
      .i_ld_meas       (i_ld_meas),
      .i_ld_round      (i_ld_round),
      .i_ld_base       (i_ld_base),
      .i_ld_prior      (i_ld_prior),
      .i_ld_det        (i_ld_det),
      .i_ld_lane       (i_ld_lane),
      .o_cmap_rd_en    (cmap_rd_en),
      .o_cmap_rd_word  (cmap_rd_word),
      .i_cmap_group    (cmap_group),
      .i_cmap_pos      (cmap_pos),
      .i_rd_req_valid  (i_rd_valid),
      .o_rd_req_ready  (o_rd_ready),
      .i_rd_req_meas   (i_rd_meas),
      .i_rd_req_round  (i_rd_round),
      .i_rd_req_base   (i_rd_base),
      .i_rd_source     (rd_source),
      .o_rd_bits_valid (o_rd_valid),
      .o_rd_bits       (o_rd_bits),
      .i_fix_valid     (fix_valid),
      .i_fix_cand      (fix_cand),
      .i_fix_copy      (fix_copy),
      .i_fix_keep      (fix_keep),
      .o_fix_done      (fix_done),
      .i_post_rd_valid (post_rd_valid),
      .o_post_rd_ready (post_rd_ready),
      .i_post_rd_var   (post_rd_var),
      .i_post_source   (rd_source),
      .o_post_ret_valid(post_ret_valid),
      .o_post_ret_hd   (post_ret_hd),
      .o_post_ret_rel  (post_ret_rel),
      .o_post_ret_word (post_ret_word),
      .i_post_wr_valid (post_wr_valid),
      .o_post_wr_ready (post_wr_ready),
      .i_post_wr_var   (post_wr_var),
      .i_post_wr_word  (post_wr_word),
      .o_post_wr_idle  (post_wr_idle)
  );

  // ===========================================================================
  // Variable and check processors
  // ===========================================================================
  // Flooding issues iteration i+1 only after the count of iteration i is
  // decided, so no iteration is in flight when the state before it converges
  // and no write needs to be dropped.
  tol_vnp #(
      .NCP      (NCP),
      .NLANE    (NLANE),
      .RES_EDGES(RES_EDGES)
  ) u_vnp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_cfg            (i_cfg),
      .i_rd_valid       (rd_valid),
      .i_rd_word        (rd_word),
      .i_rd_msg         (rd_msg),
      .i_rd_lane        (rd_lane),
      .i_rd_info        (rd_info),
      .i_rd_subset_last (rd_subset_last),
      .i_keep_valid     (fix_keep),
      .i_keep_cand      (fix_cand),
      .o_cnp_valid      (cnp_valid),
      .o_cnp_q          (cnp_q),
      .o_cnp_hd         (cnp_hd),
      .o_cnp_mag        (cnp_mag),
      .o_cnp_lane       (cnp_lane),
      .o_cnp_info       (cnp_info),
      .o_cnp_subset_last(cnp_subset_last),
      .o_cnp_det        (cnp_det),
      .i_res_valid      (res_valid),
      .i_res_msg        (res_msg),
      .o_res_pop        (res_pop),
      .i_wr_replay      (wr_replay),
      .i_wr_info        (wr_info),
      .i_wr_subset_last (wr_subset_last),
      .o_wr_valid       (wr_valid),
      .o_wr_word        (wr_word),
      .o_wr_msg         (wr_msg),
      .o_wr_changed     (wr_changed)
  );

  tol_cnp #(
      .NCP      (NCP),
      .NLANE    (NLANE),
      .RES_EDGES(RES_EDGES)
  ) u_cnp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_cfg            (i_cfg),
      .i_cnp_valid      (cnp_valid),
      .i_cnp_q          (cnp_q),
      .i_cnp_hd         (cnp_hd),
      .i_cnp_mag        (cnp_mag),
      .i_cnp_lane       (cnp_lane),
      .i_cnp_info       (cnp_info),
      .i_cnp_subset_last(cnp_subset_last),
      .i_cnp_det        (cnp_det),
      .o_res_valid      (res_valid),
      .o_res_msg        (res_msg),
      .i_res_pop        (res_pop),
      .o_row_valid      (row_valid),
      .o_row_unsat      (row_unsat),
      .o_row_cand       (row_cand),
      .o_row_info       (row_info)
  );

  // ===========================================================================
  // Iterations and decimation
  // ===========================================================================
  // A new run flushes the candidate search too, because a restart can abort
  // an iteration whose partial minimum would otherwise open the next run.
  tol_decimate #(
      .NCP(NCP)
  ) u_decimate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush || i_start || iter_flush),
      .i_row_valid(row_valid),
      .i_row_unsat(row_unsat),
      .i_row_cand (row_cand),
      .i_row_info (row_info),
      .o_done     (cand_done),
      .o_iter     (cand_iter),
      .o_found    (cand_found),
      .o_cand     (cand)
  );

  tol_iterctl #(
      .NCP         (NCP),
      .CHANGE_DELAY(tol_pkg::VNP_WR_LATENCY)
  ) u_iterctl (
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
      .o_idle          (iter_idle),
      .o_done          (o_done),
      .o_converged     (o_converged),
      .o_budget_limited(o_budget_limited),
      .o_iterations    (o_iterations),
      .o_restarts      (o_restarts),
      .o_iter_len      (o_iter_len),
      .o_rd_source     (rd_source),
      .o_iter_start    (iter_start),
      .o_iter_info     (iter_info),
      .o_iter_go       (iter_go),
      .o_iter_cancel   (iter_cancel),
      .o_iter_abort    (iter_abort),
      .o_iter_flush    (iter_flush),
      .i_iter_begin    (iter_begin),
      .i_iter_wait     (iter_wait),
      .i_iter_issued   (iter_issued),
      .i_iter_cycles   (iter_cycles),
      .i_pipe_idle     (pipe_idle),
      .i_row_valid     (row_valid),
      .i_row_unsat     (row_unsat),
      .i_row_info      (row_info),
      .i_wr_any        (wr_replay != '0),
      .i_wr_info       (wr_info),
      .i_wr_subset_last(wr_subset_last),
      .i_wr_changed    (wr_changed),
      .i_cand_done     (cand_done),
      .i_cand_iter     (cand_iter),
      .i_cand_found    (cand_found),
      .i_cand          (cand),
      .o_fix_valid     (fix_valid),
      .o_fix_cand      (fix_cand),
      .o_fix_copy      (fix_copy),
      .o_fix_keep      (fix_keep),
      .i_fix_done      (fix_done),
      .o_osd_start     (osd_start),
      .o_sweep_done    (sweep_done),
      .i_osd_done      (osd_done)
  );

  assign o_idle = iter_idle;

  // ===========================================================================
  // Post-processing
  // ===========================================================================
  logic                 [tol_pkg::ROUND_W-1:0] commit_r;
  tol_pkg::osd_result_t                        osd_result;
  tol_pkg::osd_result_t                        osd_result_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      commit_r <= i_commit;
    end
  end

  tol_osd #(
      .NCP  (NCP),
      .N_MAX(N_MAX),
      .M_MAX(M_MAX),
      .W_MAX(W_MAX),
      .G_MAX(G_MAX)
  ) u_osd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_start         (osd_start),
      .i_commit        (commit_r),
      .i_n             (i_cfg.n),
      .i_sweep_done    (sweep_done),
      .o_done          (osd_done),
      .o_result        (osd_result),
      .i_row_valid     (row_valid),
      .i_row_unsat     (row_unsat),
      .i_row_info      (row_info),
      .o_row_rd_en     (osd_row_rd_en),
      .o_row_rd_group  (osd_row_rd_group),
      .o_row_rd_pos    (osd_row_rd_pos),
      .i_row_check     (osd_row_check),
      .i_row_cols      (osd_row_cols),
      .o_cmap_rd_en    (osd_cmap_rd_en),
      .o_cmap_rd_check (osd_cmap_rd_check),
      .i_cmap_group    (osd_cmap_group),
      .i_cmap_pos      (osd_cmap_pos),
      .o_col_rd_en     (col_rd_en),
      .o_col_rd_qubit  (col_rd_qubit),
      .i_col_count     (col_count),
      .i_col_checks    (col_checks),
      .o_post_rd_valid (post_rd_valid),
      .i_post_rd_ready (post_rd_ready),
      .o_post_rd_var   (post_rd_var),
      .i_post_ret_valid(post_ret_valid),
      .i_post_ret_hd   (post_ret_hd),
      .i_post_ret_rel  (post_ret_rel),
      .i_post_ret_word (post_ret_word),
      .o_post_wr_valid (post_wr_valid),
      .i_post_wr_ready (post_wr_ready),
      .o_post_wr_var   (post_wr_var),
      .o_post_wr_word  (post_wr_word),
      .i_post_wr_idle  (post_wr_idle)
  );

  // the result stays 0 in a window without post-processing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || i_start) begin
      osd_result_r <= '0;
    end else if (osd_done) begin
      osd_result_r <= osd_result;
    end
  end

  assign o_osd = osd_result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_cmap_range;
    @(posedge i_clk) disable iff (!i_rst_n) cmap_rd_en |-> (32'(cmap_rd_word) < CMAP_BLOCKS);
  endproperty
  a_cmap_range :
  assert property (p_cmap_range);

  // post-processing owns the tables and the posterior words alone
  logic osd_busy;

  assign osd_busy = osd_row_rd_en || osd_cmap_rd_en || col_rd_en || post_rd_valid || post_wr_valid;

  property p_osd_alone;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      osd_busy |-> pipe_idle && !slot_valid && !i_ld_valid && !i_rd_valid;
  endproperty
  a_osd_alone :
  assert property (p_osd_alone);

  // C_osd counts on the port taking every posterior word when it is offered
  property p_osd_no_wait;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (post_rd_valid || post_wr_valid) |-> (!post_rd_valid || post_rd_ready)
          && (!post_wr_valid || post_wr_ready);
  endproperty
  a_osd_no_wait :
  assert property (p_osd_no_wait);
`endif

endmodule
