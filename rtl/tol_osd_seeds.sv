// =============================================================================
// tol_osd_seeds.sv : seed capture during the sweep of tol_osd
// =============================================================================

module tol_osd_seeds #(
    parameter int unsigned NCP     = tol_pkg::NCP,
    parameter int unsigned DEPTH   = tol_pkg::OSD_VARS,
    parameter int unsigned CHECKS  = tol_pkg::OSD_CHECKS,
    parameter int unsigned COUNT_W = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_capture,
    input  logic [tol_pkg::ROUND_W-1:0] i_commit,
    input  logic [             NCP-1:0] i_row_valid,
    input  logic [             NCP-1:0] i_row_unsat,
    input  logic [tol_pkg::ROUND_W-1:0] i_row_round,
    input  logic [tol_pkg::GROUP_W-1:0] i_row_group,
    output logic [         COUNT_W-1:0] o_count,
    input  logic                        i_next,
    output logic [tol_pkg::GROUP_W-1:0] o_group,
    output logic [  tol_pkg::POS_W-1:0] o_pos,
    output logic [tol_pkg::ROUND_W-1:0] o_round
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned POS_W = tol_pkg::POS_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned POP_W = $clog2(NCP + 1);
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam int unsigned COUNT_MAX = CHECKS + 1;

  // one layer with at least one seed
  typedef struct packed {
    logic [NCP-1:0]     mask;
    logic [GROUP_W-1:0] group;
    logic [ROUND_W-1:0] round;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  if (COUNT_MAX >= (1 << COUNT_W) || NCP > (1 << POS_W)) begin : g_bad_size
    $fatal(1, "tol_osd_seeds: COUNT_W %0d or POS_W too small", COUNT_W);
  end

  localparam int unsigned TREE = 1 << $clog2(NCP);

  // adder tree, so the depth grows with the log of NCP
  function automatic logic [POP_W-1:0] popcount(input logic [NCP-1:0] bits);
    logic [POP_W-1:0] sum[TREE];
    for (int unsigned k = 0; k < TREE; k++) begin
      sum[k] = (k < NCP) ? POP_W'(bits[k]) : '0;
    end
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        sum[k] = sum[2*k] + sum[2*k+1];
      end
    end
    return sum[0];
  endfunction

  // ===========================================================================
  // Capture
  // ===========================================================================
  // Every layer's rows arrive in one cycle. A layer with a seed is kept
  // whole, so capture needs no compaction and keeps the sweep's order.
  logic                  strobe_r;
  record_t               capture_r;
  logic    [LEVEL_W-1:0] records_r;
  logic    [COUNT_W-1:0] count_r;
  logic    [  SUM_W-1:0] count_sum;
  logic                  record_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      strobe_r <= 1'b0;
    end else begin
      strobe_r <= i_capture && (|(i_row_valid & i_row_unsat)) && (i_row_round < i_commit);
    end
  end

  always_ff @(posedge i_clk) begin
    capture_r.mask  <= i_row_valid & i_row_unsat;
    capture_r.group <= i_row_group;
    capture_r.round <= i_row_round;
  end

  assign count_sum = SUM_W'(count_r) + SUM_W'(popcount(capture_r.mask));
  assign record_wr = strobe_r && (32'(records_r) < DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      records_r <= '0;
      count_r   <= '0;
    end else if (strobe_r) begin
      records_r <= record_wr ? records_r + 1'b1 : records_r;
      count_r   <= (32'(count_sum) > COUNT_MAX) ? COUNT_W'(COUNT_MAX) : COUNT_W'(count_sum);
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Extraction, one seed a cycle
  // ===========================================================================
  // The record RAM is read every cycle at the pointer the next cycle will
  // hold, so its output is the current record without a wait.
  logic    [   PTR_W-1:0] read_ptr_r;
  logic    [   PTR_W-1:0] read_ptr_nxt;
  logic    [     NCP-1:0] left_r;
  logic                   left_valid_r;
  record_t                record;
  logic    [     NCP-1:0] mask;
  logic    [     NCP-1:0] first;
  logic    [     NCP-1:0] rest;
  logic    [RECORD_W-1:0] record_word;

  assign record = record_t'(record_word);
  assign mask   = left_valid_r ? left_r : record.mask;
  assign first  = mask & (~mask + 1'b1);
  assign rest   = mask & ~first;

  always_comb begin
    o_pos = '0;
    for (int unsigned k = 0; k < NCP; k++) begin
      if (first[k]) begin
        o_pos = POS_W'(k);
      end
    end
  end

  assign o_group      = record.group;
  assign o_round      = record.round;
  assign read_ptr_nxt = (i_next && (rest == '0)) ? read_ptr_r + 1'b1 : read_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_ptr_r   <= '0;
      left_valid_r <= 1'b0;
    end else if (i_next) begin
      read_ptr_r   <= read_ptr_nxt;
      left_valid_r <= (rest != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_next) begin
      left_r <= rest;
    end
  end

  tol_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(read_ptr_nxt),
      .o_rd_data(record_word),
      .i_wr_en  (record_wr),
      .i_wr_addr(PTR_W'(records_r)),
      .i_wr_data(capture_r)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_take_stored;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_next |-> (mask != '0);
  endproperty
  property p_records_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(records_r) <= DEPTH;
  endproperty
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= COUNT_MAX;
  endproperty
  property p_no_capture_while_taking;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_next |-> !strobe_r;
  endproperty
  a_take_stored :
  assert property (p_take_stored);
  a_records_bound :
  assert property (p_records_bound);
  a_count_bound :
  assert property (p_count_bound);
  a_no_capture_while_taking :
  assert property (p_no_capture_while_taking);
`endif

endmodule
