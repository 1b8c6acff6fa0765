// =============================================================================
// tol_graph_tables.sv : engine code tables and their table bus port
// =============================================================================

module tol_graph_tables #(
    parameter int unsigned NCP = tol_pkg::NCP,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned W_MAX = tol_pkg::W_MAX,
    parameter int unsigned G_MAX = tol_pkg::G_MAX,
    parameter int unsigned NLANE = 2 * NCP,
    parameter int unsigned CMAP_BLOCKS = (M_MAX + NLANE - 1) / NLANE,
    parameter int unsigned CMAP_BLOCK_W = (CMAP_BLOCKS > 1) ? $clog2(CMAP_BLOCKS) : 1,
    parameter int unsigned LAYER_WORDS = (G_MAX * W_MAX + 3) / 4,
    parameter int unsigned LAYER_WORD_W = (LAYER_WORDS > 1) ? $clog2(LAYER_WORDS) : 1
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_active_copy,
    input  logic                                                                 i_tab_valid,
    input  tol_pkg::tab_req_t                                                    i_tab,
    output logic                                                                 o_tab_ready,
    output logic                                                                 o_tab_rvalid,
    output logic              [tol_pkg::AXI_DATA_W-1:0]                          o_tab_rdata,
    input  logic              [   tol_pkg::GROUP_W-1:0]                          i_shadow_g,
    output logic                                                                 o_shadow_ok,
    output logic              [                    9:0]                          o_shadow_slots,
    input  logic                                                                 i_cmap_rd_en,
    input  logic              [       CMAP_BLOCK_W-1:0]                          i_cmap_rd_word,
    output logic              [              NLANE-1:0][   tol_pkg::GROUP_W-1:0] o_cmap_group,
    output logic              [              NLANE-1:0][     tol_pkg::POS_W-1:0] o_cmap_pos,
    input  logic                                                                 i_layer_rd_en,
    input  logic              [       LAYER_WORD_W-1:0]                          i_layer_rd_word,
    output logic              [                    3:0][   tol_pkg::ROUND_W-1:0] o_layer_round,
    output logic              [                    3:0][   tol_pkg::GROUP_W-1:0] o_layer_group,
    input  logic              [   tol_pkg::GROUP_W-1:0]                          i_group,
    output logic              [   tol_pkg::GROUP_W-1:0]                          o_group_rows,
    output logic              [ tol_pkg::SLOTCNT_W-1:0]                          o_group_slots,
    input  logic                                                                 i_row_rd_en,
    input  logic                                                                 i_row_hold,
    input  logic              [   tol_pkg::GROUP_W-1:0]                          i_row_rd_group,
    input  logic                                                                 i_row_rd_half,
    output logic              [                NCP-1:0][tol_pkg::AXI_DATA_W-1:0] o_row_rd_data,

    // post-processing reads, TAB_RD_LATENCY cycles
    input  logic                                                   i_osd_row_rd_en,
    input  logic [     tol_pkg::GROUP_W-1:0]                       i_osd_row_rd_group,
    input  logic [       tol_pkg::POS_W-1:0]                       i_osd_row_rd_pos,
    output logic [     tol_pkg::CHECK_W-1:0]                       o_osd_row_check,
    output logic [tol_pkg::ROW_COLS_MAX-1:0][tol_pkg::QUBIT_W-1:0] o_osd_row_cols,
    input  logic                                                   i_osd_cmap_rd_en,
    input  logic [     tol_pkg::CHECK_W-1:0]                       i_osd_cmap_rd_check,
    output logic [     tol_pkg::GROUP_W-1:0]                       o_osd_cmap_group,
    output logic [       tol_pkg::POS_W-1:0]                       o_osd_cmap_pos
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned DATA_W = tol_pkg::AXI_DATA_W;
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned POS_W = tol_pkg::POS_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned SLOTCNT_W = tol_pkg::SLOTCNT_W;
  localparam int unsigned INDEX_W = tol_pkg::TAB_INDEX_W;

  localparam int unsigned POS_SHIFT = (NCP > 1) ? $clog2(NCP) : 0;
  localparam int unsigned GIDX_W = (G_MAX > 1) ? $clog2(G_MAX) : 1;
  localparam int unsigned ROW_DEPTH = 2 * G_MAX;  // one word half of both copies
  localparam int unsigned ROW_ADDR_W = (ROW_DEPTH > 1) ? $clog2(ROW_DEPTH) : 1;
  localparam int unsigned ROW_COLS = tol_pkg::ROW_COLS_MAX;
  localparam int unsigned COLS_WORD = ROW_COLS / 2;

  // The check map RAM word holds the checks of one port read, or one table
  // word when the port is narrower than four checks.
  localparam int unsigned CMAP_ENTRY_W = GROUP_W + POS_W;
  localparam int unsigned CMAP_WORD_ENT = (NLANE > 4) ? NLANE : 4;
  localparam int unsigned CMAP_WORD_SHIFT = $clog2(CMAP_WORD_ENT);
  localparam int unsigned CMAP_RATIO = CMAP_WORD_ENT / NLANE;
  localparam int unsigned CMAP_RATIO_W = (CMAP_RATIO > 1) ? $clog2(CMAP_RATIO) : 1;
  localparam int unsigned CMAP_RAM_WORDS = (M_MAX + CMAP_WORD_ENT - 1) / CMAP_WORD_ENT;
  localparam int unsigned CMAP_DEPTH = 2 * CMAP_RAM_WORDS;
  localparam int unsigned CMAP_ADDR_W = (CMAP_DEPTH > 1) ? $clog2(CMAP_DEPTH) : 1;
  localparam int unsigned CMAP_RAM_W = CMAP_WORD_ENT * CMAP_ENTRY_W;
  localparam int unsigned QUAD_W = (CMAP_WORD_ENT > 4) ? $clog2(CMAP_WORD_ENT / 4) : 1;

  localparam int unsigned LAYER_ENTRY_W = GROUP_W + ROUND_W;
  localparam int unsigned LAYER_RAM_W = 4 * LAYER_ENTRY_W;
  localparam int unsigned LAYER_DEPTH = 2 * LAYER_WORDS;
  localparam int unsigned LAYER_ADDR_W = $clog2(LAYER_DEPTH);

  typedef enum logic {
    OP_IDLE,
    OP_ACCESS
  } op_state_e;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((NCP & (NCP - 1)) != 0 || NCP > (1 << POS_W) || NLANE != 2 * NCP) begin : g_bad_ncp
    $fatal(1, "tol_graph_tables: NCP %0d must be a power of two up to %0d", NCP, 1 << POS_W);
  end
  if (G_MAX > (1 << GROUP_W) || 2 * G_MAX * NCP > (1 << INDEX_W)) begin : g_bad_groups
    $fatal(1, "tol_graph_tables: G_MAX %0d out of range", G_MAX);
  end

  // ===========================================================================
  // Host request decode
  // ===========================================================================
  logic                    req_full;
  logic                    req_empty;
  logic                    req_half;
  logic [       POS_W-1:0] req_pos;
  logic [     GROUP_W-1:0] req_group;
  logic [  ROW_ADDR_W-1:0] req_row_addr;
  logic [ CMAP_ADDR_W-1:0] req_cmap_addr;
  logic [      QUAD_W-1:0] req_cmap_quad;
  logic [LAYER_ADDR_W-1:0] req_layer_addr;

  assign req_full  = &i_tab.wstrb;
  assign req_empty = (i_tab.wstrb == '0);
  assign req_half  = i_tab.index[0];

  always_comb begin
    logic [INDEX_W-1:0] entry;
    req_pos = POS_W'((32'(i_tab.index) >> 1) & (NCP - 1));
    req_group = GROUP_W'(32'(i_tab.index) >> (1 + POS_SHIFT));
    req_row_addr = ROW_ADDR_W'(32'(i_tab.copy) * G_MAX + 32'(req_group));
    entry = i_tab.index << 2;
    req_cmap_addr = CMAP_ADDR_W'(32'(i_tab.copy) * CMAP_RAM_WORDS + (32'(entry) >> CMAP_WORD_SHIFT));
    req_cmap_quad = QUAD_W'((32'(entry) & (CMAP_WORD_ENT - 1)) >> 2);
    req_layer_addr = LAYER_ADDR_W'(32'(i_tab.copy) * LAYER_WORDS + 32'(i_tab.index));
  end

  // ===========================================================================
  // Request sequencing
  // ===========================================================================
  // Full-strobe writes of the row and layer tables and every group table
  // write go straight in. Reads, partial writes and check map writes borrow
  // the read port of their RAM in a cycle the sequencer or the message
  // memory leaves free, then answer or merge one cycle later. Such a request
  // is taken at once and held while the port is busy, so that the ready
  // comes from a flop and never waits on the sequencer's read, whose cone
  // reaches back to the budget inputs of tol_iterctl.
  op_state_e                            op_state_r;
  op_state_e                            op_state_nxt;
  // the type bit was resolved by tol_csr
  /* verilator lint_off UNUSEDSIGNAL */
  tol_pkg::tab_req_t                    op_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [       POS_W-1:0] op_pos_r;
  logic              [  ROW_ADDR_W-1:0] op_row_addr_r;
  logic              [ CMAP_ADDR_W-1:0] op_cmap_addr_r;
  logic              [      QUAD_W-1:0] op_cmap_quad_r;
  logic              [LAYER_ADDR_W-1:0] op_layer_addr_r;
  logic                                 port_free;
  logic                                 direct;
  logic                                 op_take;
  logic                                 op_wait_r;
  tol_pkg::tab_sel_e                    host_sel;
  logic              [       POS_W-1:0] host_pos;
  logic              [  ROW_ADDR_W-1:0] host_row_addr;
  logic              [ CMAP_ADDR_W-1:0] host_cmap_addr;
  logic              [LAYER_ADDR_W-1:0] host_layer_addr;
  logic                                 op_start;
  logic                                 op_read_row;
  logic                                 op_read_cmap;
  logic                                 op_read_layer;
  logic                                 direct_row;
  logic                                 direct_layer;
  logic                                 direct_group;
  logic                                 merge_row;
  logic                                 merge_cmap;
  logic                                 merge_layer;

  // port of the new or the held request
  assign host_sel = op_wait_r ? op_req_r.sel : i_tab.sel;
  assign host_pos = op_wait_r ? op_pos_r : req_pos;
  assign host_row_addr = op_wait_r ? op_row_addr_r : req_row_addr;
  assign host_cmap_addr = op_wait_r ? op_cmap_addr_r : req_cmap_addr;
  assign host_layer_addr = op_wait_r ? op_layer_addr_r : req_layer_addr;

  always_comb begin
    if (host_sel == tol_pkg::TAB_ROW) begin
      port_free = !i_row_rd_en && !i_row_hold && !i_osd_row_rd_en;
    end else if (host_sel == tol_pkg::TAB_CMAP) begin
      port_free = !i_cmap_rd_en && !i_osd_cmap_rd_en;
    end else if (host_sel == tol_pkg::TAB_LAYER) begin
      port_free = !i_layer_rd_en;
    end else begin
      port_free = 1'b1;
    end
    direct = i_tab.write && (req_empty || (i_tab.sel == tol_pkg::TAB_GROUP)
        || (req_full && (i_tab.sel != tol_pkg::TAB_CMAP)));
  end

  assign op_take = i_tab_valid && o_tab_ready && !direct;

  always_comb begin
    op_start     = 1'b0;
    op_state_nxt = op_state_r;
    case (op_state_r)
      OP_IDLE: begin
        if (op_wait_r || op_take) begin
          op_start = port_free;
          if (port_free) begin
            op_state_nxt = OP_ACCESS;
          end
        end
      end
      OP_ACCESS: op_state_nxt = OP_IDLE;
      default:   op_state_nxt = OP_IDLE;
    endcase
  end

  assign o_tab_ready = (op_state_r == OP_IDLE) && !op_wait_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_state_r <= OP_IDLE;
      op_wait_r  <= 1'b0;
    end else begin
      op_state_r <= op_state_nxt;
      op_wait_r  <= (op_wait_r || op_take) && !op_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      op_req_r        <= i_tab;
      op_pos_r        <= req_pos;
      op_row_addr_r   <= req_row_addr;
      op_cmap_addr_r  <= req_cmap_addr;
      op_cmap_quad_r  <= req_cmap_quad;
      op_layer_addr_r <= req_layer_addr;
    end
  end

  assign op_read_row = op_start && (host_sel == tol_pkg::TAB_ROW);
  assign op_read_cmap = op_start && (host_sel == tol_pkg::TAB_CMAP);
  assign op_read_layer = op_start && (host_sel == tol_pkg::TAB_LAYER);

  assign direct_row   = i_tab_valid && o_tab_ready && direct && !req_empty
      && (i_tab.sel == tol_pkg::TAB_ROW);
  assign direct_layer = i_tab_valid && o_tab_ready && direct && !req_empty
      && (i_tab.sel == tol_pkg::TAB_LAYER);
  assign direct_group = i_tab_valid && o_tab_ready && direct && !req_empty
      && (i_tab.sel == tol_pkg::TAB_GROUP);

  assign merge_row   = (op_state_r == OP_ACCESS) && op_req_r.write && (op_req_r.sel == tol_pkg::TAB_ROW);
  assign merge_cmap  = (op_state_r == OP_ACCESS) && op_req_r.write && (op_req_r.sel == tol_pkg::TAB_CMAP);
  assign merge_layer = (op_state_r == OP_ACCESS) && op_req_r.write
      && (op_req_r.sel == tol_pkg::TAB_LAYER);

  // ===========================================================================
  // Row table, two RAMs per check processor
  // ===========================================================================
  // Each RAM holds one word half of every entry, so the post-processing port
  // reads a whole entry in one cycle. The sequencer reads both halves and
  // takes the one it asked for.
  logic [ROW_ADDR_W-1:0]                         seq_row_addr;
  logic [ROW_ADDR_W-1:0]                         osd_row_addr;
  logic [       NCP-1:0][       1:0][DATA_W-1:0] half_data;
  logic [       NCP-1:0][DATA_W-1:0]             row_data;
  logic                                          seq_half_r;
  logic [    DATA_W-1:0]                         row_old;
  logic [    DATA_W-1:0]                         row_merged;
  logic [    DATA_W-1:0]                         strobe_mask;

  assign seq_row_addr = ROW_ADDR_W'(32'(i_active_copy) * G_MAX + 32'(i_row_rd_group));
  assign osd_row_addr = ROW_ADDR_W'(32'(i_active_copy) * G_MAX + 32'(i_osd_row_rd_group));

  always_ff @(posedge i_clk) begin
    if (i_row_rd_en) begin
      seq_half_r <= i_row_rd_half;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      strobe_mask[b*8+:8] = {8{op_req_r.wstrb[b]}};
    end
  end

  assign row_old    = half_data[op_pos_r][op_req_r.index[0]];
  assign row_merged = (row_old & ~strobe_mask) | (op_req_r.wdata & strobe_mask);

  for (genvar k = 0; k < NCP; k++) begin : g_row
    localparam logic [POS_W-1:0] POS = POS_W'(k);
    logic                  host_hit;
    logic                  osd_hit;
    logic [ROW_ADDR_W-1:0] rd_addr;

    assign host_hit = op_read_row && (host_pos == POS);
    assign osd_hit  = i_osd_row_rd_en && (i_osd_row_rd_pos == POS);

    always_comb begin
      if (i_row_rd_en) begin
        rd_addr = seq_row_addr;
      end else if (i_osd_row_rd_en) begin
        rd_addr = osd_row_addr;
      end else begin
        rd_addr = host_row_addr;
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_half
      logic write_hit;

      assign write_hit = (direct_row && (req_pos == POS) && (req_half == 1'(h)))
          || (merge_row && (op_pos_r == POS) && (op_req_r.index[0] == 1'(h)));

      tol_ram_1r1w #(
          .DEPTH(ROW_DEPTH),
          .WIDTH(DATA_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (i_row_rd_en || osd_hit || host_hit),
          .i_rd_addr(rd_addr),
          .o_rd_data(half_data[k][h]),
          .i_wr_en  (write_hit),
          .i_wr_addr(merge_row ? op_row_addr_r : req_row_addr),
          .i_wr_data(merge_row ? row_merged : i_tab.wdata)
      );
    end

    assign row_data[k] = half_data[k][seq_half_r];
  end

  assign o_row_rd_data = row_data;

  // entry of one position for post-processing, two cycles after the request
  logic                                              osd_row_pend_r;
  logic [           POS_W-1:0]                       osd_row_pos_r;
  logic [tol_pkg::CHECK_W-1:0]                       osd_row_check_r;
  logic [        ROW_COLS-1:0][tol_pkg::QUBIT_W-1:0] osd_row_cols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      osd_row_pend_r <= 1'b0;
    end else begin
      osd_row_pend_r <= i_osd_row_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_osd_row_rd_en) begin
      osd_row_pos_r <= i_osd_row_rd_pos;
    end
    if (osd_row_pend_r) begin
      osd_row_check_r <= half_data[osd_row_pos_r][0][tol_pkg::ROW_CHECK_LSB+:tol_pkg::CHECK_W];
      for (int unsigned i = 0; i < ROW_COLS; i++) begin
        osd_row_cols_r[i] <= half_data[osd_row_pos_r][i/COLS_WORD][tol_pkg::ROW_COL_LSB
            +tol_pkg::ROW_COL_PITCH*(i%COLS_WORD)+:tol_pkg::QUBIT_W];
      end
    end
  end

  assign o_osd_row_check = osd_row_check_r;
  assign o_osd_row_cols  = osd_row_cols_r;

  // ===========================================================================
  // Check map
  // ===========================================================================
  logic [ CMAP_ADDR_W-1:0] seq_cmap_addr;
  logic [  CMAP_RAM_W-1:0] cmap_data;
  logic [  CMAP_RAM_W-1:0] cmap_merged;
  logic [CMAP_RATIO_W-1:0] cmap_part;
  logic [CMAP_RATIO_W-1:0] cmap_part_r;
  logic [ CMAP_ADDR_W-1:0] osd_cmap_addr;
  logic [ CMAP_ADDR_W-1:0] cmap_rd_addr;

  always_comb begin
    seq_cmap_addr = CMAP_ADDR_W'(32'(i_active_copy) * CMAP_RAM_WORDS
        + (32'(i_cmap_rd_word) >> $clog2(CMAP_RATIO)));
    cmap_part = CMAP_RATIO_W'(32'(i_cmap_rd_word) & (CMAP_RATIO - 1));
    osd_cmap_addr = CMAP_ADDR_W'(32'(i_active_copy) * CMAP_RAM_WORDS
        + (32'(i_osd_cmap_rd_check) >> CMAP_WORD_SHIFT));
    if (i_cmap_rd_en) begin
      cmap_rd_addr = seq_cmap_addr;
    end else if (i_osd_cmap_rd_en) begin
      cmap_rd_addr = osd_cmap_addr;
    end else begin
      cmap_rd_addr = host_cmap_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmap_rd_en) begin
      cmap_part_r <= cmap_part;
    end
  end

  always_comb begin
    cmap_merged = cmap_data;
    for (int unsigned e = 0; e < 4; e++) begin
      int unsigned slot;
      slot = 4 * 32'(op_cmap_quad_r) + e;
      if (op_req_r.wstrb[2*e]) begin
        cmap_merged[slot*CMAP_ENTRY_W+:POS_W] = op_req_r.wdata[16*e+tol_pkg::CMAP_POS_LSB+:POS_W];
      end
      if (op_req_r.wstrb[2*e+1]) begin
        cmap_merged[slot*CMAP_ENTRY_W+POS_W+:GROUP_W] =
            op_req_r.wdata[16*e+tol_pkg::CMAP_GROUP_LSB+:GROUP_W];
      end
    end
  end

  tol_ram_1r1w #(
      .DEPTH(CMAP_DEPTH),
      .WIDTH(CMAP_RAM_W)
  ) u_cmap (
      .i_clk    (i_clk),
      .i_rd_en  (i_cmap_rd_en || i_osd_cmap_rd_en || op_read_cmap),
      .i_rd_addr(cmap_rd_addr),
      .o_rd_data(cmap_data),
      .i_wr_en  (merge_cmap),
      .i_wr_addr(op_cmap_addr_r),
      .i_wr_data(cmap_merged)
  );

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      int unsigned slot;
      slot = 32'(cmap_part_r) * NLANE + l;
      o_cmap_pos[l] = cmap_data[slot*CMAP_ENTRY_W+:POS_W];
      o_cmap_group[l] = cmap_data[slot*CMAP_ENTRY_W+POS_W+:GROUP_W];
    end
  end

  // one check for post-processing, two cycles after the request
  logic                       osd_cmap_pend_r;
  logic [CMAP_WORD_SHIFT-1:0] osd_cmap_entry_r;
  logic [        GROUP_W-1:0] osd_cmap_group_r;
  logic [          POS_W-1:0] osd_cmap_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      osd_cmap_pend_r <= 1'b0;
    end else begin
      osd_cmap_pend_r <= i_osd_cmap_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_osd_cmap_rd_en) begin
      osd_cmap_entry_r <= CMAP_WORD_SHIFT'(i_osd_cmap_rd_check);
    end
    if (osd_cmap_pend_r) begin
      osd_cmap_pos_r   <= cmap_data[32'(osd_cmap_entry_r)*CMAP_ENTRY_W+:POS_W];
      osd_cmap_group_r <= cmap_data[32'(osd_cmap_entry_r)*CMAP_ENTRY_W+POS_W+:GROUP_W];
    end
  end

  assign o_osd_cmap_group = osd_cmap_group_r;
  assign o_osd_cmap_pos   = osd_cmap_pos_r;

  // ===========================================================================
  // Layer sequence
  // ===========================================================================
  logic [LAYER_ADDR_W-1:0] seq_layer_addr;
  logic [ LAYER_RAM_W-1:0] layer_data;
  logic [ LAYER_RAM_W-1:0] layer_full;
  logic [ LAYER_RAM_W-1:0] layer_merged;

  assign seq_layer_addr = LAYER_ADDR_W'(32'(i_active_copy) * LAYER_WORDS + 32'(i_layer_rd_word));

  always_comb begin
    layer_merged = layer_data;
    for (int unsigned e = 0; e < 4; e++) begin
      layer_full[e*LAYER_ENTRY_W+:ROUND_W] = i_tab.wdata[16*e+tol_pkg::LAY_ROUND_LSB+:ROUND_W];
      layer_full[e*LAYER_ENTRY_W+ROUND_W+:GROUP_W] =
          i_tab.wdata[16*e+tol_pkg::LAY_GROUP_LSB+:GROUP_W];
      if (op_req_r.wstrb[2*e]) begin
        layer_merged[e*LAYER_ENTRY_W+:ROUND_W] =
            op_req_r.wdata[16*e+tol_pkg::LAY_ROUND_LSB+:ROUND_W];
      end
      if (op_req_r.wstrb[2*e+1]) begin
        layer_merged[e*LAYER_ENTRY_W+ROUND_W+:GROUP_W] =
            op_req_r.wdata[16*e+tol_pkg::LAY_GROUP_LSB+:GROUP_W];
      end
    end
  end

  tol_ram_1r1w #(
      .DEPTH(LAYER_DEPTH),
      .WIDTH(LAYER_RAM_W)
  ) u_layer (
      .i_clk    (i_clk),
      .i_rd_en  (i_layer_rd_en || op_read_layer),
      .i_rd_addr(i_layer_rd_en ? seq_layer_addr : host_layer_addr),
      .o_rd_data(layer_data),
      .i_wr_en  (direct_layer || merge_layer),
      .i_wr_addr(merge_layer ? op_layer_addr_r : req_layer_addr),
      .i_wr_data(merge_layer ? layer_merged : layer_full)
  );

  always_comb begin
    for (int unsigned e = 0; e < 4; e++) begin
      o_layer_round[e] = layer_data[e*LAYER_ENTRY_W+:ROUND_W];
      o_layer_group[e] = layer_data[e*LAYER_ENTRY_W+ROUND_W+:GROUP_W];
    end
  end

  // ===========================================================================
  // Group table, flops
  // ===========================================================================
  logic [  GROUP_W-1:0] grp_rows_r [2][G_MAX];
  logic [SLOTCNT_W-1:0] grp_slots_r[2][G_MAX];
  logic                 group_hit;

  assign group_hit = direct_group && (32'(i_tab.index) < G_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned g = 0; g < G_MAX; g++) begin
          grp_rows_r[c][g]  <= '0;
          grp_slots_r[c][g] <= '0;
        end
      end
    end else if (group_hit) begin
      if (i_tab.wstrb[0]) begin
        grp_rows_r[i_tab.copy][i_tab.index[GIDX_W-1:0]] <= i_tab.wdata[tol_pkg::GRP_ROWS_LSB+:GROUP_W];
      end
      if (i_tab.wstrb[1]) begin
        grp_slots_r[i_tab.copy][i_tab.index[GIDX_W-1:0]] <= i_tab.wdata[tol_pkg::GRP_SLOTS_LSB+:SLOTCNT_W];
      end
    end
  end

  assign o_group_rows  = (32'(i_group) < G_MAX) ? grp_rows_r[i_active_copy][i_group[GIDX_W-1:0]] : '0;
  assign o_group_slots = (32'(i_group) < G_MAX) ? grp_slots_r[i_active_copy][i_group[GIDX_W-1:0]] : '0;

  // ===========================================================================
  // Shadow group table check
  // ===========================================================================
  // One stage from the flops, so a group write seen by the swap check two
  // cycles later is already counted. The slot counts of both copies are
  // summed in balanced trees and the shadow copy is picked at the end,
  // because a chain of G_MAX adders does not fit in one cycle.
  logic                                 shadow_ok;
  logic [9:0]                           shadow_slots;
  logic                                 shadow_ok_r;
  logic [9:0]                           shadow_slots_r;
  logic [1:0][G_MAX-1:0][SLOTCNT_W-1:0] staged_slots;
  logic [1:0][      9:0]                copy_slots;

  function automatic logic [9:0] tree_sum(input logic [G_MAX-1:0][SLOTCNT_W-1:0] terms);
    logic [9:0] partial[G_MAX];
    for (int unsigned g = 0; g < G_MAX; g++) begin
      partial[g] = 10'(terms[g]);
    end
    for (int unsigned step = 1; step < G_MAX; step = step * 2) begin
      for (int unsigned g = 0; g + step < G_MAX; g = g + 2 * step) begin
        partial[g] = partial[g] + partial[g+step];
      end
    end
    return partial[0];
  endfunction

  always_comb begin
    shadow_ok = 1'b1;
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned g = 0; g < G_MAX; g++) begin
        staged_slots[c][g] = (g < 32'(i_shadow_g)) ? grp_slots_r[c][g] : '0;
      end
      copy_slots[c] = tree_sum(staged_slots[c]);
    end
    for (int unsigned g = 0; g < G_MAX; g++) begin
      logic [  GROUP_W-1:0] rows;
      logic [SLOTCNT_W-1:0] slots;
      rows  = grp_rows_r[!i_active_copy][g];
      slots = grp_slots_r[!i_active_copy][g];
      if (g < 32'(i_shadow_g)) begin
        if ((rows == '0) || (32'(rows) > NCP) || (slots < 3'd2) || (slots > 3'd5)) begin
          shadow_ok = 1'b0;
        end
      end
    end
    shadow_slots = copy_slots[!i_active_copy];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_ok_r    <= 1'b0;
      shadow_slots_r <= '0;
    end else begin
      shadow_ok_r    <= shadow_ok;
      shadow_slots_r <= shadow_slots;
    end
  end

  assign o_shadow_ok    = shadow_ok_r;
  assign o_shadow_slots = shadow_slots_r;

  // ===========================================================================
  // Host read answers
  // ===========================================================================
  // The check map, group and layer tables keep only their defined fields,
  // so the other bits of those words read back as 0.
  logic              rvalid_r;
  logic [DATA_W-1:0] rdata_r;
  logic [DATA_W-1:0] answer;

  always_comb begin
    int unsigned slot;
    slot   = 0;
    answer = '0;
    if (op_req_r.sel == tol_pkg::TAB_ROW) begin
      answer = row_old;
    end else if (op_req_r.sel == tol_pkg::TAB_CMAP) begin
      for (int unsigned e = 0; e < 4; e++) begin
        slot = 4 * 32'(op_cmap_quad_r) + e;
        answer[16*e+tol_pkg::CMAP_POS_LSB+:POS_W] = cmap_data[slot*CMAP_ENTRY_W+:POS_W];
        answer[16*e+tol_pkg::CMAP_GROUP_LSB+:GROUP_W] = cmap_data[slot*CMAP_ENTRY_W+POS_W+:GROUP_W];
      end
    end else if (op_req_r.sel == tol_pkg::TAB_LAYER) begin
      for (int unsigned e = 0; e < 4; e++) begin
        answer[16*e+tol_pkg::LAY_ROUND_LSB+:ROUND_W] = layer_data[e*LAYER_ENTRY_W+:ROUND_W];
        answer[16*e+tol_pkg::LAY_GROUP_LSB+:GROUP_W] = layer_data[e*LAYER_ENTRY_W+ROUND_W+:GROUP_W];
      end
    end else if (op_req_r.sel == tol_pkg::TAB_GROUP) begin
      if (32'(op_req_r.index) < G_MAX) begin
        answer[tol_pkg::GRP_ROWS_LSB+:GROUP_W] = grp_rows_r[op_req_r.copy][op_req_r.index[GIDX_W-1:0]];
        answer[tol_pkg::GRP_SLOTS_LSB+:SLOTCNT_W] = grp_slots_r[op_req_r.copy][op_req_r.index[GIDX_W-1:0]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else begin
      rvalid_r <= (op_state_r == OP_ACCESS) && !op_req_r.write;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((op_state_r == OP_ACCESS) && !op_req_r.write) begin
      rdata_r <= answer;
    end
  end

  assign o_tab_rvalid = rvalid_r;
  assign o_tab_rdata  = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_graph_table;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tab_valid |-> (i_tab.sel inside {tol_pkg::TAB_ROW, tol_pkg::TAB_CMAP, tol_pkg::TAB_GROUP,
                                         tol_pkg::TAB_LAYER});
  endproperty
  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tab_valid |-> ((i_tab.sel != tol_pkg::TAB_ROW) || (32'(i_tab.index) < 2 * G_MAX * NCP))
          && ((i_tab.sel != tol_pkg::TAB_CMAP) || (32'(i_tab.index) < (M_MAX + 3) / 4))
          && ((i_tab.sel != tol_pkg::TAB_GROUP) || (32'(i_tab.index) < G_MAX))
          && ((i_tab.sel != tol_pkg::TAB_LAYER) || (32'(i_tab.index) < LAYER_WORDS));
  endproperty
  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tab_valid && !o_tab_ready) |=> (i_tab_valid && $stable(
        i_tab
    ));
  endproperty
  property p_one_read_user;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(op_read_row && i_row_rd_en) && !(op_read_cmap && i_cmap_rd_en)
          && !(op_read_layer && i_layer_rd_en) && !(op_read_row && i_osd_row_rd_en)
          && !(op_read_cmap && i_osd_cmap_rd_en);
  endproperty
  // post-processing reads only while the sequencer and the message memory
  // leave the tables alone
  property p_osd_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_osd_row_rd_en && i_row_rd_en) && !(i_osd_cmap_rd_en && i_cmap_rd_en);
  endproperty
  property p_osd_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!i_osd_row_rd_en || ((32'(i_osd_row_rd_group) < G_MAX) && (32'(i_osd_row_rd_pos) < NCP)))
          && (!i_osd_cmap_rd_en || (32'(i_osd_cmap_rd_check) < M_MAX));
  endproperty
  a_osd_alone :
  assert property (p_osd_alone);
  a_osd_range :
  assert property (p_osd_range);
  a_graph_table :
  assert property (p_graph_table);
  a_index_range :
  assert property (p_index_range);
  a_request_stable :
  assert property (p_request_stable);
  property p_merge_shadow;
    @(posedge i_clk) disable iff (!i_rst_n)
      (merge_row || merge_cmap || merge_layer) |-> (op_req_r.copy != i_active_copy);
  endproperty
  a_one_read_user :
  assert property (p_one_read_user);
  a_merge_shadow :
  assert property (p_merge_shadow);

  // the tree sum against a plain count of the staged groups
  logic [9:0] counted_slots;

  always_comb begin
    counted_slots = '0;
    for (int unsigned g = 0; g < G_MAX; g++) begin
      if (g < 32'(i_shadow_g)) begin
        counted_slots = counted_slots + 10'(grp_slots_r[!i_active_copy][g]);
      end
    end
  end

  property p_shadow_sum;
    @(posedge i_clk) disable iff (!i_rst_n) shadow_slots == counted_slots;
  endproperty
  a_shadow_sum :
  assert property (p_shadow_sum);
`endif

endmodule
