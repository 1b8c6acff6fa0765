// =============================================================================
// tol_cnp.sv : check processors and result FIFO of one engine
// =============================================================================

module tol_cnp #(
    parameter int unsigned NCP       = tol_pkg::NCP,
    parameter int unsigned NLANE     = 2 * NCP,
    parameter int unsigned RES_EDGES = tol_pkg::RES_EDGES
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    // only the check rule and ALPHA are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::dec_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // from tol_vnp
    input logic                [NLANE-1:0]      i_cnp_valid,
    input tol_pkg::msg_t       [NLANE-1:0]      i_cnp_q,
    input logic                [NLANE-1:0]      i_cnp_hd,
    input logic                [NLANE-1:0][7:0] i_cnp_mag,
    // the lane valid field repeats i_cnp_valid
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::lane_req_t  [NLANE-1:0]      i_cnp_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input tol_pkg::slot_info_t                  i_cnp_info,
    input logic                                 i_cnp_subset_last,
    input logic                [  NCP-1:0]      i_cnp_det,

    // result FIFO heads, popped at the end of a layer's write phase
    output logic          [NCP-1:0]                o_res_valid,
    output tol_pkg::msg_t [NCP-1:0][RES_EDGES-1:0] o_res_msg,
    input  logic                                   i_res_pop,

    // row status
    output logic                [NCP-1:0] o_row_valid,
    output logic                [NCP-1:0] o_row_unsat,
    output tol_pkg::cand_t      [NCP-1:0] o_row_cand,
    output tol_pkg::slot_info_t           o_row_info
);

  // ===========================================================================
  // Latencies, counted from the cycle of the row's last input
  // ===========================================================================
  localparam int unsigned CAPTURE_LATENCY = 1;
  localparam int unsigned LINK_LATENCY = 2;
  localparam int unsigned STATUS_LATENCY = CAPTURE_LATENCY + $clog2(RES_EDGES);
  localparam int unsigned MSG_LATENCY = CAPTURE_LATENCY + LINK_LATENCY * (RES_EDGES - 2) + 1;
  localparam int unsigned FIFO_LATENCY = 2;
  localparam int unsigned CNP_LATENCY = MSG_LATENCY + FIFO_LATENCY;

  // ===========================================================================
  // Result FIFO size
  // ===========================================================================
  // A row enters CNP_LATENCY after its last input and leaves at the end of its
  // write phase, less than RW_LATENCY later. Rows are at least two cycles
  // apart, so RW_LATENCY / 2 entries and a margin cover every row in flight.
  localparam int unsigned RES_DEPTH = tol_pkg::RW_LATENCY / 2 + 4;
  localparam int unsigned PTR_W = $clog2(RES_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned RES_W = NCP * RES_EDGES * tol_pkg::MSG_W;
  localparam int unsigned SLOT_W = $bits(i_cnp_info.slot);

  typedef tol_pkg::msg_t [NCP-1:0][RES_EDGES-1:0] res_t;

  // ===========================================================================
  // Row strobes
  // ===========================================================================
  logic                   row_done;
  logic [MSG_LATENCY-1:0] done_pipe_r;
  logic                   status_strobe;
  logic                   push;

  assign row_done = i_cnp_subset_last && i_cnp_info.last_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_pipe_r <= '0;
    end else begin
      done_pipe_r <= MSG_LATENCY'({done_pipe_r, row_done});
    end
  end

  assign status_strobe = done_pipe_r[STATUS_LATENCY-1];
  assign push          = done_pipe_r[MSG_LATENCY-1];

  // ===========================================================================
  // Check processors
  // ===========================================================================
  tol_pkg::cand_t [NLANE-1:0]                lane_cand;
  logic           [  NCP-1:0]                row_any;
  logic           [  NCP-1:0]                row_unsat;
  tol_pkg::cand_t [  NCP-1:0]                row_cand;
  tol_pkg::msg_t  [  NCP-1:0][RES_EDGES-1:0] row_msg;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      lane_cand[l].mag      = i_cnp_mag[l];
      lane_cand[l].variable = i_cnp_lane[l].variable;
      lane_cand[l].bank     = i_cnp_lane[l].bank;
      lane_cand[l].addr     = i_cnp_lane[l].addr;
    end
  end

  for (genvar k = 0; k < NCP; k++) begin : g_row
    tol_cnp_row #(
        .EDGES         (RES_EDGES),
        .SLOT_W        (SLOT_W),
        .STATUS_LATENCY(STATUS_LATENCY),
        .MSG_LATENCY   (MSG_LATENCY)
    ) u_row (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_sum_product(i_cfg.sum_product),
        .i_alpha      (i_cfg.alpha),
        .i_valid      (i_cnp_valid[2*k+1:2*k]),
        .i_q          (i_cnp_q[2*k+1:2*k]),
        .i_hd         (i_cnp_hd[2*k+1:2*k]),
        .i_cand       (lane_cand[2*k+1:2*k]),
        .i_slot       (i_cnp_info.slot),
        .i_meas       (i_cnp_info.meas),
        .i_det        (i_cnp_det[k]),
        .i_done       (row_done),
        .o_row_any    (row_any[k]),
        .o_row_unsat  (row_unsat[k]),
        .o_row_cand   (row_cand[k]),
        .o_msg        (row_msg[k])
    );
  end

  // ===========================================================================
  // Row status
  // ===========================================================================
  tol_cnp_delay #(
      .WIDTH($bits(tol_pkg::slot_info_t)),
      .DEPTH(STATUS_LATENCY)
  ) u_info_wait (
      .i_clk (i_clk),
      .i_data(i_cnp_info),
      .o_data(o_row_info)
  );

  assign o_row_valid = status_strobe ? row_any : '0;
  assign o_row_unsat = status_strobe ? (row_any & row_unsat) : '0;
  assign o_row_cand  = row_cand;

  // ===========================================================================
  // Result FIFO
  // ===========================================================================
  // One RAM word holds the row of every processor. The RAM is read every
  // cycle at the head the next cycle will show, so a pop moves the head at
  // once. A pushed row is counted one cycle after its write, when the RAM can
  // first return it.
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic               push_late_r;
  logic               pop;
  logic [  RES_W-1:0] res_word;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == RES_DEPTH - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign pop        = i_res_pop && (level_r != '0);
  assign rd_ptr_nxt = pop ? next_ptr(rd_ptr_r) : rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      level_r     <= '0;
      push_late_r <= 1'b0;
    end else begin
      wr_ptr_r    <= push ? next_ptr(wr_ptr_r) : wr_ptr_r;
      rd_ptr_r    <= rd_ptr_nxt;
      level_r     <= level_r + LEVEL_W'(push_late_r) - LEVEL_W'(pop);
      push_late_r <= push;
    end
  end

  tol_ram_1r1w #(
      .DEPTH(RES_DEPTH),
      .WIDTH(RES_W)
  ) u_results (
      .i_clk    (i_clk),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_ptr_nxt),
      .o_rd_data(res_word),
      .i_wr_en  (push && i_rst_n),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data({row_msg})
  );

  assign o_res_valid = (level_r != '0) ? '1 : '0;
  assign o_res_msg   = res_t'(res_word);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (CNP_LATENCY > tol_pkg::CNP_LATENCY_MAX) begin : g_bad_latency
    $fatal(
        1,
        "tol_cnp: CNP_LATENCY %0d exceeds CNP_LATENCY_MAX %0d",
        CNP_LATENCY,
        tol_pkg::CNP_LATENCY_MAX
    );
  end

  if (2 * (1 << SLOT_W) < RES_EDGES) begin : g_bad_edges
    $fatal(1, "tol_cnp: RES_EDGES %0d beyond the slot field", RES_EDGES);
  end

`ifndef SYNTHESIS
  logic head_held;
  res_t head_last_r;

  assign head_held = (level_r != '0) && !i_res_pop;

  always_ff @(posedge i_clk) begin
    head_last_r <= o_res_msg;
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      push |-> (32'(level_r) + 32'(push_late_r) < RES_DEPTH);
  endproperty
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_res_pop |-> (level_r != '0);
  endproperty
  property p_head_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) head_held |=> o_res_msg == head_last_r;
  endproperty
  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) row_done |-> ##CNP_LATENCY level_r != '0;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_head_hold :
  assert property (p_head_hold);
  a_latency :
  assert property (p_latency);
`endif

endmodule
