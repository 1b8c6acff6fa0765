// =============================================================================
// tol_window_queue.sv : budget limit over windows queued behind decode
// =============================================================================

module tol_window_queue (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  logic                        i_restart,
    input  logic [  tol_pkg::SEQ_W-1:0] i_base,
    input  logic [ tol_pkg::SLOT_W-1:0] i_base_slot,
    input  logic [  tol_pkg::SEQ_W-1:0] i_closed,
    input  logic [tol_pkg::CYCLE_W-1:0] i_stamp      [tol_pkg::RING_ROUNDS],
    input  logic [tol_pkg::ROUND_W-1:0] i_w,
    input  logic [tol_pkg::ROUND_W-1:0] i_c,
    input  logic [                15:0] i_bound,
    input  logic [                15:0] i_zero_cost,
    input  logic                        i_drain_valid,
    input  logic [  tol_pkg::SEQ_W-1:0] i_drain_end,
    input  logic [tol_pkg::CYCLE_W-1:0] i_deadline,
    output logic [tol_pkg::CYCLE_W-1:0] o_queue_limit
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned COUNT_W = $clog2(ROUNDS + 1);

  // ===========================================================================
  // Scan
  // ===========================================================================
  // One queued window is examined per cycle, q = 1, 2, ... while its last
  // round has closed and it is an ordinary window. A full scan takes at most
  // 24 steps plus the three-stage pipeline, so the published limit is at most
  // 28 cycles old, or older by the scan in progress after a window start.
  // Scans repeat back to back.
  logic               active_r;
  logic [  SEQ_W-1:0] last_round_r;
  logic [  SEQ_W-1:0] base_r;
  logic [ SLOT_W-1:0] slot_r;
  logic [CYCLE_W-1:0] offset_r;
  logic [COUNT_W-1:0] count_r;
  logic               queued;
  logic               ordinary;
  logic               step;
  logic               begin_scan;
  logic               finish;
  logic [  SEQ_W-1:0] base_first;
  logic [  SEQ_W-1:0] last_first;
  logic [   SLOT_W:0] slot_sum;
  logic [   SLOT_W:0] slot_first_sum;
  logic [ SLOT_W-1:0] slot_step;
  logic [ SLOT_W-1:0] slot_first;
  logic               pipe_busy;

  function automatic logic [SLOT_W-1:0] slot_wrap(input logic [SLOT_W:0] sum);
    return (32'(sum) >= ROUNDS) ? SLOT_W'(32'(sum) - ROUNDS) : SLOT_W'(sum);
  endfunction

  assign base_first     = i_base;
  assign last_first     = i_base + SEQ_W'(i_w) - 1'b1;
  assign slot_first_sum = (SLOT_W + 1)'(i_base_slot) + (SLOT_W + 1)'(i_w) - 1'b1;
  assign slot_first     = slot_wrap(slot_first_sum);
  assign slot_sum       = (SLOT_W + 1)'(slot_r) + (SLOT_W + 1)'(i_c);
  assign slot_step      = slot_wrap(slot_sum);

  assign queued         = $signed(last_round_r - i_closed) < 0;
  assign ordinary       = !i_drain_valid || ($signed(i_drain_end - base_r) > $signed(SEQ_W'(i_w)));
  assign step           = active_r && queued && ordinary && (32'(count_r) < ROUNDS);
  assign finish         = active_r && !step;
  assign begin_scan     = !active_r && !pipe_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_restart) begin
      active_r <= 1'b0;
    end else if (begin_scan) begin
      active_r <= 1'b1;
    end else if (finish) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (begin_scan) begin
      last_round_r <= last_first;
      base_r       <= base_first;
      slot_r       <= slot_first;
      offset_r     <= CYCLE_W'(i_bound) - CYCLE_W'(i_zero_cost);
      count_r      <= '0;
    end else if (step) begin
      last_round_r <= last_round_r + SEQ_W'(i_c);
      base_r       <= base_r + SEQ_W'(i_c);
      slot_r       <= slot_step;
      offset_r     <= offset_r - CYCLE_W'(i_zero_cost);
      count_r      <= count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Deadline pipeline
  // ===========================================================================
  logic               stamp_valid_r;
  logic [CYCLE_W-1:0] stamp_r;
  logic [CYCLE_W-1:0] stamp_offset_r;
  logic               limit_valid_r;
  logic [CYCLE_W-1:0] limit_r;
  logic               done_r;
  logic               found_r;
  logic [CYCLE_W-1:0] min_r;
  logic [CYCLE_W-1:0] queue_limit_r;
  logic               earlier;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_restart) begin
      stamp_valid_r <= 1'b0;
      limit_valid_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      stamp_valid_r <= step;
      limit_valid_r <= stamp_valid_r;
      done_r        <= finish || (done_r && (stamp_valid_r || limit_valid_r));
    end
  end

  always_ff @(posedge i_clk) begin
    stamp_r        <= i_stamp[slot_r];
    stamp_offset_r <= offset_r;
    limit_r        <= stamp_r + stamp_offset_r;
  end

  // Deadlines are compared as differences, so the cycle counter may wrap.
  assign earlier   = $signed(limit_r - min_r) < 0;
  assign pipe_busy = stamp_valid_r || limit_valid_r || done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_restart || begin_scan) begin
      found_r <= 1'b0;
      min_r   <= '0;
    end else if (limit_valid_r && (!found_r || earlier)) begin
      found_r <= 1'b1;
      min_r   <= limit_r;
    end
  end

  // Cycle numbers wrap, so no value means "no limit". With no window queued
  // the window's own deadline is passed on, which adds no constraint.
  logic queue_found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      queue_found_r <= 1'b0;
      queue_limit_r <= '0;
    end else if (done_r && !stamp_valid_r && !limit_valid_r) begin
      queue_found_r <= found_r;
      queue_limit_r <= min_r;
    end
  end

  assign o_queue_limit = queue_found_r ? queue_limit_r : i_deadline;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_slot_range;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(slot_r) < ROUNDS;
  endproperty
  property p_base_slot;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(i_base_slot) < ROUNDS;
  endproperty
  property p_scan_length;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(count_r) <= ROUNDS;
  endproperty
  a_slot_range :
  assert property (p_slot_range);
  a_base_slot :
  assert property (p_base_slot);
  a_scan_length :
  assert property (p_scan_length);
`endif

endmodule
