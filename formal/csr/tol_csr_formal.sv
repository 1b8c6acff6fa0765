// =============================================================================
// tol_csr_formal.sv : proof harness of the table swap point
// =============================================================================

module tol_csr_formal #(
    parameter int unsigned N_MAX     = 8,
    parameter int unsigned M_MAX     = 8,
    parameter int unsigned W_MAX     = 3,
    parameter int unsigned G_MAX     = 4,
    parameter int unsigned K_MAX     = 4,
    parameter int unsigned NCP       = 1,
    parameter int unsigned MSG_WORDS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [tol_pkg::AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic i_axil_awvalid,
    input logic [tol_pkg::AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [3:0] i_axil_wstrb,
    input logic i_axil_wvalid,
    input logic i_axil_bready,
    input logic [tol_pkg::AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic i_axil_arvalid,
    input logic i_axil_rready,
    input logic [tol_pkg::AXI_ID_W-1:0] i_axi_awid,
    input logic [tol_pkg::AXI_ADDR_W-1:0] i_axi_awaddr,
    input logic [7:0] i_axi_awlen,
    input logic [2:0] i_axi_awsize,
    input logic [1:0] i_axi_awburst,
    input logic i_axi_awvalid,
    input logic [tol_pkg::AXI_DATA_W-1:0] i_axi_wdata,
    input logic [7:0] i_axi_wstrb,
    input logic i_axi_wlast,
    input logic i_axi_wvalid,
    input logic i_axi_bready,
    input logic [tol_pkg::AXI_ID_W-1:0] i_axi_arid,
    input logic [tol_pkg::AXI_ADDR_W-1:0] i_axi_araddr,
    input logic [7:0] i_axi_arlen,
    input logic [2:0] i_axi_arsize,
    input logic [1:0] i_axi_arburst,
    input logic i_axi_arvalid,
    input logic i_axi_rready,
    input logic i_drain_pending,
    input logic i_drain_done,
    input logic i_busy,
    input logic [4:0] i_ring_level,
    input logic [4:0] i_backlog,
    input logic i_swap_grant,
    input logic i_noise_pending,
    input logic i_noise_swap_done,
    input logic i_mask_busy,
    input logic i_shadow_ok_x,
    input logic i_shadow_ok_z,
    input logic [9:0] i_shadow_slots_x,
    input logic [9:0] i_shadow_slots_z,
    input logic [15:0] i_iter_len_x,
    input logic [15:0] i_iter_len_z,
    input logic [tol_pkg::FAULT_NUM-1:0][4:0] i_fault_inc,
    input logic [2:0] i_clamp_inc,
    input logic i_rounds_inc,
    input logic i_record_done,
    input logic i_unconverged,
    input logic i_osd_corrected,
    input logic i_osd_failed,
    input logic i_latency_valid,
    input logic [31:0] i_latency,
    input logic i_tab_noise_ready,
    input logic i_tab_noise_rvalid,
    input logic [tol_pkg::AXI_DATA_W-1:0] i_tab_noise_rdata,
    input logic i_tab_x_ready,
    input logic i_tab_x_rvalid,
    input logic [tol_pkg::AXI_DATA_W-1:0] i_tab_x_rdata,
    input logic i_tab_z_ready,
    input logic i_tab_z_rvalid,
    input logic [tol_pkg::AXI_DATA_W-1:0] i_tab_z_rdata,
    input logic i_tab_mask_ready,
    input logic i_tab_mask_rvalid,
    input logic [tol_pkg::AXI_DATA_W-1:0] i_tab_mask_rdata
);

  logic axil_awready;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_arready;
  logic [tol_pkg::AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axi_awready;
  logic axi_wready;
  logic [tol_pkg::AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_arready;
  logic [tol_pkg::AXI_ID_W-1:0] axi_rid;
  logic [tol_pkg::AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic irq;
  logic run;
  tol_pkg::dec_cfg_t cfg;
  logic active_copy;
  logic [3:0] gap;
  logic [3:0] confirm;
  logic [15:0] idle;
  logic [15:0] rate_interval;
  logic [3:0] rate_burst;
  logic drain_req;
  logic swap_pending;
  logic swap_done;
  logic noise_swap;
  logic [tol_pkg::GROUP_W-1:0] shadow_g_x;
  logic [tol_pkg::GROUP_W-1:0] shadow_g_z;
  tol_pkg::tab_req_t tab;
  logic tab_noise_valid;
  logic tab_x_valid;
  logic tab_z_valid;
  logic tab_mask_valid;

  tol_csr #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .K_MAX    (K_MAX),
      .NCP      (NCP),
      .MSG_WORDS(MSG_WORDS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awvalid(i_axil_awvalid),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .i_axil_wvalid(i_axil_wvalid),
      .i_axil_bready(i_axil_bready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arvalid(i_axil_arvalid),
      .i_axil_rready(i_axil_rready),
      .i_axi_awid(i_axi_awid),
      .i_axi_awaddr(i_axi_awaddr),
      .i_axi_awlen(i_axi_awlen),
      .i_axi_awsize(i_axi_awsize),
      .i_axi_awburst(i_axi_awburst),
      .i_axi_awvalid(i_axi_awvalid),
      .i_axi_wdata(i_axi_wdata),
      .i_axi_wstrb(i_axi_wstrb),
      .i_axi_wlast(i_axi_wlast),
      .i_axi_wvalid(i_axi_wvalid),
      .i_axi_bready(i_axi_bready),
      .i_axi_arid(i_axi_arid),
      .i_axi_araddr(i_axi_araddr),
      .i_axi_arlen(i_axi_arlen),
      .i_axi_arsize(i_axi_arsize),
      .i_axi_arburst(i_axi_arburst),
      .i_axi_arvalid(i_axi_arvalid),
      .i_axi_rready(i_axi_rready),
      .i_drain_pending(i_drain_pending),
      .i_drain_done(i_drain_done),
      .i_busy(i_busy),
      .i_ring_level(i_ring_level),
      .i_backlog(i_backlog),
      .i_swap_grant(i_swap_grant),
      .i_noise_pending(i_noise_pending),
      .i_noise_swap_done(i_noise_swap_done),
      .i_mask_busy(i_mask_busy),
      .i_shadow_ok_x(i_shadow_ok_x),
      .i_shadow_ok_z(i_shadow_ok_z),
      .i_shadow_slots_x(i_shadow_slots_x),
      .i_shadow_slots_z(i_shadow_slots_z),
      .i_iter_len_x(i_iter_len_x),
      .i_iter_len_z(i_iter_len_z),
      .i_fault_inc(i_fault_inc),
      .i_clamp_inc(i_clamp_inc),
      .i_rounds_inc(i_rounds_inc),
      .i_record_done(i_record_done),
      .i_unconverged(i_unconverged),
      .i_osd_corrected(i_osd_corrected),
      .i_osd_failed(i_osd_failed),
      .i_latency_valid(i_latency_valid),
      .i_latency(i_latency),
      .i_tab_noise_ready(i_tab_noise_ready),
      .i_tab_noise_rvalid(i_tab_noise_rvalid),
      .i_tab_noise_rdata(i_tab_noise_rdata),
      .i_tab_x_ready(i_tab_x_ready),
      .i_tab_x_rvalid(i_tab_x_rvalid),
      .i_tab_x_rdata(i_tab_x_rdata),
      .i_tab_z_ready(i_tab_z_ready),
      .i_tab_z_rvalid(i_tab_z_rvalid),
      .i_tab_z_rdata(i_tab_z_rdata),
      .i_tab_mask_ready(i_tab_mask_ready),
      .i_tab_mask_rvalid(i_tab_mask_rvalid),
      .i_tab_mask_rdata(i_tab_mask_rdata),
      .o_axil_awready(axil_awready),
      .o_axil_wready(axil_wready),
      .o_axil_bresp(axil_bresp),
      .o_axil_bvalid(axil_bvalid),
      .o_axil_arready(axil_arready),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_axil_rvalid(axil_rvalid),
      .o_axi_awready(axi_awready),
      .o_axi_wready(axi_wready),
      .o_axi_bid(axi_bid),
      .o_axi_bresp(axi_bresp),
      .o_axi_bvalid(axi_bvalid),
      .o_axi_arready(axi_arready),
      .o_axi_rid(axi_rid),
      .o_axi_rdata(axi_rdata),
      .o_axi_rresp(axi_rresp),
      .o_axi_rlast(axi_rlast),
      .o_axi_rvalid(axi_rvalid),
      .o_irq(irq),
      .o_run(run),
      .o_cfg(cfg),
      .o_active_copy(active_copy),
      .o_gap(gap),
      .o_confirm(confirm),
      .o_idle(idle),
      .o_rate_interval(rate_interval),
      .o_rate_burst(rate_burst),
      .o_drain_req(drain_req),
      .o_swap_pending(swap_pending),
      .o_swap_done(swap_done),
      .o_noise_swap(noise_swap),
      .o_shadow_g_x(shadow_g_x),
      .o_shadow_g_z(shadow_g_z),
      .o_tab(tab),
      .o_tab_noise_valid(tab_noise_valid),
      .o_tab_x_valid(tab_x_valid),
      .o_tab_z_valid(tab_z_valid),
      .o_tab_mask_valid(tab_mask_valid)
  );

  // ===========================================================================
  // Window side: the guarantee proven at the tol_window cut
  // ===========================================================================
  // The grant rises only while a swap is pending and, once raised, is held
  // until o_swap_done. Every other input is free.
  logic              init_r = 1'b1;
  logic              grant_r;
  logic              live_r;
  logic              copy_r;
  tol_pkg::dec_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    grant_r <= i_rst_n && i_swap_grant;
    live_r  <= i_rst_n;
    copy_r  <= active_copy;
    cfg_r   <= cfg;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_swap_grant && !grant_r) begin
      assume (swap_pending);
    end
    if (grant_r && !swap_done) begin
      assume (i_swap_grant);
    end
  end

  // ===========================================================================
  // Table bus
  // ===========================================================================
  // A request that its owner has not taken stays on the bus unchanged, with
  // swaps performed and beats answered meanwhile.
  logic              [3:0] offer_valid;
  logic              [3:0] offer_ready;
  logic              [3:0] waiting_r;
  tol_pkg::tab_req_t       tab_r;

  assign offer_valid = {tab_mask_valid, tab_z_valid, tab_x_valid, tab_noise_valid};
  assign offer_ready = {i_tab_mask_ready, i_tab_z_ready, i_tab_x_ready, i_tab_noise_ready};

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n ? (offer_valid & ~offer_ready) : '0;
    tab_r     <= tab;
  end

  // ===========================================================================
  // Swap point
  // ===========================================================================
  // The active copy and the latched configuration change only in the cycle
  // of o_swap_done, and o_swap_done comes only while the grant is held.
  always_comb begin
    if (i_rst_n && live_r && !init_r) begin
`ifdef CHECK_SWAP
      if ((active_copy != copy_r) || (cfg != cfg_r)) begin
        a_change_at_done : assert (swap_done);
      end
      if (swap_done) begin
        a_done_granted : assert (grant_r);
      end
`endif
`ifdef CHECK_BUS_HOLD
      if (waiting_r != '0) begin
        a_request_held : assert (((offer_valid & waiting_r) == waiting_r) && (tab == tab_r));
      end
`endif
`ifdef COVER_SWAP
      c_swap : cover (active_copy != copy_r);
`endif
    end
  end

endmodule
