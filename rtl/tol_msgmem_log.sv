// =============================================================================
// tol_msgmem_log.sv : subset log and write replay
// =============================================================================

module tol_msgmem_log #(
    parameter int unsigned NLANE     = tol_pkg::NLANE,
    parameter int unsigned LOG_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // entry of a slot whose last subset was issued in the previous cycle
    input logic                                                    i_log_valid,
    input tol_pkg::slot_info_t                                     i_log_info,
    input logic                      [tol_msgmem_pkg::COUNT_W-1:0] i_log_count,
    input logic                      [  tol_msgmem_pkg::GAP_W-1:0] i_log_gap,
    input tol_msgmem_pkg::log_lane_t [                  NLANE-1:0] i_log_lane,

    // write replay
    output logic                [NLANE-1:0] o_wr_replay,
    output tol_pkg::slot_info_t             o_wr_info,
    output logic                            o_wr_subset_last,

    // replayed subset at the write stage, VNP_WR_LATENCY after the replay
    output logic                                               o_ws_valid,
    output tol_msgmem_pkg::bank_addr_t [            NLANE-1:0] o_ws_addr,
    output logic                                               o_ws_first,
    output logic                                               o_ws_last,
    output logic                       [tol_pkg::MSGADR_W-1:0] o_ws_msg_addr,
    output logic                                               o_ws_iter_end,
    output logic                                               o_ws_run_first
);

  localparam int unsigned COUNT_W = tol_msgmem_pkg::COUNT_W;
  localparam int unsigned GAP_W = tol_msgmem_pkg::GAP_W;
  localparam int unsigned SUBSET_W = tol_msgmem_pkg::SUBSET_W;
  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);

  // The write phase starts RW_LATENCY cycles after the layer's last issue.
  // The entry arrives one cycle after that issue and the replay step is
  // registered once more before it leaves.
  localparam int unsigned LAYER_DELAY = tol_pkg::RW_LATENCY - 2;
  localparam int unsigned WS_DELAY = tol_pkg::VNP_WR_LATENCY;

  typedef struct packed {
    tol_pkg::slot_info_t                   info;
    logic [COUNT_W-1:0]                    count;
    logic [GAP_W-1:0]                      gap;
    tol_msgmem_pkg::log_lane_t [NLANE-1:0] lane;
  } entry_t;

  // ===========================================================================
  // Log RAM
  // ===========================================================================
  logic   [PTR_W:0] wr_ptr_r;
  logic   [PTR_W:0] rd_ptr_r;
  logic   [PTR_W:0] level;
  logic             rd_issue;
  entry_t           write_entry;
  entry_t           ram_entry;

  assign level             = wr_ptr_r - rd_ptr_r;
  assign write_entry.info  = i_log_info;
  assign write_entry.count = i_log_count;
  assign write_entry.gap   = i_log_gap;
  assign write_entry.lane  = i_log_lane;

  tol_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_log (
      .i_clk    (i_clk),
      .i_rd_en  (rd_issue && i_rst_n),
      .i_rd_addr(rd_ptr_r[PTR_W-1:0]),
      .o_rd_data(ram_entry),
      .i_wr_en  (i_log_valid && i_rst_n),
      .i_wr_addr(wr_ptr_r[PTR_W-1:0]),
      .i_wr_data(write_entry)
  );

  // ===========================================================================
  // Layer ends, delayed to the start of their write phase
  // ===========================================================================
  logic [LAYER_DELAY-1:0] end_line_r;
  logic                   start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      end_line_r <= '0;
    end else begin
      end_line_r <= {end_line_r[LAYER_DELAY-2:0], i_log_valid && i_log_info.last_slot};
    end
  end

  assign start = end_line_r[LAYER_DELAY-1];

  // ===========================================================================
  // Replay
  // ===========================================================================
  // A slot's entry is used straight from the RAM output in its first replay
  // cycle, and the next entry is read in the same cycle, so that a slot of
  // one subset can follow another without a gap. Idle cycles logged between
  // the slots of a layer are replayed too.
  logic                  active_r;
  logic                  fresh_r;
  logic                  ram_valid_r;
  entry_t                cur_r;
  logic   [SUBSET_W-1:0] subset_r;
  logic   [   GAP_W-1:0] gap_r;
  logic                  running;
  logic                  use_fresh;
  entry_t                entry;
  logic   [   GAP_W-1:0] gap_left;
  logic   [SUBSET_W-1:0] subset;
  logic                  step;
  logic                  last;
  logic                  consume;
  logic   [   NLANE-1:0] mask;

  assign running   = start || active_r;
  assign use_fresh = start || fresh_r;
  assign entry     = use_fresh ? ram_entry : cur_r;
  assign gap_left  = use_fresh ? entry.gap : gap_r;
  assign subset    = use_fresh ? '0 : subset_r;
  assign step      = running && (gap_left == '0);
  assign last      = step && (COUNT_W'(subset) + 1'b1 == entry.count);
  assign consume   = running && use_fresh;
  assign rd_issue  = (!ram_valid_r || consume) && (rd_ptr_r != wr_ptr_r);

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      mask[l] = step && entry.lane[l].valid && (entry.lane[l].subset == subset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_valid_r <= 1'b0;
      active_r    <= 1'b0;
      fresh_r     <= 1'b0;
      subset_r    <= '0;
      gap_r       <= '0;
    end else begin
      if (i_log_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_valid_r <= rd_issue || (ram_valid_r && !consume);
      if (running) begin
        if (!step) begin
          gap_r    <= gap_left - 1'b1;
          subset_r <= '0;
          fresh_r  <= 1'b0;
          active_r <= 1'b1;
        end else if (last) begin
          fresh_r  <= !entry.info.last_slot;
          active_r <= !entry.info.last_slot;
        end else begin
          subset_r <= subset + 1'b1;
          fresh_r  <= 1'b0;
          active_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume) begin
      cur_r <= ram_entry;
    end
  end

  // ===========================================================================
  // Replay outputs and the write stage
  // ===========================================================================
  logic                                               ws_valid_r[WS_DELAY+1];
  tol_msgmem_pkg::bank_addr_t [            NLANE-1:0] ws_addr_r [WS_DELAY+1];
  logic                                               ws_first_r[WS_DELAY+1];
  logic                                               ws_last_r [WS_DELAY+1];
  logic                       [tol_pkg::MSGADR_W-1:0] ws_msg_r  [WS_DELAY+1];
  logic                                               ws_end_r  [WS_DELAY+1];
  logic                                               ws_run_r  [WS_DELAY+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_wr_replay      <= '0;
      o_wr_subset_last <= 1'b0;
      for (int unsigned d = 0; d <= WS_DELAY; d++) begin
        ws_valid_r[d] <= 1'b0;
      end
    end else begin
      o_wr_replay      <= mask;
      o_wr_subset_last <= last;
      ws_valid_r[0]    <= step;
      for (int unsigned d = 1; d <= WS_DELAY; d++) begin
        ws_valid_r[d] <= ws_valid_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_info <= entry.info;
    for (int unsigned l = 0; l < NLANE; l++) begin
      ws_addr_r[0][l].bank <= entry.lane[l].bank;
      ws_addr_r[0][l].addr <= entry.lane[l].addr;
    end
    ws_first_r[0] <= (subset == '0);
    ws_last_r[0]  <= last;
    ws_msg_r[0]   <= entry.info.msg_addr;
    ws_end_r[0]   <= entry.info.iter_last && entry.info.last_slot;
    ws_run_r[0]   <= entry.info.run_first;
    for (int unsigned d = 1; d <= WS_DELAY; d++) begin
      ws_addr_r[d]  <= ws_addr_r[d-1];
      ws_first_r[d] <= ws_first_r[d-1];
      ws_last_r[d]  <= ws_last_r[d-1];
      ws_msg_r[d]   <= ws_msg_r[d-1];
      ws_end_r[d]   <= ws_end_r[d-1];
      ws_run_r[d]   <= ws_run_r[d-1];
    end
  end

  // the step leaves the replay registers at the cycle of o_wr_replay
  assign o_ws_valid     = ws_valid_r[WS_DELAY];
  assign o_ws_addr      = ws_addr_r[WS_DELAY];
  assign o_ws_first     = ws_first_r[WS_DELAY];
  assign o_ws_last      = ws_last_r[WS_DELAY];
  assign o_ws_msg_addr  = ws_msg_r[WS_DELAY];
  assign o_ws_iter_end  = ws_end_r[WS_DELAY];
  assign o_ws_run_first = ws_run_r[WS_DELAY];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_log_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_log_valid |-> (32'(level) < LOG_DEPTH);
  endproperty
  // write phases never overlap, so a layer starts only when the last is done
  property p_no_overlap;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) start |-> !active_r;
  endproperty
  property p_entry_ready;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) consume |-> ram_valid_r;
  endproperty
  property p_layer_first;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) start |-> ram_entry.info.first_slot;
  endproperty
  property p_first_no_gap;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) start |-> (ram_entry.gap == '0);
  endproperty
  a_log_room :
  assert property (p_log_room);
  a_no_overlap :
  assert property (p_no_overlap);
  a_entry_ready :
  assert property (p_entry_ready);
  a_layer_first :
  assert property (p_layer_first);
  a_first_no_gap :
  assert property (p_first_no_gap);
`endif

endmodule
