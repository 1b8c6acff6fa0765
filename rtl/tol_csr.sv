// =============================================================================
// tol_csr.sv : registers, counters, interrupt and table swap
// =============================================================================

module tol_csr #(
    parameter int unsigned N_MAX     = tol_pkg::N_MAX,
    parameter int unsigned M_MAX     = tol_pkg::M_MAX,
    parameter int unsigned W_MAX     = tol_pkg::W_MAX,
    parameter int unsigned G_MAX     = tol_pkg::G_MAX,
    parameter int unsigned K_MAX     = tol_pkg::K_MAX,
    parameter int unsigned NCP       = tol_pkg::NCP,
    parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic              [tol_pkg::AXIL_ADDR_W-1:0]      i_axil_awaddr,
    input  logic                                              i_axil_awvalid,
    output logic                                              o_axil_awready,
    input  logic              [tol_pkg::AXIL_DATA_W-1:0]      i_axil_wdata,
    input  logic              [                     3:0]      i_axil_wstrb,
    input  logic                                              i_axil_wvalid,
    output logic                                              o_axil_wready,
    output logic              [                     1:0]      o_axil_bresp,
    output logic                                              o_axil_bvalid,
    input  logic                                              i_axil_bready,
    input  logic              [tol_pkg::AXIL_ADDR_W-1:0]      i_axil_araddr,
    input  logic                                              i_axil_arvalid,
    output logic                                              o_axil_arready,
    output logic              [tol_pkg::AXIL_DATA_W-1:0]      o_axil_rdata,
    output logic              [                     1:0]      o_axil_rresp,
    output logic                                              o_axil_rvalid,
    input  logic                                              i_axil_rready,
    input  logic              [   tol_pkg::AXI_ID_W-1:0]      i_axi_awid,
    input  logic              [ tol_pkg::AXI_ADDR_W-1:0]      i_axi_awaddr,
    input  logic              [                     7:0]      i_axi_awlen,
    input  logic              [                     2:0]      i_axi_awsize,
    input  logic              [                     1:0]      i_axi_awburst,
    input  logic                                              i_axi_awvalid,
    output logic                                              o_axi_awready,
    input  logic              [ tol_pkg::AXI_DATA_W-1:0]      i_axi_wdata,
    input  logic              [                     7:0]      i_axi_wstrb,
    input  logic                                              i_axi_wlast,
    input  logic                                              i_axi_wvalid,
    output logic                                              o_axi_wready,
    output logic              [   tol_pkg::AXI_ID_W-1:0]      o_axi_bid,
    output logic              [                     1:0]      o_axi_bresp,
    output logic                                              o_axi_bvalid,
    input  logic                                              i_axi_bready,
    input  logic              [   tol_pkg::AXI_ID_W-1:0]      i_axi_arid,
    input  logic              [ tol_pkg::AXI_ADDR_W-1:0]      i_axi_araddr,
    input  logic              [                     7:0]      i_axi_arlen,
    input  logic              [                     2:0]      i_axi_arsize,
    input  logic              [                     1:0]      i_axi_arburst,
    input  logic                                              i_axi_arvalid,
    output logic                                              o_axi_arready,
    output logic              [   tol_pkg::AXI_ID_W-1:0]      o_axi_rid,
    output logic              [ tol_pkg::AXI_DATA_W-1:0]      o_axi_rdata,
    output logic              [                     1:0]      o_axi_rresp,
    output logic                                              o_axi_rlast,
    output logic                                              o_axi_rvalid,
    input  logic                                              i_axi_rready,
    output logic                                              o_irq,
    output logic                                              o_run,
    output tol_pkg::dec_cfg_t                                 o_cfg,
    output tol_pkg::dec_cfg_t                                 o_staged_cfg,
    output logic                                              o_active_copy,
    output logic              [                     3:0]      o_gap,
    output logic              [                     3:0]      o_confirm,
    output logic              [                    15:0]      o_idle,
    output logic              [                    15:0]      o_rate_interval,
    output logic              [                     3:0]      o_rate_burst,
    output logic                                              o_drain_req,
    input  logic                                              i_drain_pending,
    input  logic                                              i_drain_done,
    input  logic                                              i_busy,
    input  logic              [                     4:0]      i_ring_level,
    input  logic              [                     4:0]      i_backlog,
    output logic                                              o_swap_pending,
    input  logic                                              i_swap_grant,
    output logic                                              o_swap_done,
    output logic                                              o_noise_swap,
    input  logic                                              i_noise_pending,
    input  logic                                              i_noise_swap_done,
    input  logic                                              i_mask_busy,
    output logic              [    tol_pkg::GROUP_W-1:0]      o_shadow_g_x,
    output logic              [    tol_pkg::GROUP_W-1:0]      o_shadow_g_z,
    input  logic                                              i_shadow_ok_x,
    input  logic                                              i_shadow_ok_z,
    input  logic              [                     9:0]      i_shadow_slots_x,
    input  logic              [                     9:0]      i_shadow_slots_z,
    input  logic              [                    15:0]      i_iter_len_x,
    input  logic              [                    15:0]      i_iter_len_z,
    input  logic              [  tol_pkg::FAULT_NUM-1:0][4:0] i_fault_inc,
    input  logic              [                     2:0]      i_clamp_inc,
    input  logic                                              i_rounds_inc,
    input  logic                                              i_record_done,
    input  logic                                              i_unconverged,
    input  logic                                              i_osd_corrected,
    input  logic                                              i_osd_failed,
    input  logic                                              i_latency_valid,
    input  logic              [                    31:0]      i_latency,
    output tol_pkg::tab_req_t                                 o_tab,
    output logic                                              o_tab_noise_valid,
    input  logic                                              i_tab_noise_ready,
    input  logic                                              i_tab_noise_rvalid,
    input  logic              [ tol_pkg::AXI_DATA_W-1:0]      i_tab_noise_rdata,
    output logic                                              o_tab_x_valid,
    input  logic                                              i_tab_x_ready,
    input  logic                                              i_tab_x_rvalid,
    input  logic              [ tol_pkg::AXI_DATA_W-1:0]      i_tab_x_rdata,
    output logic                                              o_tab_z_valid,
    input  logic                                              i_tab_z_ready,
    input  logic                                              i_tab_z_rvalid,
    input  logic              [ tol_pkg::AXI_DATA_W-1:0]      i_tab_z_rdata,
    output logic                                              o_tab_mask_valid,
    input  logic                                              i_tab_mask_ready,
    input  logic                                              i_tab_mask_rvalid,
    input  logic              [ tol_pkg::AXI_DATA_W-1:0]      i_tab_mask_rdata
);

  import tol_pkg::*;

  // ===========================================================================
  // Sizes, reset values and refusal codes
  // ===========================================================================
  localparam int unsigned COUNT_INC_W = 5;
  localparam int unsigned RING_LIMIT = RING_ROUNDS - 1;

  localparam logic [4:0] ALPHA_RESET = 5'd12;
  localparam logic [7:0] CAP_RESET = 8'd24;
  localparam logic [15:0] BOUND_RESET = 16'd4608;
  localparam logic [15:0] STEP_RESET = 16'd144;
  localparam logic [15:0] TAIL_RESET = 16'd160;
  localparam logic [15:0] COST_ITER_RESET = 16'd144;
  localparam logic [15:0] ZERO_RESET = 16'd256;

  localparam logic [2:0] REFUSE_NONE = 3'd0;
  localparam logic [2:0] REFUSE_CRC = 3'd1;
  localparam logic [2:0] REFUSE_GEOMETRY = 3'd2;
  localparam logic [2:0] REFUSE_CHANGE = 3'd3;
  localparam logic [2:0] REFUSE_COLUMN = 3'd4;

  localparam dec_cfg_t CFG_RESET = '{
      n: '0,
      m_x: '0,
      m_z: '0,
      k_x: '0,
      k_z: '0,
      g_x: '0,
      g_z: '0,
      w: '0,
      c: '0,
      sum_product: 1'b0,
      flooding: 1'b0,
      osd: 1'b0,
      alpha: ALPHA_RESET,
      beta: '0,
      iter_cap: CAP_RESET,
      restarts: '0,
      osc_window: '0,
      latency_bound: BOUND_RESET,
      backlog_step: STEP_RESET,
      iter_cycles: COST_ITER_RESET,
      zero_cost: ZERO_RESET,
      tail_cost: TAIL_RESET
  };

  typedef enum logic [2:0] {
    SWAP_IDLE,
    SWAP_WAIT,
    SWAP_CHECK,
    SWAP_DECIDE,
    SWAP_NOISE
  } swap_state_e;

  // ===========================================================================
  // Register state
  // ===========================================================================
  logic                                ctrl_enable_r;
  logic                                ctrl_flush_r;
  logic        [    IRQ_NUM-1:0]       irq_status;
  logic        [    IRQ_NUM-1:0]       irq_enable_r;
  logic        [           31:0]       crc_expect_r;
  logic        [    QUBIT_W-1:0]       code_n_r;
  logic        [            1:0][ 9:0] code_m_r;
  logic        [            1:0][ 5:0] code_g_r;
  logic        [            1:0][ 6:0] code_k_r;
  logic        [            1:0][ 3:0] code_colw_r;
  logic        [    ROUND_W-1:0]       window_w_r;
  logic        [    ROUND_W-1:0]       window_c_r;
  logic                                algo_osd_r;
  logic        [           31:0]       windows;
  logic        [           31:0]       rounds;
  logic        [           31:0]       latency_max;
  logic        [COUNTER_NUM-1:0][31:0] fault_count;
  logic                                tables_valid_r;
  logic                                swap_refused_r;
  logic        [            2:0]       refusal_r;
  logic                                drain_local_r;
  logic                                active_copy_r;
  dec_cfg_t                            cfg_r;
  dec_cfg_t                            staged_cfg;
  dec_cfg_t                            candidate_cfg_r;
  swap_state_e                         swap_state_r;
  swap_state_e                         swap_state_nxt;
  logic        [            2:0]       check_reason_r;
  logic        [            2:0]       check_reason;
  logic                                swap_done_r;
  logic                                noise_swap_r;
  logic                                drain_req_r;
  logic        [           31:0]       crc_value;
  logic                                crc_clear;
  logic                                write_idle;
  logic                                write_fault;
  logic                                drain_pending;
  logic                                swap_pending;
  // only the enable and flush bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           31:0]       merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                ctrl_drain_write;
  logic                                ctrl_swap_write;
  logic                                ctrl_crc_clear_write;
  logic        [COUNTER_NUM-1:0]       count_clear;
  logic        [    IRQ_NUM-1:0]       irq_clear;
  logic                                latency_clear;

  // The window and the local request clear their drain state one cycle after
  // i_drain_done or after o_run falls, so every view of the pending drain
  // (STATUS, CTRL and a new DRAIN) takes the end from those cycles directly.
  assign drain_pending = (drain_local_r || i_drain_pending) && o_run && !i_drain_done;
  assign swap_pending  = (swap_state_r != SWAP_IDLE);

  // ===========================================================================
  // Register file
  // ===========================================================================
  tol_csr_regs #(
      .CFG_RESET(CFG_RESET)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_axil_awaddr         (i_axil_awaddr),
      .i_axil_awvalid        (i_axil_awvalid),
      .o_axil_awready        (o_axil_awready),
      .i_axil_wdata          (i_axil_wdata),
      .i_axil_wstrb          (i_axil_wstrb),
      .i_axil_wvalid         (i_axil_wvalid),
      .o_axil_wready         (o_axil_wready),
      .o_axil_bresp          (o_axil_bresp),
      .o_axil_bvalid         (o_axil_bvalid),
      .i_axil_bready         (i_axil_bready),
      .i_axil_araddr         (i_axil_araddr),
      .i_axil_arvalid        (i_axil_arvalid),
      .o_axil_arready        (o_axil_arready),
      .o_axil_rdata          (o_axil_rdata),
      .o_axil_rresp          (o_axil_rresp),
      .o_axil_rvalid         (o_axil_rvalid),
      .i_axil_rready         (i_axil_rready),
      .i_busy                (i_busy),
      .i_ring_level          (i_ring_level),
      .i_backlog             (i_backlog),
      .i_noise_pending       (i_noise_pending),
      .i_iter_len_x          (i_iter_len_x),
      .i_iter_len_z          (i_iter_len_z),
      .i_drain_pending       (drain_pending),
      .i_swap_pending        (swap_pending),
      .i_tables_valid        (tables_valid_r),
      .i_swap_refused        (swap_refused_r),
      .i_refusal             (refusal_r),
      .i_irq_status          (irq_status),
      .i_crc                 (crc_value),
      .i_fault_count         (fault_count),
      .i_windows             (windows),
      .i_rounds              (rounds),
      .i_latency_max         (latency_max),
      .o_ctrl_enable         (ctrl_enable_r),
      .o_ctrl_flush          (ctrl_flush_r),
      .o_irq_enable          (irq_enable_r),
      .o_crc_expect          (crc_expect_r),
      .o_code_n              (code_n_r),
      .o_code_m              (code_m_r),
      .o_code_g              (code_g_r),
      .o_code_k              (code_k_r),
      .o_code_colw           (code_colw_r),
      .o_window_w            (window_w_r),
      .o_window_c            (window_c_r),
      .o_algo_osd            (algo_osd_r),
      .o_staged_cfg          (staged_cfg),
      .o_gap                 (o_gap),
      .o_confirm             (o_confirm),
      .o_idle                (o_idle),
      .o_rate_interval       (o_rate_interval),
      .o_rate_burst          (o_rate_burst),
      .o_merged              (merged),
      .o_ctrl_drain_write    (ctrl_drain_write),
      .o_ctrl_swap_write     (ctrl_swap_write),
      .o_ctrl_crc_clear_write(ctrl_crc_clear_write),
      .o_count_clear         (count_clear),
      .o_irq_clear           (irq_clear),
      .o_latency_clear       (latency_clear)
  );

  // ===========================================================================
  // Drain request
  // ===========================================================================
  // The window reports its drain as pending only once the drain point has
  // travelled through the front end, so the request is remembered here until
  // then to ignore a second DRAIN written in between.
  // the stream must run before and after the write that requests the drain
  logic drain_accept;

  assign drain_accept = ctrl_drain_write && o_run && merged[CTRL_ENABLE] && !merged[CTRL_FLUSH]
      && !drain_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_req_r   <= 1'b0;
      drain_local_r <= 1'b0;
    end else begin
      drain_req_r <= drain_accept;
      if (drain_accept) begin
        drain_local_r <= 1'b1;
      end else if (!o_run || i_drain_done) begin
        drain_local_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Swap
  // ===========================================================================
  // The swap is checked one cycle after the grant, on a copy of the staged
  // registers, so a register write during the check cannot split the
  // configuration that was checked from the one that is latched.
  logic        geometry_bad;
  logic        change_bad;
  logic        column_bad;
  logic        crc_bad;
  logic [13:0] slot_words_x;
  logic [13:0] slot_words_z;
  logic        swap_accept;
  logic        swap_refuse;

  assign slot_words_x = 14'(window_w_r) * 14'(i_shadow_slots_x);
  assign slot_words_z = 14'(window_w_r) * 14'(i_shadow_slots_z);

  always_comb begin
    geometry_bad = (code_n_r == '0) || (32'(code_n_r) > N_MAX)
        || (32'(code_m_r[0]) > M_MAX) || (32'(code_m_r[1]) > M_MAX)
        || (32'(code_k_r[0]) > K_MAX) || (32'(code_k_r[1]) > K_MAX)
        || (code_g_r[0] == '0) || (32'(code_g_r[0]) > G_MAX)
        || (code_g_r[1] == '0) || (32'(code_g_r[1]) > G_MAX)
        || (window_w_r < 4'd2) || (32'(window_w_r) > W_MAX)
        || (window_c_r == '0) || (window_c_r >= window_w_r)
        || ((32'(window_w_r) + 32'(window_c_r)) > RING_LIMIT)
        || !i_shadow_ok_x || !i_shadow_ok_z
        || (32'(slot_words_x) > MSG_WORDS) || (32'(slot_words_z) > MSG_WORDS);
    change_bad = tables_valid_r && !ctrl_flush_r
        && ((code_n_r != cfg_r.n) || (staged_cfg.m_x != cfg_r.m_x) || (staged_cfg.m_z != cfg_r.m_z)
        || (code_k_r[0] != cfg_r.k_x) || (code_k_r[1] != cfg_r.k_z));
    column_bad = algo_osd_r && ((32'(code_colw_r[0]) > COL_CHECKS_MAX)
        || (32'(code_colw_r[1]) > COL_CHECKS_MAX));
    crc_bad = (crc_value != crc_expect_r);
    if (crc_bad) begin
      check_reason = REFUSE_CRC;
    end else if (geometry_bad) begin
      check_reason = REFUSE_GEOMETRY;
    end else if (change_bad) begin
      check_reason = REFUSE_CHANGE;
    end else if (column_bad) begin
      check_reason = REFUSE_COLUMN;
    end else begin
      check_reason = REFUSE_NONE;
    end
  end

  assign swap_accept = (swap_state_r == SWAP_DECIDE) && (check_reason_r == REFUSE_NONE);

  // The shadow stays locked until tol_commit has finished reading the masks of
  // the copy that the swap made the shadow, because the host may rewrite that
  // copy as soon as the swap completes.
  logic noise_done_r;
  logic swap_complete;

  assign swap_complete = (swap_state_r == SWAP_NOISE) && (noise_done_r || i_noise_swap_done)
      && !i_mask_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_done_r <= 1'b0;
    end else if (swap_state_r != SWAP_NOISE) begin
      noise_done_r <= 1'b0;
    end else if (i_noise_swap_done) begin
      noise_done_r <= 1'b1;
    end
  end
  assign swap_refuse = (swap_state_r == SWAP_DECIDE) && (check_reason_r != REFUSE_NONE);

  always_comb begin
    swap_state_nxt = swap_state_r;
    case (swap_state_r)
      SWAP_IDLE: begin
        if (ctrl_swap_write) begin
          swap_state_nxt = SWAP_WAIT;
        end
      end
      SWAP_WAIT: begin
        if (i_swap_grant && write_idle) begin
          swap_state_nxt = SWAP_CHECK;
        end
      end
      SWAP_CHECK: swap_state_nxt = SWAP_DECIDE;
      SWAP_DECIDE: swap_state_nxt = swap_accept ? SWAP_NOISE : SWAP_IDLE;
      SWAP_NOISE: begin
        if (swap_complete) begin
          swap_state_nxt = SWAP_IDLE;
        end
      end
      default: swap_state_nxt = SWAP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_state_r    <= SWAP_IDLE;
      check_reason_r  <= REFUSE_NONE;
      candidate_cfg_r <= '0;
      swap_done_r     <= 1'b0;
      noise_swap_r    <= 1'b0;
    end else begin
      swap_state_r <= swap_state_nxt;
      swap_done_r  <= (swap_state_r == SWAP_DECIDE);
      noise_swap_r <= swap_accept;
      if (swap_state_r == SWAP_CHECK) begin
        check_reason_r  <= check_reason;
        candidate_cfg_r <= staged_cfg;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_copy_r  <= 1'b0;
      tables_valid_r <= 1'b0;
      swap_refused_r <= 1'b0;
      refusal_r      <= REFUSE_NONE;
      cfg_r          <= CFG_RESET;
    end else if (swap_accept) begin
      active_copy_r  <= !active_copy_r;
      tables_valid_r <= 1'b1;
      swap_refused_r <= 1'b0;
      cfg_r          <= candidate_cfg_r;
    end else if (swap_refuse) begin
      swap_refused_r <= 1'b1;
      refusal_r      <= check_reason_r;
    end
  end

  assign crc_clear = ctrl_crc_clear_write || (swap_state_r == SWAP_DECIDE);

  // ===========================================================================
  // Table port
  // ===========================================================================
  logic [3:0]                 tab_valid;
  logic [3:0]                 tab_ready;
  logic [3:0]                 tab_rvalid;
  logic [3:0][AXI_DATA_W-1:0] tab_rdata;

  assign tab_ready = {i_tab_mask_ready, i_tab_z_ready, i_tab_x_ready, i_tab_noise_ready};
  assign tab_rvalid = {i_tab_mask_rvalid, i_tab_z_rvalid, i_tab_x_rvalid, i_tab_noise_rvalid};
  assign tab_rdata = {i_tab_mask_rdata, i_tab_z_rdata, i_tab_x_rdata, i_tab_noise_rdata};
  assign o_tab_noise_valid = tab_valid[0];
  assign o_tab_x_valid = tab_valid[1];
  assign o_tab_z_valid = tab_valid[2];
  assign o_tab_mask_valid = tab_valid[3];

  tol_csr_table #(
      .N_MAX     (N_MAX),
      .M_MAX     (M_MAX),
      .W_MAX     (W_MAX),
      .G_MAX     (G_MAX),
      .K_MAX     (K_MAX),
      .NCP       (NCP),
      .TAB_OWNERS(4)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_awid   (i_axi_awid),
      .i_axi_awaddr (i_axi_awaddr),
      .i_axi_awlen  (i_axi_awlen),
      .i_axi_awsize (i_axi_awsize),
      .i_axi_awburst(i_axi_awburst),
      .i_axi_awvalid(i_axi_awvalid),
      .o_axi_awready(o_axi_awready),
      .i_axi_wdata  (i_axi_wdata),
      .i_axi_wstrb  (i_axi_wstrb),
      .i_axi_wlast  (i_axi_wlast),
      .i_axi_wvalid (i_axi_wvalid),
      .o_axi_wready (o_axi_wready),
      .o_axi_bid    (o_axi_bid),
      .o_axi_bresp  (o_axi_bresp),
      .o_axi_bvalid (o_axi_bvalid),
      .i_axi_bready (i_axi_bready),
      .i_axi_arid   (i_axi_arid),
      .i_axi_araddr (i_axi_araddr),
      .i_axi_arlen  (i_axi_arlen),
      .i_axi_arsize (i_axi_arsize),
      .i_axi_arburst(i_axi_arburst),
      .i_axi_arvalid(i_axi_arvalid),
      .o_axi_arready(o_axi_arready),
      .o_axi_rid    (o_axi_rid),
      .o_axi_rdata  (o_axi_rdata),
      .o_axi_rresp  (o_axi_rresp),
      .o_axi_rlast  (o_axi_rlast),
      .o_axi_rvalid (o_axi_rvalid),
      .i_axi_rready (i_axi_rready),
      .i_active_copy(active_copy_r),
      .i_shadow_lock(swap_pending),
      .i_crc_clear  (crc_clear),
      .o_crc        (crc_value),
      .o_write_idle (write_idle),
      .o_write_fault(write_fault),
      .o_tab        (o_tab),
      .o_tab_valid  (tab_valid),
      .i_tab_ready  (tab_ready),
      .i_tab_rvalid (tab_rvalid),
      .i_tab_rdata  (tab_rdata)
  );

  // ===========================================================================
  // Counters and interrupt status
  // ===========================================================================
  // Each class has one source. The stream classes come from tol_ingest, which
  // leaves the other classes of its vector at zero.
  logic [COUNTER_NUM-1:0][COUNT_INC_W-1:0] count_inc;

  always_comb begin
    count_inc = '0;
    count_inc[FAULT_NUM-1:0] = i_fault_inc;
    count_inc[FAULT_CLAMPED] = COUNT_INC_W'(i_clamp_inc);
    count_inc[FAULT_CRC] = COUNT_INC_W'(swap_refuse && (check_reason_r == REFUSE_CRC));
    count_inc[FAULT_SWAP_REFUSE] = COUNT_INC_W'(swap_refuse);
    count_inc[FAULT_UNCONVERGED] = COUNT_INC_W'(i_unconverged);
    count_inc[FAULT_TABLE_WRITE] = COUNT_INC_W'(write_fault);
    count_inc[EVENT_OSD_CORRECTED] = COUNT_INC_W'(i_osd_corrected);
    count_inc[EVENT_OSD_FAILED] = COUNT_INC_W'(i_osd_failed);
  end

  tol_csr_counters #(
      .INC_W(COUNT_INC_W)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_count_inc    (count_inc),
      .i_count_clear  (count_clear),
      .o_count        (fault_count),
      .i_record_done  (i_record_done),
      .i_rounds_inc   (i_rounds_inc),
      .i_latency_valid(i_latency_valid),
      .i_latency      (i_latency),
      .i_latency_clear(latency_clear),
      .o_windows      (windows),
      .o_rounds       (rounds),
      .o_latency_max  (latency_max),
      .i_swap_done    (swap_complete),
      .i_drain_done   (i_drain_done),
      .i_irq_clear    (irq_clear),
      .o_irq_status   (irq_status)
  );

  assign o_irq = i_rst_n && ((irq_status & irq_enable_r) != '0);

  // ===========================================================================
  // Outputs to the units
  // ===========================================================================
  assign o_run = ctrl_enable_r && !ctrl_flush_r && tables_valid_r;
  assign o_cfg = cfg_r;
  assign o_staged_cfg = staged_cfg;
  assign o_active_copy = active_copy_r;
  assign o_drain_req = drain_req_r;
  assign o_swap_pending  = (swap_state_r == SWAP_WAIT) || (swap_state_r == SWAP_CHECK)
      || (swap_state_r == SWAP_DECIDE);
  assign o_swap_done = swap_done_r;
  assign o_noise_swap = noise_swap_r;
  assign o_shadow_g_x = code_g_r[0];
  assign o_shadow_g_z = code_g_r[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // sva_live_r is low in the first cycle after a reset of any length, in
  // which $past still returns a value from before the reset.
  logic     sva_live_r;
  logic     sva_copy_r;
  dec_cfg_t sva_cfg_r;
  logic     sva_changed;

  always_ff @(posedge i_clk) begin
    sva_live_r <= i_rst_n;
    sva_copy_r <= active_copy_r;
    sva_cfg_r  <= cfg_r;
  end

  property p_swap_done_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_swap_done |=> !o_swap_done;
  endproperty
  property p_grant_needs_request;
    @(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) (swap_state_r == SWAP_CHECK) |-> $past(
        i_swap_grant && o_swap_pending
    );
  endproperty
  property p_noise_done_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_noise_swap_done |-> (swap_state_r == SWAP_NOISE);
  endproperty
  property p_copy_flips_on_accept;
    @(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) (active_copy_r != $past(
        active_copy_r
    )) |-> $past(
        swap_accept
    );
  endproperty

  // the active copy and the latched configuration change only at a swap done
  assign sva_changed = sva_live_r && ((active_copy_r != sva_copy_r) || (cfg_r != sva_cfg_r));

  property p_swap_point;
    @(posedge i_clk) disable iff (!i_rst_n) sva_changed |-> o_swap_done;
  endproperty
  a_swap_point :
  assert property (p_swap_point);
  a_swap_done_once :
  assert property (p_swap_done_once);
  a_grant_needs_request :
  assert property (p_grant_needs_request);
  a_noise_done_expected :
  assert property (p_noise_done_expected);
  a_copy_flips_on_accept :
  assert property (p_copy_flips_on_accept);

  // the drain views end with i_drain_done only if the window's state ends a cycle later
  property p_drain_clears;
    @(posedge i_clk) disable iff (!i_rst_n) i_drain_done |=> !i_drain_pending;
  endproperty
  a_drain_clears :
  assert property (p_drain_clears);
`endif

endmodule
