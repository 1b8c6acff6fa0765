// =============================================================================
// tol_msgmem_arb_formal.sv : proof harness of the message memory bank arbiter
// =============================================================================

module tol_msgmem_arb_formal #(
    parameter int unsigned NLANE  = `FORMAL_NLANE,
    parameter int unsigned NBANK  = NLANE,
    parameter int unsigned LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_flush,
    input logic                                   i_op_valid,
    input tol_msgmem_pkg::op_kind_e               i_op_kind,
    input tol_pkg::lane_req_t         [NLANE-1:0] i_op_lane,
    input tol_msgmem_pkg::load_data_t [NLANE-1:0] i_op_data,
    input tol_pkg::slot_info_t                    i_op_info,
    input tol_pkg::state_src_e                    i_op_source
);

  localparam int unsigned SUBSET_W = tol_msgmem_pkg::SUBSET_W;
  localparam int unsigned COUNT_W = tol_msgmem_pkg::COUNT_W;
  localparam int unsigned GAP_W = tol_msgmem_pkg::GAP_W;

  logic                                                    op_ready;
  logic                                                    slot_done;
  logic                                                    iss_valid;
  tol_msgmem_pkg::op_kind_e                                iss_kind;
  logic                       [   NLANE-1:0]               iss_grant;
  tol_pkg::lane_req_t         [   NLANE-1:0]               iss_lane;
  tol_msgmem_pkg::load_data_t [   NLANE-1:0]               iss_data;
  tol_pkg::slot_info_t                                     iss_info;
  tol_pkg::state_src_e                                     iss_source;
  logic                                                    iss_first;
  logic                                                    iss_last;
  logic                       [   NBANK-1:0]               bank_en;
  logic                       [   NBANK-1:0][LANE_W-1:0]   bank_lane;
  logic                                                    log_valid;
  tol_pkg::slot_info_t                                     log_info;
  logic                       [ COUNT_W-1:0]               log_count;
  logic                       [   GAP_W-1:0]               log_gap;
  tol_msgmem_pkg::log_lane_t  [   NLANE-1:0]               log_lane;

  tol_msgmem_arb #(
      .NLANE(NLANE),
      .NBANK(NBANK)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_op_valid  (i_op_valid),
      .o_op_ready  (op_ready),
      .i_op_kind   (i_op_kind),
      .i_op_lane   (i_op_lane),
      .i_op_data   (i_op_data),
      .i_op_info   (i_op_info),
      .i_op_source (i_op_source),
      .o_slot_done (slot_done),
      .o_iss_valid (iss_valid),
      .o_iss_kind  (iss_kind),
      .o_iss_grant (iss_grant),
      .o_iss_lane  (iss_lane),
      .o_iss_data  (iss_data),
      .o_iss_info  (iss_info),
      .o_iss_source(iss_source),
      .o_iss_first (iss_first),
      .o_iss_last  (iss_last),
      .o_bank_en   (bank_en),
      .o_bank_lane (bank_lane),
      .o_log_valid (log_valid),
      .o_log_info  (log_info),
      .o_log_count (log_count),
      .o_log_gap   (log_gap),
      .o_log_lane  (log_lane)
  );

  // ===========================================================================
  // Reset in the first cycle, banks in range
  // ===========================================================================
  // Bank numbers are BANK_W wide for the full-size instance, so a small
  // instance must be told that a valid lane names one of its own banks.
  logic init_r = 1'b1;
  logic clear;

  assign clear = !i_rst_n || i_flush;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (i_op_lane[l].valid) begin
        assume (32'(i_op_lane[l].bank) < NBANK);
      end
    end
  end

  // ===========================================================================
  // Accepted operation
  // ===========================================================================
  logic                                 accept;
  logic                                 accepted_r;
  tol_msgmem_pkg::op_kind_e             op_kind_r;
  tol_pkg::lane_req_t       [NLANE-1:0] op_lane_r;
  tol_pkg::slot_info_t                  op_info_r;

  assign accept = i_op_valid && op_ready && !clear;

  always_ff @(posedge i_clk) begin
    accepted_r <= accept;
    if (accept) begin
      op_kind_r <= i_op_kind;
      op_lane_r <= i_op_lane;
      op_info_r <= i_op_info;
    end
  end

  // ===========================================================================
  // Bank loads of the operation on the output
  // ===========================================================================
  logic [NLANE-1:0]               lanes;
  logic [NBANK-1:0][SUBSET_W-1:0] load;
  logic [SUBSET_W-1:0]            load_max;

  always_comb begin
    load     = '0;
    load_max = SUBSET_W'(1);
    for (int unsigned l = 0; l < NLANE; l++) begin
      lanes[l] = op_lane_r[l].valid;
    end
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned l = 0; l < NLANE; l++) begin
        if (lanes[l] && 32'(op_lane_r[l].bank) == b) begin
          load[b] = load[b] + 1'b1;
        end
      end
      if (load[b] > load_max) begin
        load_max = load[b];
      end
    end
  end

  // ===========================================================================
  // Subsets seen so far
  // ===========================================================================
  logic                            pending_r;
  logic [SUBSET_W-1:0]             index_r;
  logic [SUBSET_W-1:0]             index;
  logic [   NLANE-1:0]             served_r;
  logic [   NLANE-1:0]             served;
  logic [   NLANE-1:0][SUBSET_W-1:0] grant_subset_r;

  assign index  = iss_first ? '0 : index_r;
  assign served = iss_first ? '0 : served_r;

  always_ff @(posedge i_clk) begin
    pending_r <= !clear && iss_valid && !iss_last;
    if (iss_valid) begin
      index_r  <= index + 1'b1;
      served_r <= served | iss_grant;
      for (int unsigned l = 0; l < NLANE; l++) begin
        if (iss_grant[l]) begin
          grant_subset_r[l] <= index;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [NBANK-1:0] bank_used;

  always_comb begin
    bank_used = '0;
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (iss_grant[l]) begin
        bank_used = bank_used | (NBANK'(1) << iss_lane[l].bank);
      end
    end
  end

  logic check;

  assign check = !init_r && i_rst_n;

`ifdef CHECK_BANK_EXCLUSIVE
  // one lane per bank in a subset, and the bank routed to that lane
  for (genvar l = 0; l < NLANE; l++) begin : g_exclusive
    for (genvar m = l + 1; m < NLANE; m++) begin : g_other
      always_comb begin
        if (check && iss_valid && iss_grant[l] && iss_grant[m]) begin
          a_bank_exclusive : assert (iss_lane[l].bank != iss_lane[m].bank);
        end
      end
    end
    always_comb begin
      if (check && iss_valid && iss_grant[l]) begin
        a_bank_lane : assert (32'(bank_lane[iss_lane[l].bank]) == l);
      end
    end
  end

  always_comb begin
    if (check) begin
      a_bank_enable : assert (bank_en == (iss_valid ? bank_used : '0));
    end
  end
`endif

`ifdef CHECK_EXACTLY_ONCE
  // each valid lane granted once per slot, and no slot dropped
  always_comb begin
    if (check) begin
      if (iss_valid) begin
        a_valid_lanes : assert ((iss_grant & ~lanes) == '0);
        a_once : assert ((iss_grant & served) == '0);
        a_all : assert (!iss_last || (served | iss_grant) == lanes);
        a_started : assert (iss_first == accepted_r);
      end
      a_issued : assert (!accepted_r || (iss_valid && iss_first));
      a_continued : assert (!pending_r || (iss_valid && !iss_first));
      a_ready : assert (op_ready == !(iss_valid && !iss_last));
    end
  end
`endif

`ifdef CHECK_WAIT_BOUND
  // lane served within the load of its bank, slot within the largest load
  for (genvar l = 0; l < NLANE; l++) begin : g_wait
    always_comb begin
      if (check && iss_valid && iss_grant[l]) begin
        a_lane_wait : assert (index < load[op_lane_r[l].bank]);
      end
    end
  end

  always_comb begin
    if (check && iss_valid) begin
      a_slot_length : assert (index < load_max && iss_last == (index == load_max - 1'b1));
    end
  end

  // strengthening: a bank with lanes left is used in every subset
  for (genvar b = 0; b < NBANK; b++) begin : g_bank_busy
    logic [SUBSET_W-1:0] done_count;

    always_comb begin
      done_count = '0;
      for (int unsigned l = 0; l < NLANE; l++) begin
        if (served[l] && 32'(op_lane_r[l].bank) == b) begin
          done_count = done_count + 1'b1;
        end
      end
    end

    always_comb begin
      if (check && iss_valid) begin
        a_bank_busy : assert (bank_used[b] == (load[b] > index));
        a_bank_done : assert (done_count == ((load[b] > index) ? index : load[b]));
      end
    end
  end
`endif

`ifdef CHECK_HELD
  // the operation reaches every subset unchanged
  always_comb begin
    if (check && iss_valid) begin
      a_held : assert (iss_kind == op_kind_r && iss_lane == op_lane_r && iss_info == op_info_r);
    end
  end
`endif

`ifdef CHECK_LOG
  // the log entry names the subset of every lane, and the slot is done with
  // it, one cycle after its last subset issued
  always_comb begin
    if (check) begin
      a_log_when : assert (log_valid == (iss_valid && iss_last &&
                                         iss_kind == tol_msgmem_pkg::KIND_SLOT));
      a_done_when : assert (slot_done == (iss_valid && iss_last &&
                                          iss_kind == tol_msgmem_pkg::KIND_SLOT));
      if (log_valid) begin
        a_log_count : assert (32'(log_count) == 32'(index) + 1);
      end
    end
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_log
    always_comb begin
      if (check && log_valid && lanes[l]) begin
        a_log_subset : assert (log_lane[l].subset == (iss_grant[l] ? index : grant_subset_r[l]));
        a_log_lane :
        assert (log_lane[l].valid && log_lane[l].bank == op_lane_r[l].bank &&
                log_lane[l].addr == op_lane_r[l].addr);
      end
    end
  end
`endif

endmodule
