// =============================================================================
// tol_graph.sv : engine tables and layer sequencer
// =============================================================================

module tol_graph #(
    parameter int unsigned TYPE         = 0,
    parameter int unsigned NCP          = tol_pkg::NCP,
    parameter int unsigned N_MAX        = tol_pkg::N_MAX,
    parameter int unsigned M_MAX        = tol_pkg::M_MAX,
    parameter int unsigned W_MAX        = tol_pkg::W_MAX,
    parameter int unsigned G_MAX        = tol_pkg::G_MAX,
    parameter int unsigned NLANE        = 2 * NCP,
    parameter int unsigned CMAP_BLOCKS  = (M_MAX + NLANE - 1) / NLANE,
    parameter int unsigned CMAP_BLOCK_W = (CMAP_BLOCKS > 1) ? $clog2(CMAP_BLOCKS) : 1,
    parameter int unsigned IDLE_MARGIN  = 8
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_run,
    // only the geometry fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::dec_cfg_t                                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                                i_active_copy,
    input  logic                                                                i_tab_valid,
    input  tol_pkg::tab_req_t                                                   i_tab,
    output logic                                                                o_tab_ready,
    output logic                                                                o_tab_rvalid,
    output logic                [tol_pkg::AXI_DATA_W-1:0]                       o_tab_rdata,
    input  logic                [   tol_pkg::GROUP_W-1:0]                       i_shadow_g,
    output logic                                                                o_shadow_ok,
    output logic                [                    9:0]                       o_shadow_slots,
    input  logic                                                                i_cmap_rd_en,
    input  logic                [       CMAP_BLOCK_W-1:0]                       i_cmap_rd_word,
    output logic                [              NLANE-1:0][tol_pkg::GROUP_W-1:0] o_cmap_group,
    output logic                [              NLANE-1:0][  tol_pkg::POS_W-1:0] o_cmap_pos,
    input  logic                                                                i_start,
    input  logic                [   tol_pkg::ROUND_W-1:0]                       i_length,
    input  logic                                                                i_done,
    output logic                                                                o_slot_valid,
    input  logic                                                                i_slot_ready,
    output tol_pkg::lane_req_t  [              NLANE-1:0]                       o_slot_lane,
    output tol_pkg::slot_info_t                                                 o_slot_info,
    input  logic                                                                i_slot_done,
    input  logic                                                                i_iter_start,
    input  tol_pkg::slot_info_t                                                 i_iter_info,
    input  logic                                                                i_iter_go,
    input  logic                                                                i_iter_cancel,
    input  logic                                                                i_iter_abort,
    input  logic                                                                i_iter_flush,
    output logic                                                                o_iter_begin,
    output logic                                                                o_iter_wait,
    output logic                                                                o_iter_issued,
    output logic                [                   15:0]                       o_iter_cycles,
    output logic                                                                o_pipe_idle,
    output logic                [                   31:0]                       o_dep_stalls,

    // post-processing reads of the active tables
    input  logic                                                     i_osd_row_rd_en,
    input  logic [       tol_pkg::GROUP_W-1:0]                       i_osd_row_rd_group,
    input  logic [         tol_pkg::POS_W-1:0]                       i_osd_row_rd_pos,
    output logic [       tol_pkg::CHECK_W-1:0]                       o_osd_row_check,
    output logic [  tol_pkg::ROW_COLS_MAX-1:0][tol_pkg::QUBIT_W-1:0] o_osd_row_cols,
    input  logic                                                     i_osd_cmap_rd_en,
    input  logic [       tol_pkg::CHECK_W-1:0]                       i_osd_cmap_rd_check,
    output logic [       tol_pkg::GROUP_W-1:0]                       o_osd_cmap_group,
    output logic [         tol_pkg::POS_W-1:0]                       o_osd_cmap_pos,
    input  logic                                                     i_col_rd_en,
    input  logic [       tol_pkg::QUBIT_W-1:0]                       i_col_rd_qubit,
    output logic [                        3:0]                       o_col_count,
    output logic [tol_pkg::COL_CHECKS_MAX-1:0][tol_pkg::CHECK_W-1:0] o_col_checks
);

  localparam int unsigned LAYER_WORDS = (G_MAX * W_MAX + 3) / 4;
  localparam int unsigned LAYER_WORD_W = (LAYER_WORDS > 1) ? $clog2(LAYER_WORDS) : 1;

  // ===========================================================================
  // Geometry of this type
  // ===========================================================================
  logic [  tol_pkg::CHECK_W:0] checks;
  logic [tol_pkg::GROUP_W-1:0] groups;

  assign checks = (TYPE == 0) ? i_cfg.m_x : i_cfg.m_z;
  assign groups = (TYPE == 0) ? i_cfg.g_x : i_cfg.g_z;

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic                                                    layer_rd_en;
  logic [       LAYER_WORD_W-1:0]                          layer_rd_word;
  logic [                    3:0][   tol_pkg::ROUND_W-1:0] layer_round;
  logic [                    3:0][   tol_pkg::GROUP_W-1:0] layer_group;
  logic [   tol_pkg::GROUP_W-1:0]                          group;
  logic [   tol_pkg::GROUP_W-1:0]                          group_rows;
  logic [ tol_pkg::SLOTCNT_W-1:0]                          group_slots;
  logic                                                    row_rd_en;
  logic                                                    row_hold;
  logic [   tol_pkg::GROUP_W-1:0]                          row_rd_group;
  logic                                                    row_rd_half;
  logic [                NCP-1:0][tol_pkg::AXI_DATA_W-1:0] row_rd_data;

  // column table beside the other tables
  logic                                                    col_request;
  logic                                                    tables_ready;
  logic                                                    tables_rvalid;
  logic [tol_pkg::AXI_DATA_W-1:0]                          tables_rdata;
  logic                                                    columns_ready;
  logic                                                    columns_rvalid;
  logic [tol_pkg::AXI_DATA_W-1:0]                          columns_rdata;

  // column table requests go to their own block, answers keep their order
  // because both blocks answer a read exactly two cycles after taking it
  assign col_request  = (i_tab.sel == tol_pkg::TAB_COL);
  assign o_tab_ready  = col_request ? columns_ready : tables_ready;
  assign o_tab_rvalid = tables_rvalid || columns_rvalid;
  assign o_tab_rdata  = columns_rvalid ? columns_rdata : tables_rdata;

  tol_graph_tables #(
      .NCP         (NCP),
      .M_MAX       (M_MAX),
      .W_MAX       (W_MAX),
      .G_MAX       (G_MAX),
      .NLANE       (NLANE),
      .CMAP_BLOCKS (CMAP_BLOCKS),
      .CMAP_BLOCK_W(CMAP_BLOCK_W),
      .LAYER_WORDS (LAYER_WORDS),
      .LAYER_WORD_W(LAYER_WORD_W)
  ) u_tables (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_active_copy      (i_active_copy),
      .i_tab_valid        (i_tab_valid && !col_request),
      .i_tab              (i_tab),
      .o_tab_ready        (tables_ready),
      .o_tab_rvalid       (tables_rvalid),
      .o_tab_rdata        (tables_rdata),
      .i_shadow_g         (i_shadow_g),
      .o_shadow_ok        (o_shadow_ok),
      .o_shadow_slots     (o_shadow_slots),
      .i_cmap_rd_en       (i_cmap_rd_en),
      .i_cmap_rd_word     (i_cmap_rd_word),
      .o_cmap_group       (o_cmap_group),
      .o_cmap_pos         (o_cmap_pos),
      .i_layer_rd_en      (layer_rd_en),
      .i_layer_rd_word    (layer_rd_word),
      .o_layer_round      (layer_round),
      .o_layer_group      (layer_group),
      .i_group            (group),
      .o_group_rows       (group_rows),
      .o_group_slots      (group_slots),
      .i_row_rd_en        (row_rd_en),
      .i_row_hold         (row_hold),
      .i_row_rd_group     (row_rd_group),
      .i_row_rd_half      (row_rd_half),
      .o_row_rd_data      (row_rd_data),
      .i_osd_row_rd_en    (i_osd_row_rd_en),
      .i_osd_row_rd_group (i_osd_row_rd_group),
      .i_osd_row_rd_pos   (i_osd_row_rd_pos),
      .o_osd_row_check    (o_osd_row_check),
      .o_osd_row_cols     (o_osd_row_cols),
      .i_osd_cmap_rd_en   (i_osd_cmap_rd_en),
      .i_osd_cmap_rd_check(i_osd_cmap_rd_check),
      .o_osd_cmap_group   (o_osd_cmap_group),
      .o_osd_cmap_pos     (o_osd_cmap_pos)
  );

  tol_graph_columns #(
      .N_MAX(N_MAX)
  ) u_columns (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active_copy (i_active_copy),
      .i_tab_valid   (i_tab_valid && col_request),
      .i_tab         (i_tab),
      .o_tab_ready   (columns_ready),
      .o_tab_rvalid  (columns_rvalid),
      .o_tab_rdata   (columns_rdata),
      .i_col_rd_en   (i_col_rd_en),
      .i_col_rd_qubit(i_col_rd_qubit),
      .o_col_count   (o_col_count),
      .o_col_checks  (o_col_checks)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // The sequencer is stopped once the engine has finished its window. Left
  // running, it holds a prefetched row word for an iteration that never
  // begins, and a host read of the active row table waits on that word until
  // the next window starts, or forever at the end of a stream.
  tol_graph_seq #(
      .NCP         (NCP),
      .N_MAX       (N_MAX),
      .W_MAX       (W_MAX),
      .G_MAX       (G_MAX),
      .NLANE       (NLANE),
      .LAYER_WORDS (LAYER_WORDS),
      .LAYER_WORD_W(LAYER_WORD_W),
      .IDLE_MARGIN (IDLE_MARGIN)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_abort        (!i_run || i_done),
      .i_length       (i_length),
      .i_n            (i_cfg.n),
      .i_m            (checks),
      .i_groups       (groups),
      .i_w            (i_cfg.w),
      .o_layer_rd_en  (layer_rd_en),
      .o_layer_rd_word(layer_rd_word),
      .i_layer_round  (layer_round),
      .i_layer_group  (layer_group),
      .o_group        (group),
      .i_group_rows   (group_rows),
      .i_group_slots  (group_slots),
      .o_row_rd_en    (row_rd_en),
      .o_row_hold     (row_hold),
      .o_row_rd_group (row_rd_group),
      .o_row_rd_half  (row_rd_half),
      .i_row_rd_data  (row_rd_data),
      .o_slot_valid   (o_slot_valid),
      .i_slot_ready   (i_slot_ready),
      .o_slot_lane    (o_slot_lane),
      .o_slot_info    (o_slot_info),
      .i_slot_done    (i_slot_done),
      .i_iter_start   (i_iter_start),
      .i_iter_info    (i_iter_info),
      .i_iter_go      (i_iter_go),
      .i_iter_cancel  (i_iter_cancel),
      .i_iter_abort   (i_iter_abort),
      .i_iter_flush   (i_iter_flush),
      .o_iter_begin   (o_iter_begin),
      .o_iter_wait    (o_iter_wait),
      .o_iter_issued  (o_iter_issued),
      .o_iter_cycles  (o_iter_cycles),
      .o_pipe_idle    (o_pipe_idle),
      .o_dep_stalls   (o_dep_stalls)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // from the done of a window to the start of the next
  logic sva_ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sva_ended_r <= 1'b0;
    end else if (i_done) begin
      sva_ended_r <= 1'b1;
    end
  end

  property p_rows_free_after_done;
    @(posedge i_clk) disable iff (!i_rst_n) sva_ended_r |-> !row_rd_en && !row_hold && !layer_rd_en;
  endproperty
  a_rows_free_after_done :
  assert property (p_rows_free_after_done);
`endif

endmodule
