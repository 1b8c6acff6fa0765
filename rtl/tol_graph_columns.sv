// =============================================================================
// tol_graph_columns.sv : column table of the engine and its read port
// =============================================================================

module tol_graph_columns #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX
) (
    input  logic                                                                  i_clk,
    input  logic                                                                  i_rst_n,
    input  logic                                                                  i_active_copy,
    input  logic                                                                  i_tab_valid,
    input  tol_pkg::tab_req_t                                                     i_tab,
    output logic                                                                  o_tab_ready,
    output logic                                                                  o_tab_rvalid,
    output logic              [    tol_pkg::AXI_DATA_W-1:0]                       o_tab_rdata,
    input  logic                                                                  i_col_rd_en,
    input  logic              [       tol_pkg::QUBIT_W-1:0]                       i_col_rd_qubit,
    output logic              [                        3:0]                       o_col_count,
    output logic              [tol_pkg::COL_CHECKS_MAX-1:0][tol_pkg::CHECK_W-1:0] o_col_checks
);

  // ===========================================================================
  // Sizes and fields
  // ===========================================================================
  localparam int unsigned DATA_W = tol_pkg::AXI_DATA_W;
  localparam int unsigned CHECK_W = tol_pkg::CHECK_W;
  localparam int unsigned CHECKS = tol_pkg::COL_CHECKS_MAX;
  localparam int unsigned DEPTH = 2 * N_MAX;  // both copies of one word half
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  localparam int unsigned COUNT_LSB = 0;  // word 0
  localparam int unsigned CHECK0_LSB = 4;  // checks 0 .. 5 in word 0
  localparam int unsigned CHECK1_LSB = 0;  // checks 6 .. 7 in word 1
  localparam int unsigned WORD0_CHECKS = 6;

  typedef enum logic {
    OP_IDLE,
    OP_ACCESS
  } op_state_e;

  // ===========================================================================
  // Host request decode
  // ===========================================================================
  logic              req_full;
  logic              req_empty;
  logic              req_half;
  logic [ADDR_W-1:0] req_addr;

  assign req_full  = &i_tab.wstrb;
  assign req_empty = (i_tab.wstrb == '0);
  assign req_half  = i_tab.index[0];
  assign req_addr  = ADDR_W'(32'(i_tab.copy) * N_MAX + (32'(i_tab.index) >> 1));

  // ===========================================================================
  // Request sequencing
  // ===========================================================================
  // Full-strobe and empty writes go straight in. Reads and partial writes
  // borrow the read port in a cycle the post-processing port leaves free,
  // then answer or merge one cycle later.
  op_state_e                      op_state_r;
  op_state_e                      op_state_nxt;
  // the type bit was resolved by tol_csr, the index is decoded at the start
  /* verilator lint_off UNUSEDSIGNAL */
  tol_pkg::tab_req_t              op_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [ADDR_W-1:0] op_addr_r;
  logic                           direct;
  logic                           tab_ready;
  logic                           op_start;
  logic                           direct_write;
  logic                           merge;

  assign direct = i_tab.write && (req_empty || req_full);

  always_comb begin
    tab_ready    = 1'b0;
    op_start     = 1'b0;
    op_state_nxt = op_state_r;
    case (op_state_r)
      OP_IDLE: begin
        if (direct) begin
          tab_ready = 1'b1;
        end else begin
          tab_ready = !i_col_rd_en;
          op_start  = i_tab_valid && !i_col_rd_en;
          if (op_start) begin
            op_state_nxt = OP_ACCESS;
          end
        end
      end
      OP_ACCESS: op_state_nxt = OP_IDLE;
      default:   op_state_nxt = OP_IDLE;
    endcase
  end

  assign o_tab_ready = tab_ready && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_state_r <= OP_IDLE;
    end else begin
      op_state_r <= op_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_start) begin
      op_req_r  <= i_tab;
      op_addr_r <= req_addr;
    end
  end

  assign direct_write = i_tab_valid && o_tab_ready && direct && !req_empty;
  assign merge = (op_state_r == OP_ACCESS) && op_req_r.write;

  // ===========================================================================
  // Storage, one RAM per word half
  // ===========================================================================
  logic [ADDR_W-1:0]             col_addr;
  logic [       1:0][DATA_W-1:0] half_data;
  logic [DATA_W-1:0]             old_word;
  logic [DATA_W-1:0]             merged_word;
  logic [DATA_W-1:0]             strobe_mask;

  assign col_addr = ADDR_W'(32'(i_active_copy) * N_MAX + 32'(i_col_rd_qubit));

  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      strobe_mask[b*8+:8] = {8{op_req_r.wstrb[b]}};
    end
  end

  assign old_word    = half_data[op_req_r.index[0]];
  assign merged_word = (old_word & ~strobe_mask) | (op_req_r.wdata & strobe_mask);

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic write_hit;

    assign write_hit = (direct_write && (req_half == 1'(h)))
        || (merge && (op_req_r.index[0] == 1'(h)));

    tol_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (i_col_rd_en || op_start),
        .i_rd_addr(i_col_rd_en ? col_addr : req_addr),
        .o_rd_data(half_data[h]),
        .i_wr_en  (write_hit),
        .i_wr_addr(merge ? op_addr_r : req_addr),
        .i_wr_data(merge ? merged_word : i_tab.wdata)
    );
  end

  // ===========================================================================
  // Column read port
  // ===========================================================================
  logic                           col_pend_r;
  logic [       3:0]              count_r;
  logic [CHECKS-1:0][CHECK_W-1:0] checks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_pend_r <= 1'b0;
    end else begin
      col_pend_r <= i_col_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_pend_r) begin
      count_r <= half_data[0][COUNT_LSB+:4];
      for (int unsigned i = 0; i < CHECKS; i++) begin
        if (i < WORD0_CHECKS) begin
          checks_r[i] <= half_data[0][CHECK0_LSB+CHECK_W*i+:CHECK_W];
        end else begin
          checks_r[i] <= half_data[1][CHECK1_LSB+CHECK_W*(i-WORD0_CHECKS)+:CHECK_W];
        end
      end
    end
  end

  assign o_col_count  = count_r;
  assign o_col_checks = checks_r;

  // ===========================================================================
  // Host read answers
  // ===========================================================================
  logic              rvalid_r;
  logic [DATA_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else begin
      rvalid_r <= (op_state_r == OP_ACCESS) && !op_req_r.write;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((op_state_r == OP_ACCESS) && !op_req_r.write) begin
      rdata_r <= old_word;
    end
  end

  assign o_tab_rvalid = rvalid_r;
  assign o_tab_rdata  = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_column_table;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tab_valid |-> (i_tab.sel == tol_pkg::TAB_COL) && (32'(i_tab.index) < 2 * N_MAX);
  endproperty
  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tab_valid && !o_tab_ready) |=> (i_tab_valid && $stable(
        i_tab
    ));
  endproperty
  property p_column_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_col_rd_en |-> (32'(i_col_rd_qubit) < N_MAX);
  endproperty
  // the port read and a host access never share the RAM read port
  property p_one_read_user;
    @(posedge i_clk) disable iff (!i_rst_n) !(op_start && i_col_rd_en);
  endproperty
  a_column_table :
  assert property (p_column_table);
  a_request_stable :
  assert property (p_request_stable);
  a_column_range :
  assert property (p_column_range);
  a_one_read_user :
  assert property (p_one_read_user);
`endif

endmodule
