// =============================================================================
// tol_csr_regs.sv : AXI4-Lite register file and read view
// =============================================================================

module tol_csr_regs #(
    parameter tol_pkg::dec_cfg_t CFG_RESET = '0
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic              [tol_pkg::AXIL_ADDR_W-1:0]       i_axil_awaddr,
    input  logic                                               i_axil_awvalid,
    output logic                                               o_axil_awready,
    input  logic              [tol_pkg::AXIL_DATA_W-1:0]       i_axil_wdata,
    input  logic              [                     3:0]       i_axil_wstrb,
    input  logic                                               i_axil_wvalid,
    output logic                                               o_axil_wready,
    output logic              [                     1:0]       o_axil_bresp,
    output logic                                               o_axil_bvalid,
    input  logic                                               i_axil_bready,
    input  logic              [tol_pkg::AXIL_ADDR_W-1:0]       i_axil_araddr,
    input  logic                                               i_axil_arvalid,
    output logic                                               o_axil_arready,
    output logic              [tol_pkg::AXIL_DATA_W-1:0]       o_axil_rdata,
    output logic              [                     1:0]       o_axil_rresp,
    output logic                                               o_axil_rvalid,
    input  logic                                               i_axil_rready,
    input  logic                                               i_busy,
    input  logic              [                     4:0]       i_ring_level,
    input  logic              [                     4:0]       i_backlog,
    input  logic                                               i_noise_pending,
    input  logic              [                    15:0]       i_iter_len_x,
    input  logic              [                    15:0]       i_iter_len_z,
    input  logic                                               i_drain_pending,
    input  logic                                               i_swap_pending,
    input  logic                                               i_tables_valid,
    input  logic                                               i_swap_refused,
    input  logic              [                     2:0]       i_refusal,
    input  logic              [    tol_pkg::IRQ_NUM-1:0]       i_irq_status,
    input  logic              [                    31:0]       i_crc,
    input  logic              [tol_pkg::COUNTER_NUM-1:0][31:0] i_fault_count,
    input  logic              [                    31:0]       i_windows,
    input  logic              [                    31:0]       i_rounds,
    input  logic              [                    31:0]       i_latency_max,
    output logic                                               o_ctrl_enable,
    output logic                                               o_ctrl_flush,
    output logic              [    tol_pkg::IRQ_NUM-1:0]       o_irq_enable,
    output logic              [                    31:0]       o_crc_expect,
    output logic              [    tol_pkg::QUBIT_W-1:0]       o_code_n,
    output logic              [                     1:0][ 9:0] o_code_m,
    output logic              [                     1:0][ 5:0] o_code_g,
    output logic              [                     1:0][ 6:0] o_code_k,
    output logic              [                     1:0][ 3:0] o_code_colw,
    output logic              [    tol_pkg::ROUND_W-1:0]       o_window_w,
    output logic              [    tol_pkg::ROUND_W-1:0]       o_window_c,
    output logic                                               o_algo_osd,
    output tol_pkg::dec_cfg_t                                  o_staged_cfg,
    output logic              [                     3:0]       o_gap,
    output logic              [                     3:0]       o_confirm,
    output logic              [                    15:0]       o_idle,
    output logic              [                    15:0]       o_rate_interval,
    output logic              [                     3:0]       o_rate_burst,
    output logic              [                    31:0]       o_merged,
    output logic                                               o_ctrl_drain_write,
    output logic                                               o_ctrl_swap_write,
    output logic                                               o_ctrl_crc_clear_write,
    output logic              [tol_pkg::COUNTER_NUM-1:0]       o_count_clear,
    output logic              [    tol_pkg::IRQ_NUM-1:0]       o_irq_clear,
    output logic                                               o_latency_clear
);

  import tol_pkg::*;

  // ===========================================================================
  // Register indices and reset values
  // ===========================================================================
  localparam int unsigned INDEX_W = AXIL_ADDR_W - 2;
  localparam int unsigned COUNTER_W = $clog2(COUNTER_NUM);

  localparam logic [INDEX_W-1:0] IDX_ID = INDEX_W'(REG_ID >> 2);
  localparam logic [INDEX_W-1:0] IDX_VERSION = INDEX_W'(REG_VERSION >> 2);
  localparam logic [INDEX_W-1:0] IDX_CTRL = INDEX_W'(REG_CTRL >> 2);
  localparam logic [INDEX_W-1:0] IDX_STATUS = INDEX_W'(REG_STATUS >> 2);
  localparam logic [INDEX_W-1:0] IDX_IRQ_STATUS = INDEX_W'(REG_IRQ_STATUS >> 2);
  localparam logic [INDEX_W-1:0] IDX_IRQ_ENABLE = INDEX_W'(REG_IRQ_ENABLE >> 2);
  localparam logic [INDEX_W-1:0] IDX_CRC_EXPECT = INDEX_W'(REG_CRC_EXPECT >> 2);
  localparam logic [INDEX_W-1:0] IDX_CRC_VALUE = INDEX_W'(REG_CRC_VALUE >> 2);
  localparam logic [INDEX_W-1:0] IDX_CODE_N = INDEX_W'(REG_CODE_N >> 2);
  localparam logic [INDEX_W-1:0] IDX_CODE_X = INDEX_W'(REG_CODE_X >> 2);
  localparam logic [INDEX_W-1:0] IDX_CODE_Z = INDEX_W'(REG_CODE_Z >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_WINDOW = INDEX_W'(REG_CFG_WINDOW >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_ALGO = INDEX_W'(REG_CFG_ALGO >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_ITER = INDEX_W'(REG_CFG_ITER >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_LATENCY = INDEX_W'(REG_CFG_LATENCY >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_BUDGET = INDEX_W'(REG_CFG_BUDGET >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_COST = INDEX_W'(REG_CFG_COST >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_INGEST = INDEX_W'(REG_CFG_INGEST >> 2);
  localparam logic [INDEX_W-1:0] IDX_CFG_RATE = INDEX_W'(REG_CFG_RATE >> 2);
  localparam logic [INDEX_W-1:0] IDX_WINDOWS = INDEX_W'(REG_WINDOWS >> 2);
  localparam logic [INDEX_W-1:0] IDX_ROUNDS = INDEX_W'(REG_ROUNDS >> 2);
  localparam logic [INDEX_W-1:0] IDX_LATENCY_MAX = INDEX_W'(REG_LATENCY_MAX >> 2);
  localparam logic [INDEX_W-1:0] IDX_ITER_LEN = INDEX_W'(REG_ITER_LEN >> 2);
  localparam logic [INDEX_W-1:0] IDX_COUNTER0 = INDEX_W'(REG_COUNTER0 >> 2);

  localparam logic [4:0] ALPHA_RESET = CFG_RESET.alpha;
  localparam logic [7:0] CAP_RESET = CFG_RESET.iter_cap;
  localparam logic [15:0] BOUND_RESET = CFG_RESET.latency_bound;
  localparam logic [15:0] STEP_RESET = CFG_RESET.backlog_step;
  localparam logic [15:0] TAIL_RESET = CFG_RESET.tail_cost;
  localparam logic [15:0] COST_ITER_RESET = CFG_RESET.iter_cycles;
  localparam logic [15:0] ZERO_RESET = CFG_RESET.zero_cost;
  localparam logic [3:0] GAP_RESET = 4'd8;
  localparam logic [3:0] CONFIRM_RESET = 4'd3;
  localparam logic [15:0] IDLE_RESET = 16'd256;
  localparam logic [15:0] INTERVAL_RESET = 16'd384;
  localparam logic [3:0] BURST_RESET = 4'd8;

  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] value;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      value[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return value;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  function automatic logic counter_index(input logic [INDEX_W-1:0] index);
    return (index >= IDX_COUNTER0) && (32'(index - IDX_COUNTER0) < COUNTER_NUM)
        && COUNTER_MAPPED[COUNTER_W'(index-IDX_COUNTER0)];
  endfunction

  function automatic logic register_mapped(input logic [INDEX_W-1:0] index);
    return (index <= IDX_ITER_LEN) || counter_index(index);
  endfunction

  // ===========================================================================
  // Register state
  // ===========================================================================
  logic                            ctrl_enable_r;
  logic                            ctrl_flush_r;
  logic     [    IRQ_NUM-1:0]      irq_enable_r;
  logic     [           31:0]      crc_expect_r;
  logic     [    QUBIT_W-1:0]      code_n_r;
  logic     [            1:0][9:0] code_m_r;
  logic     [            1:0][5:0] code_g_r;
  logic     [            1:0][6:0] code_k_r;
  logic     [            1:0][3:0] code_colw_r;
  logic     [    ROUND_W-1:0]      window_w_r;
  logic     [    ROUND_W-1:0]      window_c_r;
  logic                            algo_sp_r;
  logic                            algo_flooding_r;
  logic                            algo_osd_r;
  logic     [            4:0]      algo_alpha_r;
  logic     [            2:0]      algo_beta_r;
  logic     [     ITER_W-1:0]      iter_cap_r;
  logic     [  RESTART_W-1:0]      iter_restarts_r;
  logic     [            3:0]      iter_osc_r;
  logic     [           15:0]      latency_bound_r;
  logic     [           15:0]      budget_step_r;
  logic     [           15:0]      budget_tail_r;
  logic     [           15:0]      cost_iter_r;
  logic     [           15:0]      cost_zero_r;
  logic     [            3:0]      ingest_gap_r;
  logic     [            3:0]      ingest_confirm_r;
  logic     [           15:0]      ingest_idle_r;
  logic     [           15:0]      rate_interval_r;
  logic     [            3:0]      rate_burst_r;
  dec_cfg_t                        staged_cfg;

  // ===========================================================================
  // AXI4-Lite write
  // ===========================================================================
  // A write takes effect in the cycle in which its later half (address or
  // data) is accepted, so an event or a read of the same cycle sees the
  // register as it was before the write.
  logic                            aw_held_r;
  logic     [    INDEX_W-1:0]      aw_index_r;
  logic                            aw_aligned_r;
  logic                            w_held_r;
  logic     [AXIL_DATA_W-1:0]      w_data_r;
  logic     [            3:0]      w_strb_r;
  logic                            b_valid_r;
  logic     [            1:0]      b_resp_r;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            reg_write;
  logic     [    INDEX_W-1:0]      write_index;
  logic                            write_aligned;
  logic     [AXIL_DATA_W-1:0]      write_data;
  logic     [            3:0]      write_strb;
  logic     [           31:0]      write_bits;

  assign o_axil_awready = i_rst_n && !aw_held_r && !b_valid_r;
  assign o_axil_wready  = i_rst_n && !w_held_r && !b_valid_r;
  assign aw_fire        = i_axil_awvalid && o_axil_awready;
  assign w_fire         = i_axil_wvalid && o_axil_wready;
  assign reg_write      = (aw_held_r || aw_fire) && (w_held_r || w_fire);
  assign write_index    = aw_held_r ? aw_index_r : i_axil_awaddr[AXIL_ADDR_W-1:2];
  assign write_aligned  = aw_held_r ? aw_aligned_r : (i_axil_awaddr[1:0] == 2'd0);
  assign write_data     = w_held_r ? w_data_r : i_axil_wdata;
  assign write_strb     = w_held_r ? w_strb_r : i_axil_wstrb;
  assign write_bits     = write_data & byte_mask(write_strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_index_r <= '0;
      aw_aligned_r <= 1'b0;
      w_held_r <= 1'b0;
      w_data_r <= '0;
      w_strb_r <= '0;
      b_valid_r <= 1'b0;
      b_resp_r <= RESP_OKAY;
    end else begin
      if (reg_write) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        b_valid_r <= 1'b1;
        b_resp_r  <= (write_aligned && register_mapped(write_index)) ? RESP_OKAY : RESP_DECERR;
      end else begin
        if (aw_fire) begin
          aw_held_r <= 1'b1;
          aw_index_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
          aw_aligned_r <= (i_axil_awaddr[1:0] == 2'd0);
        end
        if (w_fire) begin
          w_held_r <= 1'b1;
          w_data_r <= i_axil_wdata;
          w_strb_r <= i_axil_wstrb;
        end
        if (i_axil_bready) begin
          b_valid_r <= 1'b0;
        end
      end
    end
  end

  assign o_axil_bvalid = i_rst_n && b_valid_r;
  assign o_axil_bresp  = b_resp_r;

  function automatic logic hit(input logic [INDEX_W-1:0] index);
    return reg_write && write_aligned && (write_index == index);
  endfunction

  // ===========================================================================
  // Read view
  // ===========================================================================
  logic [31:0] view_ctrl;
  logic [31:0] view_status;
  logic [31:0] view_code_n;
  logic [1:0][31:0] view_code;
  logic [31:0] view_window;
  logic [31:0] view_algo;
  logic [31:0] view_iter;
  logic [31:0] view_latency;
  logic [31:0] view_budget;
  logic [31:0] view_cost;
  logic [31:0] view_ingest;
  logic [31:0] view_rate;

  always_comb begin
    view_ctrl = '0;
    view_ctrl[CTRL_ENABLE] = ctrl_enable_r;
    view_ctrl[CTRL_FLUSH] = ctrl_flush_r;
    view_ctrl[CTRL_DRAIN] = i_drain_pending;
    view_ctrl[CTRL_SWAP] = i_swap_pending;

    view_status = '0;
    view_status[0] = i_tables_valid;
    view_status[1] = i_swap_pending;
    view_status[2] = i_swap_refused;
    view_status[5:3] = i_refusal;
    view_status[6] = i_drain_pending;
    view_status[7] = i_busy;
    view_status[12:8] = i_ring_level;
    view_status[20:16] = i_backlog;
    view_status[21] = i_noise_pending;

    view_code_n = 32'(code_n_r);
    for (int unsigned typ = 0; typ < 2; typ++) begin
      view_code[typ] = '0;
      view_code[typ][9:0] = code_m_r[typ];
      view_code[typ][CODE_COLW_LSB+:CODE_COLW_W] = code_colw_r[typ];
      view_code[typ][21:16] = code_g_r[typ];
      view_code[typ][30:24] = code_k_r[typ];
    end
    view_window = {20'd0, window_c_r, 4'd0, window_w_r};
    view_algo = {
      17'd0, algo_beta_r, 3'd0, algo_alpha_r, 1'b0, algo_osd_r, algo_flooding_r, algo_sp_r
    };
    view_iter = {12'd0, iter_osc_r, 4'd0, iter_restarts_r, iter_cap_r};
    view_latency = {16'd0, latency_bound_r};
    view_budget = {budget_tail_r, budget_step_r};
    view_cost = {cost_zero_r, cost_iter_r};
    view_ingest = {8'd0, ingest_idle_r, ingest_confirm_r, ingest_gap_r};
    view_rate = {12'd0, rate_burst_r, rate_interval_r};
  end

  function automatic logic [31:0] read_view(input logic [INDEX_W-1:0] index);
    if (counter_index(index)) begin
      return i_fault_count[COUNTER_W'(index-IDX_COUNTER0)];
    end
    case (index)
      IDX_ID:          return ID_VALUE;
      IDX_VERSION:     return VERSION_VALUE;
      IDX_CTRL:        return view_ctrl;
      IDX_STATUS:      return view_status;
      IDX_IRQ_STATUS:  return 32'(i_irq_status);
      IDX_IRQ_ENABLE:  return 32'(irq_enable_r);
      IDX_CRC_EXPECT:  return crc_expect_r;
      IDX_CRC_VALUE:   return i_crc;
      IDX_CODE_N:      return view_code_n;
      IDX_CODE_X:      return view_code[0];
      IDX_CODE_Z:      return view_code[1];
      IDX_CFG_WINDOW:  return view_window;
      IDX_CFG_ALGO:    return view_algo;
      IDX_CFG_ITER:    return view_iter;
      IDX_CFG_LATENCY: return view_latency;
      IDX_CFG_BUDGET:  return view_budget;
      IDX_CFG_COST:    return view_cost;
      IDX_CFG_INGEST:  return view_ingest;
      IDX_CFG_RATE:    return view_rate;
      IDX_WINDOWS:     return i_windows;
      IDX_ROUNDS:      return i_rounds;
      IDX_LATENCY_MAX: return i_latency_max;
      IDX_ITER_LEN:    return {i_iter_len_z, i_iter_len_x};
      default:         return '0;
    endcase
  endfunction

  // ===========================================================================
  // AXI4-Lite read
  // ===========================================================================
  logic                   r_valid_r;
  logic [AXIL_DATA_W-1:0] r_data_r;
  logic [            1:0] r_resp_r;
  logic [    INDEX_W-1:0] read_index;
  logic                   read_aligned;
  logic                   ar_fire;

  assign o_axil_arready = i_rst_n && !r_valid_r;
  assign ar_fire        = i_axil_arvalid && o_axil_arready;
  assign read_index     = i_axil_araddr[AXIL_ADDR_W-1:2];
  assign read_aligned   = (i_axil_araddr[1:0] == 2'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= RESP_OKAY;
    end else if (ar_fire) begin
      r_valid_r <= 1'b1;
      r_data_r  <= read_aligned ? read_view(read_index) : '0;
      r_resp_r  <= (read_aligned && register_mapped(read_index)) ? RESP_OKAY : RESP_DECERR;
    end else if (i_axil_rready) begin
      r_valid_r <= 1'b0;
    end
  end

  assign o_axil_rvalid = i_rst_n && r_valid_r;
  assign o_axil_rdata  = r_data_r;
  assign o_axil_rresp  = r_resp_r;

  // ===========================================================================
  // Control and configuration registers
  // ===========================================================================
  logic [31:0] merged;
  logic        ctrl_drain_write;
  logic        ctrl_swap_write;
  logic        ctrl_crc_clear_write;

  always_comb begin
    merged = merge_bytes(read_view(write_index), write_data, write_strb);
  end

  assign ctrl_drain_write     = hit(IDX_CTRL) && write_bits[CTRL_DRAIN];
  assign ctrl_swap_write      = hit(IDX_CTRL) && write_bits[CTRL_SWAP];
  assign ctrl_crc_clear_write = hit(IDX_CTRL) && write_bits[CTRL_CRC_CLEAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r    <= 1'b0;
      ctrl_flush_r     <= 1'b0;
      irq_enable_r     <= '0;
      crc_expect_r     <= '0;
      code_n_r         <= '0;
      code_m_r         <= '0;
      code_g_r         <= '0;
      code_k_r         <= '0;
      code_colw_r      <= '0;
      window_w_r       <= '0;
      window_c_r       <= '0;
      algo_sp_r        <= 1'b0;
      algo_flooding_r  <= 1'b0;
      algo_osd_r       <= 1'b0;
      algo_alpha_r     <= ALPHA_RESET;
      algo_beta_r      <= '0;
      iter_cap_r       <= CAP_RESET;
      iter_restarts_r  <= '0;
      iter_osc_r       <= '0;
      latency_bound_r  <= BOUND_RESET;
      budget_step_r    <= STEP_RESET;
      budget_tail_r    <= TAIL_RESET;
      cost_iter_r      <= COST_ITER_RESET;
      cost_zero_r      <= ZERO_RESET;
      ingest_gap_r     <= GAP_RESET;
      ingest_confirm_r <= CONFIRM_RESET;
      ingest_idle_r    <= IDLE_RESET;
      rate_interval_r  <= INTERVAL_RESET;
      rate_burst_r     <= BURST_RESET;
    end else begin
      if (hit(IDX_CTRL)) begin
        ctrl_enable_r <= merged[CTRL_ENABLE];
        ctrl_flush_r  <= merged[CTRL_FLUSH];
      end
      if (hit(IDX_IRQ_ENABLE)) begin
        irq_enable_r <= merged[IRQ_NUM-1:0];
      end
      if (hit(IDX_CRC_EXPECT)) begin
        crc_expect_r <= merged;
      end
      if (hit(IDX_CODE_N)) begin
        code_n_r <= merged[QUBIT_W-1:0];
      end
      for (int unsigned typ = 0; typ < 2; typ++) begin
        if (hit(typ == 0 ? IDX_CODE_X : IDX_CODE_Z)) begin
          code_m_r[typ] <= merged[9:0];
          code_colw_r[typ] <= merged[CODE_COLW_LSB+:CODE_COLW_W];
          code_g_r[typ] <= merged[21:16];
          code_k_r[typ] <= merged[30:24];
        end
      end
      if (hit(IDX_CFG_WINDOW)) begin
        window_w_r <= merged[3:0];
        window_c_r <= merged[11:8];
      end
      if (hit(IDX_CFG_ALGO)) begin
        algo_sp_r       <= merged[0];
        algo_flooding_r <= merged[1];
        algo_osd_r      <= merged[ALGO_OSD];
        algo_alpha_r    <= merged[8:4];
        algo_beta_r     <= merged[14:12];
      end
      if (hit(IDX_CFG_ITER)) begin
        iter_cap_r      <= merged[7:0];
        iter_restarts_r <= merged[11:8];
        iter_osc_r      <= merged[19:16];
      end
      if (hit(IDX_CFG_LATENCY)) begin
        latency_bound_r <= merged[15:0];
      end
      if (hit(IDX_CFG_BUDGET)) begin
        budget_step_r <= merged[15:0];
        budget_tail_r <= merged[31:16];
      end
      if (hit(IDX_CFG_COST)) begin
        cost_iter_r <= merged[15:0];
        cost_zero_r <= merged[31:16];
      end
      if (hit(IDX_CFG_INGEST)) begin
        ingest_gap_r     <= merged[3:0];
        ingest_confirm_r <= merged[7:4];
        ingest_idle_r    <= merged[23:8];
      end
      if (hit(IDX_CFG_RATE)) begin
        rate_interval_r <= merged[15:0];
        rate_burst_r    <= merged[19:16];
      end
    end
  end

  always_comb begin
    staged_cfg.n             = code_n_r;
    staged_cfg.m_x           = (CHECK_W + 1)'(code_m_r[0]);
    staged_cfg.m_z           = (CHECK_W + 1)'(code_m_r[1]);
    staged_cfg.k_x           = code_k_r[0];
    staged_cfg.k_z           = code_k_r[1];
    staged_cfg.g_x           = code_g_r[0];
    staged_cfg.g_z           = code_g_r[1];
    staged_cfg.w             = window_w_r;
    staged_cfg.c             = window_c_r;
    staged_cfg.sum_product   = algo_sp_r;
    staged_cfg.flooding      = algo_flooding_r;
    staged_cfg.osd           = algo_osd_r;
    staged_cfg.alpha         = algo_alpha_r;
    staged_cfg.beta          = algo_beta_r;
    staged_cfg.iter_cap      = iter_cap_r;
    staged_cfg.restarts      = iter_restarts_r;
    staged_cfg.osc_window    = iter_osc_r;
    staged_cfg.latency_bound = latency_bound_r;
    staged_cfg.backlog_step  = budget_step_r;
    staged_cfg.iter_cycles   = cost_iter_r;
    staged_cfg.zero_cost     = cost_zero_r;
    staged_cfg.tail_cost     = budget_tail_r;
  end


  // ===========================================================================
  // Counter and interrupt clears
  // ===========================================================================
  logic [COUNTER_NUM-1:0] count_clear;
  logic [    IRQ_NUM-1:0] irq_clear;
  logic                   latency_clear;

  always_comb begin
    for (int unsigned class_index = 0; class_index < COUNTER_NUM; class_index++) begin
      count_clear[class_index] = hit(IDX_COUNTER0 + INDEX_W'(class_index)) && (write_strb != '0);
    end
    irq_clear = hit(IDX_IRQ_STATUS) ? write_bits[IRQ_NUM-1:0] : '0;
  end

  assign latency_clear          = hit(IDX_LATENCY_MAX) && (write_strb != '0);

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_ctrl_enable          = ctrl_enable_r;
  assign o_ctrl_flush           = ctrl_flush_r;
  assign o_irq_enable           = irq_enable_r;
  assign o_crc_expect           = crc_expect_r;
  assign o_code_n               = code_n_r;
  assign o_code_m               = code_m_r;
  assign o_code_g               = code_g_r;
  assign o_code_k               = code_k_r;
  assign o_code_colw            = code_colw_r;
  assign o_window_w             = window_w_r;
  assign o_window_c             = window_c_r;
  assign o_algo_osd             = algo_osd_r;
  assign o_staged_cfg           = staged_cfg;
  assign o_gap                  = ingest_gap_r;
  assign o_confirm              = ingest_confirm_r;
  assign o_idle                 = ingest_idle_r;
  assign o_rate_interval        = rate_interval_r;
  assign o_rate_burst           = rate_burst_r;
  assign o_merged               = merged;
  assign o_ctrl_drain_write     = ctrl_drain_write;
  assign o_ctrl_swap_write      = ctrl_swap_write;
  assign o_ctrl_crc_clear_write = ctrl_crc_clear_write;
  assign o_count_clear          = count_clear;
  assign o_irq_clear            = irq_clear;
  assign o_latency_clear        = latency_clear;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_b_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_bvalid && !i_axil_bready) |=> (o_axil_bvalid && $stable(
        o_axil_bresp
    ));
  endproperty
  property p_r_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_rvalid && !i_axil_rready) |=> (o_axil_rvalid && $stable(
        o_axil_rdata
    ));
  endproperty
  a_b_hold :
  assert property (p_b_hold);
  a_r_hold :
  assert property (p_r_hold);
`endif

endmodule

