// =============================================================================
// tol_msgmem_arb.sv : bank arbiter, splits operations into subsets
// =============================================================================

module tol_msgmem_arb #(
    parameter int unsigned NLANE  = tol_pkg::NLANE,
    parameter int unsigned NBANK  = NLANE,
    parameter int unsigned LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // operation intake
    input  logic                                   i_op_valid,
    output logic                                   o_op_ready,
    input  tol_msgmem_pkg::op_kind_e               i_op_kind,
    input  tol_pkg::lane_req_t         [NLANE-1:0] i_op_lane,
    input  tol_msgmem_pkg::load_data_t [NLANE-1:0] i_op_data,
    input  tol_pkg::slot_info_t                    i_op_info,
    input  tol_pkg::state_src_e                    i_op_source,
    output logic                                   o_slot_done,

    // subset issued in the previous cycle
    output logic                                               o_iss_valid,
    output tol_msgmem_pkg::op_kind_e                           o_iss_kind,
    output logic                       [NLANE-1:0]             o_iss_grant,
    output tol_pkg::lane_req_t         [NLANE-1:0]             o_iss_lane,
    output tol_msgmem_pkg::load_data_t [NLANE-1:0]             o_iss_data,
    output tol_pkg::slot_info_t                                o_iss_info,
    output tol_pkg::state_src_e                                o_iss_source,
    output logic                                               o_iss_first,
    output logic                                               o_iss_last,
    output logic                       [NBANK-1:0]             o_bank_en,
    output logic                       [NBANK-1:0][LANE_W-1:0] o_bank_lane,

    // log entry of a slot whose last subset was issued in the previous cycle
    output logic                                                    o_log_valid,
    output tol_pkg::slot_info_t                                     o_log_info,
    output logic                      [tol_msgmem_pkg::COUNT_W-1:0] o_log_count,
    output logic                      [  tol_msgmem_pkg::GAP_W-1:0] o_log_gap,
    output tol_msgmem_pkg::log_lane_t [                  NLANE-1:0] o_log_lane
);

  localparam int unsigned SUBSET_W = tol_msgmem_pkg::SUBSET_W;
  localparam int unsigned COUNT_W = tol_msgmem_pkg::COUNT_W;
  localparam int unsigned GAP_W = tol_msgmem_pkg::GAP_W;

  // ===========================================================================
  // Held operation
  // ===========================================================================
  // An operation is accepted while the arbiter is free and its first subset
  // is issued in the same cycle. Lanes left over are held here and issued
  // one subset per cycle, with o_op_ready low.
  logic                                                    busy_r;
  tol_msgmem_pkg::op_kind_e                                kind_r;
  tol_pkg::lane_req_t         [   NLANE-1:0]               lane_r;
  tol_msgmem_pkg::load_data_t [   NLANE-1:0]               data_r;
  tol_pkg::slot_info_t                                     info_r;
  tol_pkg::state_src_e                                     source_r;
  logic                       [   NLANE-1:0]               left_r;
  logic                       [SUBSET_W-1:0]               subset_r;
  logic                       [   NLANE-1:0][SUBSET_W-1:0] lane_subset_r;
  logic                       [   GAP_W-1:0]               gap_r;
  logic                       [   GAP_W-1:0]               idle_r;

  tol_msgmem_pkg::op_kind_e                                kind;
  tol_pkg::lane_req_t         [   NLANE-1:0]               lane;
  tol_msgmem_pkg::load_data_t [   NLANE-1:0]               data;
  tol_pkg::slot_info_t                                     info;
  tol_pkg::state_src_e                                     source;
  logic                       [   NLANE-1:0]               remaining;
  logic                       [SUBSET_W-1:0]               subset;
  logic                       [   GAP_W-1:0]               gap;
  logic                                                    issue;
  logic                                                    accept;

  assign issue  = busy_r || i_op_valid;
  assign accept = !busy_r && i_op_valid;
  assign subset = busy_r ? subset_r : '0;

  always_comb begin
    if (busy_r) begin
      kind   = kind_r;
      lane   = lane_r;
      data   = data_r;
      info   = info_r;
      source = source_r;
      gap    = gap_r;
    end else begin
      kind   = i_op_kind;
      lane   = i_op_lane;
      data   = i_op_data;
      info   = i_op_info;
      source = i_op_source;
      gap    = i_op_info.first_slot ? '0 : idle_r;
    end
    for (int unsigned l = 0; l < NLANE; l++) begin
      remaining[l] = busy_r ? left_r[l] : i_op_lane[l].valid;
    end
  end

  // ===========================================================================
  // One round-robin arbiter per bank
  // ===========================================================================
  logic [NBANK-1:0][NLANE-1:0] request;
  logic [NBANK-1:0][NLANE-1:0] bank_grant;
  logic [NBANK-1:0][LANE_W-1:0] bank_lane;
  logic [NBANK-1:0] bank_found;
  logic [NLANE-1:0] grant;
  logic [NLANE-1:0] requested;
  logic [NLANE-1:0] left;
  logic [NBANK-1:0] bank_more;
  logic done;

  always_comb begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned l = 0; l < NLANE; l++) begin
        request[b][l] = remaining[l] && (32'(lane[l].bank) == b);
      end
    end
  end

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    tol_rr_arbiter #(
        .NREQ(NLANE)
    ) u_arbiter (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_request    (request[b]),
        .i_advance    (issue),
        .o_grant      (bank_grant[b]),
        .o_grant_index(bank_lane[b]),
        .o_grant_valid(bank_found[b])
    );
  end

  always_comb begin
    grant     = '0;
    requested = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      grant     = grant | bank_grant[b];
      requested = requested | request[b];
    end
  end

  // A bank with two requests or more keeps the operation for another
  // subset. The last subset is found from the requests alone, so that the
  // grants are not on the path to the hold registers.
  always_comb begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      logic [NLANE-1:0] below;
      below = request[b] << 1;
      for (int unsigned step = 1; step < NLANE; step = step * 2) begin
        below = below | (below << step);
      end
      bank_more[b] = (request[b] & below) != '0;
    end
  end

  // The slot is reported done with its log entry, one cycle after its last
  // subset issued, so that no input of the arbiter reaches an output.
  assign left        = remaining & ~grant;
  assign done        = issue && (bank_more == '0);
  assign o_slot_done = o_log_valid;
  assign o_op_ready  = !busy_r;

  // ===========================================================================
  // Hold registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r   <= 1'b0;
      subset_r <= '0;
      idle_r   <= '0;
    end else begin
      busy_r   <= issue && !done;
      subset_r <= subset + 1'b1;
      if (done && kind == tol_msgmem_pkg::KIND_SLOT) begin
        idle_r <= '0;
      end else if (!issue && idle_r != '1) begin
        idle_r <= idle_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      kind_r   <= i_op_kind;
      lane_r   <= i_op_lane;
      data_r   <= i_op_data;
      info_r   <= i_op_info;
      source_r <= i_op_source;
      gap_r    <= gap;
    end
    left_r <= left;
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (grant[l]) begin
        lane_subset_r[l] <= subset;
      end
    end
  end

  // ===========================================================================
  // Issued subset
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_iss_valid <= 1'b0;
      o_bank_en   <= '0;
    end else begin
      o_iss_valid <= issue;
      o_bank_en   <= issue ? bank_found : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_iss_kind   <= kind;
    o_iss_grant  <= issue ? grant : '0;
    o_iss_lane   <= lane;
    o_iss_data   <= data;
    o_iss_info   <= info;
    o_iss_source <= source;
    o_iss_first  <= !busy_r;
    o_iss_last   <= done;
    o_bank_lane  <= bank_lane;
  end

  // ===========================================================================
  // Subset log entry
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_log_valid <= 1'b0;
    end else begin
      o_log_valid <= done && (kind == tol_msgmem_pkg::KIND_SLOT);
    end
  end

  always_ff @(posedge i_clk) begin
    o_log_info  <= info;
    o_log_count <= COUNT_W'(subset) + 1'b1;
    o_log_gap   <= gap;
    for (int unsigned l = 0; l < NLANE; l++) begin
      o_log_lane[l].valid  <= lane[l].valid;
      o_log_lane[l].bank   <= lane[l].bank;
      o_log_lane[l].addr   <= lane[l].addr;
      o_log_lane[l].subset <= (grant[l] || !busy_r) ? subset : lane_subset_r[l];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // bank loads and history of the operation being issued
  localparam int unsigned BANK_SEL_W = (NBANK > 1) ? $clog2(NBANK) : 1;

  logic [NLANE-1:0]                 valid_lanes;
  logic [NBANK-1:0][   COUNT_W-1:0] load;
  logic [ COUNT_W-1:0]              load_max;
  logic [NLANE-1:0][   COUNT_W-1:0] lane_load;
  logic [NLANE-1:0]                 served_r;
  logic [NLANE-1:0]                 served;
  logic [NLANE-1:0][  SUBSET_W-1:0] granted_at_r;
  logic [NLANE-1:0][  SUBSET_W-1:0] log_subset;
  logic [NLANE-1:0][  SUBSET_W-1:0] log_subset_r;
  logic                             bank_clash;
  logic                             route_ok;
  logic                             log_ok;

  assign served = busy_r ? served_r : '0;

  always_comb begin
    load       = '0;
    load_max   = COUNT_W'(1);
    lane_load  = '0;
    for (int unsigned l = 0; l < NLANE; l++) begin
      valid_lanes[l] = lane[l].valid;
      log_subset[l]  = grant[l] ? subset : granted_at_r[l];
      if (lane[l].valid && 32'(lane[l].bank) < NBANK) begin
        load[BANK_SEL_W'(lane[l].bank)] = load[BANK_SEL_W'(lane[l].bank)] + 1'b1;
      end
    end
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (32'(lane[l].bank) < NBANK) begin
        lane_load[l] = load[BANK_SEL_W'(lane[l].bank)];
      end
    end
    for (int unsigned b = 0; b < NBANK; b++) begin
      if (load[b] > load_max) begin
        load_max = load[b];
      end
    end
  end

  // banks of the granted lanes, before and after the issue register
  logic [NBANK-1:0] bank_taken;
  logic [NBANK-1:0] bank_used;

  always_comb begin
    bank_taken = '0;
    bank_used  = '0;
    bank_clash = 1'b0;
    route_ok   = 1'b1;
    log_ok     = 1'b1;
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (grant[l] && 32'(lane[l].bank) < NBANK) begin
        if (bank_taken[BANK_SEL_W'(lane[l].bank)]) begin
          bank_clash = 1'b1;
        end
        bank_taken[BANK_SEL_W'(lane[l].bank)] = 1'b1;
      end
      if (o_iss_grant[l] && 32'(o_iss_lane[l].bank) < NBANK) begin
        bank_used[BANK_SEL_W'(o_iss_lane[l].bank)] = 1'b1;
        if (32'(o_bank_lane[BANK_SEL_W'(o_iss_lane[l].bank)]) != l) begin
          route_ok = 1'b0;
        end
      end
      if (o_log_lane[l].valid && o_log_lane[l].subset != log_subset_r[l]) begin
        log_ok = 1'b0;
      end
    end
    if (o_bank_en != bank_used) begin
      route_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || done) begin
      served_r <= '0;
    end else if (issue) begin
      served_r <= served | grant;
    end
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (issue && grant[l]) begin
        granted_at_r[l] <= subset;
      end
    end
    log_subset_r <= log_subset;
  end

  // one lane per bank in a subset, each bank routed to its lane
  property p_bank_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) issue |-> !bank_clash;
  endproperty
  property p_bank_route;
    @(posedge i_clk) disable iff (!i_rst_n) o_iss_valid |-> route_ok;
  endproperty

  // every valid lane granted exactly once per operation
  property p_exactly_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      issue |-> ((grant & ~valid_lanes) == '0) && ((grant & served) == '0) &&
                (!done || ((served | grant) == valid_lanes));
  endproperty

  // a lane waits less than the load of its bank, an operation takes the
  // largest bank load in subsets
  property p_lane_wait;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      issue |-> lane_wait_ok(grant, subset, lane_load);
  endproperty
  property p_slot_length;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      issue |-> (COUNT_W'(subset) < load_max) && (done == (COUNT_W'(subset) == load_max - 1'b1));
  endproperty

  // the operation is held unchanged across its subsets
  property p_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (issue && !done) |=> (kind == $past(kind)) && (lane == $past(lane)) && (info == $past(info));
  endproperty

  // the log entry counts the subsets and names the subset of every lane
  property p_log;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (done && kind == tol_msgmem_pkg::KIND_SLOT)
      |=> o_log_valid && (32'(o_log_count) == 32'($past(subset)) + 1) && log_ok;
  endproperty

  function automatic logic lane_wait_ok(input logic [NLANE-1:0] granted,
                                        input logic [SUBSET_W-1:0] at,
                                        input logic [NLANE-1:0][COUNT_W-1:0] bound);
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (granted[l] && COUNT_W'(at) >= bound[l]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // every lane of an operation is served within NLANE - 1 cycles
  property p_wait_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) busy_r |-> (32'(subset_r) < NLANE);
  endproperty
  property p_progress;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) busy_r |-> (grant != '0);
  endproperty
  property p_grant_one_bank;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) issue |-> ($countones(
        grant
    ) == $countones(
        bank_found
    ));
  endproperty
  property p_bank_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) issue |-> (requested == remaining);
  endproperty
  property p_gap_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (accept && i_op_kind == tol_msgmem_pkg::KIND_SLOT && !i_op_info.first_slot)
      |-> (idle_r != '1);
  endproperty
  a_wait_bound :
  assert property (p_wait_bound);
  a_progress :
  assert property (p_progress);
  a_grant_one_bank :
  assert property (p_grant_one_bank);
  a_gap_range :
  assert property (p_gap_range);
  a_bank_in_range :
  assert property (p_bank_in_range);
  a_bank_exclusive :
  assert property (p_bank_exclusive);
  a_bank_route :
  assert property (p_bank_route);
  a_exactly_once :
  assert property (p_exactly_once);
  a_lane_wait :
  assert property (p_lane_wait);
  a_slot_length :
  assert property (p_slot_length);
  a_held :
  assert property (p_held);
  a_log :
  assert property (p_log);
`endif

endmodule
