// =============================================================================
// tol_window_start.sv : window start, drain point and window in decode
// =============================================================================

module tol_window_start #(
    parameter int unsigned W_MAX = tol_pkg::W_MAX
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_run,
    input  logic                            i_idle,
    input  logic                            i_hold,
    input  logic                            i_drain,
    input  logic [    tol_pkg::CYCLE_W-1:0] i_drain_stamp,
    input  logic [      tol_pkg::SEQ_W-1:0] i_created,
    input  logic [      tol_pkg::SEQ_W-1:0] i_closed,
    input  logic [    tol_pkg::CYCLE_W-1:0] i_stamp        [tol_pkg::RING_ROUNDS],
    input  logic [tol_pkg::RING_ROUNDS-1:0] i_erased,
    input  logic [    tol_pkg::ROUND_W-1:0] i_w,
    input  logic [    tol_pkg::ROUND_W-1:0] i_c,
    input  logic [                    15:0] i_bound,
    input  logic [    tol_pkg::CYCLE_W-1:0] i_cycle,
    input  logic                            i_release,
    input  logic                            i_record_done,
    output logic                            o_start,
    output logic [    tol_pkg::ROUND_W-1:0] o_length,
    output logic [      tol_pkg::SEQ_W-1:0] o_base,
    output logic [     tol_pkg::SLOT_W-1:0] o_base_slot,
    output logic                            o_first,
    output logic [      tol_pkg::SEQ_W-1:0] o_end,
    output logic                            o_drain_valid,
    output logic [      tol_pkg::SEQ_W-1:0] o_drain_end,
    output logic                            o_drain_done,
    output logic [      tol_pkg::SEQ_W-1:0] o_window_base,
    output logic [     tol_pkg::SLOT_W-1:0] o_window_slot,
    output logic [    tol_pkg::ROUND_W-1:0] o_window_length,
    output logic [    tol_pkg::ROUND_W-1:0] o_window_commit,
    output logic                            o_window_final,
    output logic [    tol_pkg::CYCLE_W-1:0] o_window_stamp,
    output logic [    tol_pkg::CYCLE_W-1:0] o_deadline,
    output logic [    tol_pkg::ROUND_W-1:0] o_erased,
    output logic                            o_walk_busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;

  function automatic logic later(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) > 0;
  endfunction

  // ===========================================================================
  // Drain point
  // ===========================================================================
  logic               drain_valid_r;
  logic [  SEQ_W-1:0] drain_end_r;
  logic [CYCLE_W-1:0] drain_start_r;
  logic [CYCLE_W-1:0] release_cycle_r;
  logic               released_r;
  logic               drain_finish;
  logic               final_wait_r;

  // The final window's deadline starts at the later of the drain request and
  // the release of the window before it. The release is used in place of the
  // last record beat, which is not known when the final window starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      drain_valid_r <= 1'b0;
      released_r    <= 1'b0;
    end else begin
      if (i_drain) begin
        drain_valid_r <= 1'b1;
      end else if (drain_finish) begin
        drain_valid_r <= 1'b0;
      end
      if (i_release) begin
        released_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drain) begin
      drain_end_r <= i_created;
    end
    if (i_release) begin
      release_cycle_r <= i_cycle;
    end
    if (i_release && (i_drain || drain_valid_r)) begin
      drain_start_r <= i_cycle;
    end else if (i_drain) begin
      drain_start_r <= (released_r && later(release_cycle_r, i_drain_stamp)) ? release_cycle_r :
          i_drain_stamp;
    end
  end

  // ===========================================================================
  // Start rule
  // ===========================================================================
  logic [  SEQ_W-1:0] base_r;
  logic [ SLOT_W-1:0] base_slot_r;
  logic               first_r;
  logic [  SEQ_W-1:0] end_r;
  logic [  SEQ_W-1:0] available;
  logic [  SEQ_W-1:0] remaining;
  logic               final_case;
  logic               can_start;
  logic               start_ordinary;
  logic               start_final;
  logic               window_start;
  logic [ROUND_W-1:0] start_length;
  logic [ROUND_W-1:0] start_commit;
  logic [ROUND_W-1:0] last_round;
  logic [ SLOT_W-1:0] last_slot;
  logic [CYCLE_W-1:0] start_stamp;
  logic               window_final_r;

  assign available = i_closed - base_r;
  assign remaining = drain_end_r - base_r;
  assign final_case = drain_valid_r && (remaining <= SEQ_W'(i_w));

  // A drain requested in the cycle after the last beat of a round arrives as
  // the next item. No window starts in the cycle of a DRAIN item, so a drain
  // that meets the close of a window's last round still makes a final window.
  assign can_start = i_idle && i_run && !i_hold && !i_drain;
  assign start_ordinary = can_start && !final_case && (available >= SEQ_W'(i_w));
  assign start_final = can_start && final_case && (remaining != '0);
  assign window_start = start_ordinary || start_final;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      final_wait_r <= 1'b0;
    end else if (i_release && window_final_r) begin
      final_wait_r <= 1'b1;
    end else if (i_record_done) begin
      final_wait_r <= 1'b0;
    end
  end

  // The drain completes when the final record's last beat has left, which is
  // the first record done after the final window's release.
  assign drain_finish = (can_start && final_case && (remaining == '0) && !final_wait_r)
      || (final_wait_r && i_record_done);

  assign start_length = start_final ? ROUND_W'(remaining) : i_w;
  assign start_commit = start_final ? ROUND_W'(remaining) : i_c;
  assign last_round = i_w - 1'b1;
  assign last_slot = tol_pkg::slot_add(base_slot_r, SLOT_W'(last_round));
  assign start_stamp = start_final ? drain_start_r : i_stamp[last_slot];

  // ===========================================================================
  // Ring base
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      base_r      <= '0;
      base_slot_r <= '0;
      first_r     <= 1'b1;
      end_r       <= '0;
    end else if (window_start) begin
      base_r      <= base_r + SEQ_W'(start_commit);
      base_slot_r <= tol_pkg::slot_add(base_slot_r, SLOT_W'(start_commit));
      first_r     <= 1'b0;
      end_r       <= base_r + SEQ_W'(start_length);
    end
  end

  // ===========================================================================
  // Window in decode
  // ===========================================================================
  logic [  SEQ_W-1:0] window_base_r;
  logic [ SLOT_W-1:0] window_slot_r;
  logic [ROUND_W-1:0] window_length_r;
  logic [ROUND_W-1:0] window_commit_r;
  logic [CYCLE_W-1:0] window_stamp_r;
  logic [CYCLE_W-1:0] deadline_r;
  logic [ SLOT_W-1:0] walk_slot_r;
  logic [ROUND_W-1:0] walk_left_r;
  logic [ROUND_W-1:0] erased_count_r;

  always_ff @(posedge i_clk) begin
    if (window_start) begin
      window_base_r   <= base_r;
      window_slot_r   <= base_slot_r;
      window_length_r <= start_length;
      window_commit_r <= start_commit;
      window_final_r  <= start_final;
      window_stamp_r  <= start_stamp;
      deadline_r      <= start_stamp + CYCLE_W'(i_bound);
    end
  end

  // erased rounds of the window, one round a cycle while loading
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      walk_left_r <= '0;
    end else if (window_start) begin
      walk_left_r <= start_length;
    end else if (walk_left_r != '0) begin
      walk_left_r <= walk_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_start) begin
      walk_slot_r    <= base_slot_r;
      erased_count_r <= '0;
    end else if (walk_left_r != '0) begin
      walk_slot_r    <= tol_pkg::slot_add(walk_slot_r, SLOT_W'(1));
      erased_count_r <= erased_count_r + ROUND_W'(i_erased[walk_slot_r]);
    end
  end

  assign o_start         = window_start;
  assign o_length        = start_length;
  assign o_base          = base_r;
  assign o_base_slot     = base_slot_r;
  assign o_first         = first_r;
  assign o_end           = end_r;
  assign o_drain_valid   = drain_valid_r;
  assign o_drain_end     = drain_end_r;
  assign o_drain_done    = drain_finish;
  assign o_window_base   = window_base_r;
  assign o_window_slot   = window_slot_r;
  assign o_window_length = window_length_r;
  assign o_window_commit = window_commit_r;
  assign o_window_final  = window_final_r;
  assign o_window_stamp  = window_stamp_r;
  assign o_deadline      = deadline_r;
  assign o_erased        = erased_count_r;
  assign o_walk_busy     = (walk_left_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_one_drain;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_drain |-> !drain_valid_r;
  endproperty
  property p_window_closed;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      window_start |-> (available >= SEQ_W'(start_length)) && (start_length != '0);
  endproperty
  property p_window_fits;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      window_start |-> (32'(start_length) <= W_MAX) && (start_commit <= start_length);
  endproperty
  a_one_drain :
  assert property (p_one_drain);
  a_window_closed :
  assert property (p_window_closed);
  a_window_fits :
  assert property (p_window_fits);
`endif

endmodule
