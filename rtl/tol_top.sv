// =============================================================================
// tol_top.sv : Toliman-BP decoder top level
// =============================================================================

module tol_top #(
    parameter int unsigned N_MAX     = tol_pkg::N_MAX,
    parameter int unsigned M_MAX     = tol_pkg::M_MAX,
    parameter int unsigned W_MAX     = tol_pkg::W_MAX,
    parameter int unsigned G_MAX     = tol_pkg::G_MAX,
    parameter int unsigned K_MAX     = tol_pkg::K_MAX,
    parameter int unsigned NCP       = tol_pkg::NCP,
    parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_s_tvalid,
    output logic                            o_s_tready,
    input  logic [ tol_pkg::TDATA_IN_W-1:0] i_s_tdata,
    input  logic [    tol_pkg::TUSER_W-1:0] i_s_tuser,
    input  logic                            i_s_tlast,
    output logic                            o_m_tvalid,
    input  logic                            i_m_tready,
    output logic [tol_pkg::TDATA_OUT_W-1:0] o_m_tdata,
    output logic                            o_m_tlast,
    input  logic [tol_pkg::AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                            i_axil_awvalid,
    output logic                            o_axil_awready,
    input  logic [tol_pkg::AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [                     3:0] i_axil_wstrb,
    input  logic                            i_axil_wvalid,
    output logic                            o_axil_wready,
    output logic [                     1:0] o_axil_bresp,
    output logic                            o_axil_bvalid,
    input  logic                            i_axil_bready,
    input  logic [tol_pkg::AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic                            i_axil_arvalid,
    output logic                            o_axil_arready,
    output logic [tol_pkg::AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [                     1:0] o_axil_rresp,
    output logic                            o_axil_rvalid,
    input  logic                            i_axil_rready,
    input  logic [   tol_pkg::AXI_ID_W-1:0] i_axi_awid,
    input  logic [ tol_pkg::AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [                     7:0] i_axi_awlen,
    input  logic [                     2:0] i_axi_awsize,
    input  logic [                     1:0] i_axi_awburst,
    input  logic                            i_axi_awvalid,
    output logic                            o_axi_awready,
    input  logic [ tol_pkg::AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [                     7:0] i_axi_wstrb,
    input  logic                            i_axi_wlast,
    input  logic                            i_axi_wvalid,
    output logic                            o_axi_wready,
    output logic [   tol_pkg::AXI_ID_W-1:0] o_axi_bid,
    output logic [                     1:0] o_axi_bresp,
    output logic                            o_axi_bvalid,
    input  logic                            i_axi_bready,
    input  logic [   tol_pkg::AXI_ID_W-1:0] i_axi_arid,
    input  logic [ tol_pkg::AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [                     7:0] i_axi_arlen,
    input  logic [                     2:0] i_axi_arsize,
    input  logic [                     1:0] i_axi_arburst,
    input  logic                            i_axi_arvalid,
    output logic                            o_axi_arready,
    output logic [   tol_pkg::AXI_ID_W-1:0] o_axi_rid,
    output logic [ tol_pkg::AXI_DATA_W-1:0] o_axi_rdata,
    output logic [                     1:0] o_axi_rresp,
    output logic                            o_axi_rlast,
    output logic                            o_axi_rvalid,
    input  logic                            i_axi_rready,
    output logic                            o_irq
);

  import tol_pkg::*;

  localparam int unsigned ENGINE_LANES = 2 * NCP;

  // ===========================================================================
  // Cycle counter
  // ===========================================================================
  logic [CYCLE_W-1:0] cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // ===========================================================================
  // Nets between the units
  // ===========================================================================
  // registers and swap
  logic                                 run;
  dec_cfg_t                             cfg;
  dec_cfg_t                             staged_cfg;
  logic                                 active_copy;
  logic         [             3:0]      gap;
  logic         [             3:0]      confirm;
  logic         [            15:0]      idle;
  logic         [            15:0]      rate_interval;
  logic         [             3:0]      rate_burst;
  logic                                 drain_req;
  logic                                 swap_pending;
  logic                                 swap_grant;
  logic                                 swap_done;
  logic                                 noise_swap;
  logic                                 noise_pending;
  logic                                 noise_swap_done;
  logic         [     GROUP_W-1:0]      shadow_g_x;
  logic         [     GROUP_W-1:0]      shadow_g_z;
  logic                                 shadow_ok_x;
  logic                                 shadow_ok_z;
  logic         [             9:0]      shadow_slots_x;
  logic         [             9:0]      shadow_slots_z;
  logic         [            15:0]      iter_len_x;
  logic         [            15:0]      iter_len_z;
  logic         [   FAULT_NUM-1:0][4:0] fault_inc;
  logic         [             2:0]      clamp_inc;
  logic                                 rounds_inc;

  // table bus
  tab_req_t                             tab;
  logic                                 tab_noise_valid;
  logic                                 tab_noise_ready;
  logic                                 tab_noise_rvalid;
  logic         [  AXI_DATA_W-1:0]      tab_noise_rdata;
  logic                                 tab_x_valid;
  logic                                 tab_x_ready;
  logic                                 tab_x_rvalid;
  logic         [  AXI_DATA_W-1:0]      tab_x_rdata;
  logic                                 tab_z_valid;
  logic                                 tab_z_ready;
  logic                                 tab_z_rvalid;
  logic         [  AXI_DATA_W-1:0]      tab_z_rdata;
  logic                                 tab_mask_valid;
  logic                                 tab_mask_ready;
  logic                                 tab_mask_rvalid;
  logic         [  AXI_DATA_W-1:0]      tab_mask_rdata;

  // front end
  logic                                 ingest_item_valid;
  ing_item_t                            ingest_item;
  logic                                 llr_item_valid;
  llr_item_t                            llr_item;
  logic         [       SEQ_W-1:0]      ring_head;
  logic         [             4:0]      ring_level;
  logic         [             4:0]      backlog;
  logic                                 busy;
  logic                                 drain_pending;
  logic                                 drain_done;

  // window to engines
  logic                                 ldx_valid;
  logic                                 ldx_ready;
  logic                                 ldx_meas;
  logic         [     ROUND_W-1:0]      ldx_round;
  logic         [     QUBIT_W-1:0]      ldx_base;
  llr_t         [ENGINE_LANES-1:0]      ldx_prior;
  logic         [ENGINE_LANES-1:0]      ldx_det;
  logic         [ENGINE_LANES-1:0]      ldx_lane;
  logic                                 ldz_valid;
  logic                                 ldz_ready;
  logic                                 ldz_meas;
  logic         [     ROUND_W-1:0]      ldz_round;
  logic         [     QUBIT_W-1:0]      ldz_base;
  llr_t         [ENGINE_LANES-1:0]      ldz_prior;
  logic         [ENGINE_LANES-1:0]      ldz_det;
  logic         [ENGINE_LANES-1:0]      ldz_lane;
  logic                                 start;
  logic         [     ROUND_W-1:0]      length;
  logic         [     ROUND_W-1:0]      commit_rounds;
  logic         [     CYCLE_W-1:0]      deadline;
  logic         [     CYCLE_W-1:0]      queue_limit;
  logic                                 done_x;
  logic                                 done_z;
  logic                                 converged_x;
  logic                                 converged_z;
  logic                                 budget_limited_x;
  logic                                 budget_limited_z;
  logic         [      ITER_W-1:0]      iterations_x;
  logic         [      ITER_W-1:0]      iterations_z;
  logic         [   RESTART_W-1:0]      restarts_x;
  logic         [   RESTART_W-1:0]      restarts_z;
  osd_result_t                          osd_x;
  osd_result_t                          osd_z;
  logic                                 rdx_valid;
  logic                                 rdx_ready;
  logic                                 rdx_meas;
  logic         [     ROUND_W-1:0]      rdx_round;
  logic         [     QUBIT_W-1:0]      rdx_base;
  logic                                 rdx_answer_valid;
  logic         [ENGINE_LANES-1:0]      rdx_bits;
  logic                                 rdz_valid;
  logic                                 rdz_ready;
  logic                                 rdz_meas;
  logic         [     ROUND_W-1:0]      rdz_round;
  logic         [     QUBIT_W-1:0]      rdz_base;
  logic                                 rdz_answer_valid;
  logic         [ENGINE_LANES-1:0]      rdz_bits;
  logic                                 release_engines;

  // window to commit and results
  logic                                 hdr_valid;
  logic                                 hdr_ready;
  commit_hdr_t                          hdr;
  logic                                 word_valid;
  commit_word_t                         word;
  logic                                 latency_valid;
  logic         [     CYCLE_W-1:0]      latency;
  logic                                 record_done;
  logic                                 unconverged;
  logic                                 osd_corrected;
  logic                                 osd_failed;
  logic                                 mask_busy;

  // Outputs that no unit takes yet, because tol_window has no input for the
  // engines' idle state or for the record stamp.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 idle_x;
  logic                                 idle_z;
  logic         [     CYCLE_W-1:0]      record_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Registers, table port and swap
  // ===========================================================================
  tol_csr #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .K_MAX    (K_MAX),
      .NCP      (NCP),
      .MSG_WORDS(MSG_WORDS)
  ) u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .o_axil_bresp      (o_axil_bresp),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .i_axi_awid        (i_axi_awid),
      .i_axi_awaddr      (i_axi_awaddr),
      .i_axi_awlen       (i_axi_awlen),
      .i_axi_awsize      (i_axi_awsize),
      .i_axi_awburst     (i_axi_awburst),
      .i_axi_awvalid     (i_axi_awvalid),
      .o_axi_awready     (o_axi_awready),
      .i_axi_wdata       (i_axi_wdata),
      .i_axi_wstrb       (i_axi_wstrb),
      .i_axi_wlast       (i_axi_wlast),
      .i_axi_wvalid      (i_axi_wvalid),
      .o_axi_wready      (o_axi_wready),
      .o_axi_bid         (o_axi_bid),
      .o_axi_bresp       (o_axi_bresp),
      .o_axi_bvalid      (o_axi_bvalid),
      .i_axi_bready      (i_axi_bready),
      .i_axi_arid        (i_axi_arid),
      .i_axi_araddr      (i_axi_araddr),
      .i_axi_arlen       (i_axi_arlen),
      .i_axi_arsize      (i_axi_arsize),
      .i_axi_arburst     (i_axi_arburst),
      .i_axi_arvalid     (i_axi_arvalid),
      .o_axi_arready     (o_axi_arready),
      .o_axi_rid         (o_axi_rid),
      .o_axi_rdata       (o_axi_rdata),
      .o_axi_rresp       (o_axi_rresp),
      .o_axi_rlast       (o_axi_rlast),
      .o_axi_rvalid      (o_axi_rvalid),
      .i_axi_rready      (i_axi_rready),
      .o_irq             (o_irq),
      .o_run             (run),
      .o_cfg             (cfg),
      .o_staged_cfg      (staged_cfg),
      .o_active_copy     (active_copy),
      .o_gap             (gap),
      .o_confirm         (confirm),
      .o_idle            (idle),
      .o_rate_interval   (rate_interval),
      .o_rate_burst      (rate_burst),
      .o_drain_req       (drain_req),
      .i_drain_pending   (drain_pending),
      .i_drain_done      (drain_done),
      .i_busy            (busy),
      .i_ring_level      (ring_level),
      .i_backlog         (backlog),
      .o_swap_pending    (swap_pending),
      .i_swap_grant      (swap_grant),
      .o_swap_done       (swap_done),
      .o_noise_swap      (noise_swap),
      .i_noise_pending   (noise_pending),
      .i_noise_swap_done (noise_swap_done),
      .i_mask_busy       (mask_busy),
      .o_shadow_g_x      (shadow_g_x),
      .o_shadow_g_z      (shadow_g_z),
      .i_shadow_ok_x     (shadow_ok_x),
      .i_shadow_ok_z     (shadow_ok_z),
      .i_shadow_slots_x  (shadow_slots_x),
      .i_shadow_slots_z  (shadow_slots_z),
      .i_iter_len_x      (iter_len_x),
      .i_iter_len_z      (iter_len_z),
      .i_fault_inc       (fault_inc),
      .i_clamp_inc       (clamp_inc),
      .i_rounds_inc      (rounds_inc),
      .i_record_done     (record_done),
      .i_unconverged     (unconverged),
      .i_osd_corrected   (osd_corrected),
      .i_osd_failed      (osd_failed),
      .i_latency_valid   (latency_valid),
      .i_latency         (latency),
      .o_tab             (tab),
      .o_tab_noise_valid (tab_noise_valid),
      .i_tab_noise_ready (tab_noise_ready),
      .i_tab_noise_rvalid(tab_noise_rvalid),
      .i_tab_noise_rdata (tab_noise_rdata),
      .o_tab_x_valid     (tab_x_valid),
      .i_tab_x_ready     (tab_x_ready),
      .i_tab_x_rvalid    (tab_x_rvalid),
      .i_tab_x_rdata     (tab_x_rdata),
      .o_tab_z_valid     (tab_z_valid),
      .i_tab_z_ready     (tab_z_ready),
      .i_tab_z_rvalid    (tab_z_rvalid),
      .i_tab_z_rdata     (tab_z_rdata),
      .o_tab_mask_valid  (tab_mask_valid),
      .i_tab_mask_ready  (tab_mask_ready),
      .i_tab_mask_rvalid (tab_mask_rvalid),
      .i_tab_mask_rdata  (tab_mask_rdata)
  );

  // ===========================================================================
  // Front end
  // ===========================================================================
  tol_ingest #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX)
  ) u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_tvalid       (i_s_tvalid),
      .i_s_tdata        (i_s_tdata),
      .i_s_tuser        (i_s_tuser),
      .i_s_tlast        (i_s_tlast),
      .o_s_tready       (o_s_tready),
      .i_run            (run),
      .i_gap            (gap),
      .i_confirm        (confirm),
      .i_idle           (idle),
      .i_rate_interval  (rate_interval),
      .i_rate_burst     (rate_burst),
      .i_n              (cfg.n),
      .i_m_x            (cfg.m_x),
      .i_m_z            (cfg.m_z),
      .i_drain_req      (drain_req),
      .i_noise_swap     (noise_swap),
      .o_noise_pending  (noise_pending),
      .o_noise_swap_done(noise_swap_done),
      .i_ring_head      (ring_head),
      .i_cycle          (cycle_r),
      .o_item_valid     (ingest_item_valid),
      .o_item           (ingest_item),
      .o_fault_inc      (fault_inc),
      .o_rounds_inc     (rounds_inc)
  );

  tol_gkp_llr #(
      .SAMPLES_MAX(N_MAX + M_MAX)
  ) u_gkp_llr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_item_valid(ingest_item_valid),
      .i_item      (ingest_item),
      .o_item_valid(llr_item_valid),
      .o_item      (llr_item),
      .i_tab_valid (tab_noise_valid),
      .i_tab       (tab),
      .o_tab_ready (tab_noise_ready),
      .o_tab_rvalid(tab_noise_rvalid),
      .o_tab_rdata (tab_noise_rdata),
      .o_clamp_inc (clamp_inc)
  );

  tol_window #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX),
      .W_MAX(W_MAX),
      .NLANE(ENGINE_LANES)
  ) u_window (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_item_valid      (llr_item_valid),
      .i_item            (llr_item),
      .i_run             (run),
      .i_cfg             (cfg),
      .i_staged_cfg      (staged_cfg),
      .i_cycle           (cycle_r),
      .o_ring_head       (ring_head),
      .o_ring_level      (ring_level),
      .o_backlog         (backlog),
      .o_busy            (busy),
      .o_drain_pending   (drain_pending),
      .o_drain_done      (drain_done),
      .i_record_done     (record_done),
      .i_swap_pending    (swap_pending),
      .o_swap_grant      (swap_grant),
      .i_swap_done       (swap_done),
      .o_ldx_valid       (ldx_valid),
      .i_ldx_ready       (ldx_ready),
      .o_ldx_meas        (ldx_meas),
      .o_ldx_round       (ldx_round),
      .o_ldx_base        (ldx_base),
      .o_ldx_prior       (ldx_prior),
      .o_ldx_det         (ldx_det),
      .o_ldx_lane        (ldx_lane),
      .o_ldz_valid       (ldz_valid),
      .i_ldz_ready       (ldz_ready),
      .o_ldz_meas        (ldz_meas),
      .o_ldz_round       (ldz_round),
      .o_ldz_base        (ldz_base),
      .o_ldz_prior       (ldz_prior),
      .o_ldz_det         (ldz_det),
      .o_ldz_lane        (ldz_lane),
      .o_start           (start),
      .o_length          (length),
      .o_commit          (commit_rounds),
      .o_deadline        (deadline),
      .o_queue_limit     (queue_limit),
      .i_done_x          (done_x),
      .i_done_z          (done_z),
      .i_converged_x     (converged_x),
      .i_converged_z     (converged_z),
      .i_budget_limited_x(budget_limited_x),
      .i_budget_limited_z(budget_limited_z),
      .i_iterations_x    (iterations_x),
      .i_iterations_z    (iterations_z),
      .i_restarts_x      (restarts_x),
      .i_restarts_z      (restarts_z),
      .i_osd_x           (osd_x),
      .i_osd_z           (osd_z),
      .o_rdx_valid       (rdx_valid),
      .i_rdx_ready       (rdx_ready),
      .o_rdx_meas        (rdx_meas),
      .o_rdx_round       (rdx_round),
      .o_rdx_base        (rdx_base),
      .i_rdx_valid       (rdx_answer_valid),
      .i_rdx_bits        (rdx_bits),
      .o_rdz_valid       (rdz_valid),
      .i_rdz_ready       (rdz_ready),
      .o_rdz_meas        (rdz_meas),
      .o_rdz_round       (rdz_round),
      .o_rdz_base        (rdz_base),
      .i_rdz_valid       (rdz_answer_valid),
      .i_rdz_bits        (rdz_bits),
      .o_release         (release_engines),
      .o_hdr_valid       (hdr_valid),
      .i_hdr_ready       (hdr_ready),
      .o_hdr             (hdr),
      .o_word_valid      (word_valid),
      .o_word            (word)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================
  tol_bp_engine #(
      .TYPE     (0),
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .NCP      (NCP),
      .MSG_WORDS(MSG_WORDS)
  ) u_engine_x (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run),
      .i_cycle         (cycle_r),
      .i_cfg           (cfg),
      .i_active_copy   (active_copy),
      .i_tab_valid     (tab_x_valid),
      .i_tab           (tab),
      .o_tab_ready     (tab_x_ready),
      .o_tab_rvalid    (tab_x_rvalid),
      .o_tab_rdata     (tab_x_rdata),
      .i_shadow_g      (shadow_g_x),
      .o_shadow_ok     (shadow_ok_x),
      .o_shadow_slots  (shadow_slots_x),
      .i_ld_valid      (ldx_valid),
      .o_ld_ready      (ldx_ready),
      .i_ld_meas       (ldx_meas),
      .i_ld_round      (ldx_round),
      .i_ld_base       (ldx_base),
      .i_ld_prior      (ldx_prior),
      .i_ld_det        (ldx_det),
      .i_ld_lane       (ldx_lane),
      .o_idle          (idle_x),
      .i_start         (start),
      .i_length        (length),
      .i_commit        (commit_rounds),
      .i_deadline      (deadline),
      .i_queue_limit   (queue_limit),
      .i_backlog       (backlog),
      .o_done          (done_x),
      .o_osd           (osd_x),
      .o_converged     (converged_x),
      .o_budget_limited(budget_limited_x),
      .o_iterations    (iterations_x),
      .o_restarts      (restarts_x),
      .i_rd_valid      (rdx_valid),
      .o_rd_ready      (rdx_ready),
      .i_rd_meas       (rdx_meas),
      .i_rd_round      (rdx_round),
      .i_rd_base       (rdx_base),
      .o_rd_valid      (rdx_answer_valid),
      .o_rd_bits       (rdx_bits),
      .i_release       (release_engines),
      .o_iter_len      (iter_len_x)
  );

  tol_bp_engine #(
      .TYPE     (1),
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .NCP      (NCP),
      .MSG_WORDS(MSG_WORDS)
  ) u_engine_z (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run),
      .i_cycle         (cycle_r),
      .i_cfg           (cfg),
      .i_active_copy   (active_copy),
      .i_tab_valid     (tab_z_valid),
      .i_tab           (tab),
      .o_tab_ready     (tab_z_ready),
      .o_tab_rvalid    (tab_z_rvalid),
      .o_tab_rdata     (tab_z_rdata),
      .i_shadow_g      (shadow_g_z),
      .o_shadow_ok     (shadow_ok_z),
      .o_shadow_slots  (shadow_slots_z),
      .i_ld_valid      (ldz_valid),
      .o_ld_ready      (ldz_ready),
      .i_ld_meas       (ldz_meas),
      .i_ld_round      (ldz_round),
      .i_ld_base       (ldz_base),
      .i_ld_prior      (ldz_prior),
      .i_ld_det        (ldz_det),
      .i_ld_lane       (ldz_lane),
      .o_idle          (idle_z),
      .i_start         (start),
      .i_length        (length),
      .i_commit        (commit_rounds),
      .i_deadline      (deadline),
      .i_queue_limit   (queue_limit),
      .i_backlog       (backlog),
      .o_done          (done_z),
      .o_osd           (osd_z),
      .o_converged     (converged_z),
      .o_budget_limited(budget_limited_z),
      .o_iterations    (iterations_z),
      .o_restarts      (restarts_z),
      .i_rd_valid      (rdz_valid),
      .o_rd_ready      (rdz_ready),
      .i_rd_meas       (rdz_meas),
      .i_rd_round      (rdz_round),
      .i_rd_base       (rdz_base),
      .o_rd_valid      (rdz_answer_valid),
      .o_rd_bits       (rdz_bits),
      .i_release       (release_engines),
      .o_iter_len      (iter_len_z)
  );

  // ===========================================================================
  // Commit and output
  // ===========================================================================
  tol_commit #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX),
      .K_MAX(K_MAX)
  ) u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run),
      .i_cycle        (cycle_r),
      .i_cfg          (cfg),
      .i_active_copy  (active_copy),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr          (hdr),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .i_tab_valid    (tab_mask_valid),
      .i_tab          (tab),
      .o_tab_ready    (tab_mask_ready),
      .o_tab_rvalid   (tab_mask_rvalid),
      .o_tab_rdata    (tab_mask_rdata),
      .o_m_tvalid     (o_m_tvalid),
      .i_m_tready     (i_m_tready),
      .o_m_tdata      (o_m_tdata),
      .o_m_tlast      (o_m_tlast),
      .o_latency_valid(latency_valid),
      .o_latency      (latency),
      .o_record_done  (record_done),
      .o_unconverged  (unconverged),
      .o_osd_corrected(osd_corrected),
      .o_osd_failed   (osd_failed),
      .o_record_stamp (record_stamp),
      .o_mask_busy    (mask_busy)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !(o_s_tready || o_m_tvalid || o_axil_awready || o_axil_wready
        || o_axil_arready || o_axil_bvalid || o_axil_rvalid || o_axi_awready || o_axi_wready
        || o_axi_arready || o_axi_bvalid || o_axi_rvalid || o_irq);
  endproperty
  property p_tready_out_of_reset;
    @(posedge i_clk) i_rst_n |-> o_s_tready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);
  a_tready_out_of_reset :
  assert property (p_tready_out_of_reset);
`endif

endmodule
