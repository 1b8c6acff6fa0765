// =============================================================================
// tol_ingest_formal.sv : proof harness of the round stream
// =============================================================================

module tol_ingest_formal #(
    parameter int unsigned N_MAX = 8,
    parameter int unsigned M_MAX = 8
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_s_tvalid,
    input logic [tol_pkg::TDATA_IN_W-1:0]         i_s_tdata,
    input logic [   tol_pkg::TUSER_W-1:0]         i_s_tuser,
    input logic                                   i_s_tlast,
    input logic                                   i_run,
    input logic [                    3:0]         i_gap,
    input logic [                    3:0]         i_confirm,
    input logic [                   15:0]         i_idle,
    input logic [                   15:0]         i_rate_interval,
    input logic [                    3:0]         i_rate_burst,
    input logic [   tol_pkg::QUBIT_W-1:0]         i_n,
    input logic [     tol_pkg::CHECK_W:0]         i_m_x,
    input logic [     tol_pkg::CHECK_W:0]         i_m_z,
    input logic                                   i_drain_req,
    input logic                                   i_noise_swap,
    input logic                                   i_release,
    input logic [   tol_pkg::CYCLE_W-1:0]         i_cycle
);

  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;

  logic                                           s_tready;
  logic                                           noise_pending;
  logic                                           noise_swap_done;
  logic               [    tol_pkg::SEQ_W-1:0]    ring_head_r;
  logic                                           item_valid;
  tol_pkg::ing_item_t                             item;
  logic               [tol_pkg::FAULT_NUM-1:0][4:0] fault_inc;
  logic                                           rounds_inc;

  tol_ingest #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_tvalid       (i_s_tvalid),
      .o_s_tready       (s_tready),
      .i_s_tdata        (i_s_tdata),
      .i_s_tuser        (i_s_tuser),
      .i_s_tlast        (i_s_tlast),
      .i_run            (i_run),
      .i_gap            (i_gap),
      .i_confirm        (i_confirm),
      .i_idle           (i_idle),
      .i_rate_interval  (i_rate_interval),
      .i_rate_burst     (i_rate_burst),
      .i_n              (i_n),
      .i_m_x            (i_m_x),
      .i_m_z            (i_m_z),
      .i_drain_req      (i_drain_req),
      .i_noise_swap     (i_noise_swap),
      .o_noise_pending  (noise_pending),
      .o_noise_swap_done(noise_swap_done),
      .i_ring_head      (ring_head_r),
      .i_cycle          (i_cycle),
      .o_item_valid     (item_valid),
      .o_item           (item),
      .o_fault_inc      (fault_inc),
      .o_rounds_inc     (rounds_inc)
  );

  // ===========================================================================
  // Reset, configuration and the ring head
  // ===========================================================================
  // The configuration follows the rules of section 4.3 of the specification
  // and is steady while the stream runs. The ring head moves forward by one
  // round at a time, never past the closed rounds, as tol_window moves it.
  // Items of the old stream can still leave just after i_run falls and are
  // dropped by tol_window, so the round stream is followed from the third
  // cycle of a stream.
  logic       init_r = 1'b1;
  logic [1:0] live_r;
  logic       run_r;

  assign run_r = (live_r == 2'd3);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || !i_run) begin
      live_r <= '0;
    end else if (live_r != 2'd3) begin
      live_r <= live_r + 1'b1;
    end
  end

  logic [tol_pkg::QUBIT_W-1:0] n_r;
  logic [ tol_pkg::CHECK_W:0] m_x_r;
  logic [ tol_pkg::CHECK_W:0] m_z_r;
  logic                       run_prev_r;
  logic [                3:0] gap_r;
  logic [                3:0] confirm_r;
  logic [               15:0] idle_r;
  logic [               15:0] interval_r;
  logic [                3:0] burst_r;

  always_ff @(posedge i_clk) begin
    gap_r      <= i_gap;
    confirm_r  <= i_confirm;
    idle_r     <= i_idle;
    interval_r <= i_rate_interval;
    burst_r    <= i_rate_burst;
    n_r        <= i_n;
    m_x_r      <= i_m_x;
    m_z_r      <= i_m_z;
    run_prev_r <= i_run;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    // the code size changes only at a swap during a flush
    if (!init_r && (i_run || run_prev_r)) begin
      assume ((i_n == n_r) && (i_m_x == m_x_r) && (i_m_z == m_z_r));
`ifdef STEADY_INGEST
      assume ((i_gap == gap_r) && (i_confirm == confirm_r) && (i_idle == idle_r)
              && (i_rate_interval == interval_r) && (i_rate_burst == burst_r));
`endif
    end
    assume ((i_gap >= 1) && (i_confirm >= 1) && (i_rate_burst >= i_gap)
            && (i_rate_burst >= i_confirm) && (32'(i_confirm) <= 32'(i_gap) + 1));
    assume ((i_n >= 1) && (32'(i_n) <= N_MAX) && (32'(i_m_x) <= M_MAX) && (32'(i_m_z) <= M_MAX));
  end

  // ===========================================================================
  // Round stream seen at the output
  // ===========================================================================
  // A round is created by an ITEM_ERASED item or by a beat that opens a
  // round (no round open, or another tag than the open one), and an opening
  // beat in a later slot implies erased rounds for the slots it skips.
  logic              clear;
  logic              is_beat;
  logic              is_erased;
  logic              is_close;
  logic              is_drain;
  logic              opens;
  logic              open_r;
  logic [ TAG_W-1:0] open_tag_r;
  logic [ SLOT_W-1:0] open_slot_r;
  logic              open_copy_r;
  logic [ SLOT_W-1:0] next_slot_r;
  logic [ SEQ_W-1:0] created_r;
  logic [ SLOT_W-1:0] skip;
  logic [ SEQ_W-1:0] held;

  assign clear     = !i_rst_n || !i_run;
  assign is_beat   = item_valid && run_r && (item.head.kind == tol_pkg::ITEM_BEAT);
  assign is_erased = item_valid && run_r && (item.head.kind == tol_pkg::ITEM_ERASED);
  assign is_close  = item_valid && run_r && (item.head.kind == tol_pkg::ITEM_CLOSE);
  assign is_drain  = item_valid && run_r && (item.head.kind == tol_pkg::ITEM_DRAIN);
  assign opens     = is_beat && (!open_r || (item.head.tag != open_tag_r));
  assign skip      = (item.head.slot >= next_slot_r) ? item.head.slot - next_slot_r
      : SLOT_W'(32'(item.head.slot) + ROUNDS - 32'(next_slot_r));
  assign held      = created_r + SEQ_W'(opens ? skip : '0) + 1'b1 - ring_head_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      open_r      <= 1'b0;
      next_slot_r <= '0;
      created_r   <= '0;
      ring_head_r <= '0;
    end else begin
      if (opens) begin
        open_r      <= 1'b1;
        open_tag_r  <= item.head.tag;
        open_slot_r <= item.head.slot;
        open_copy_r <= item.head.noise_copy;
      end else if (is_close || is_erased || is_drain) begin
        open_r <= 1'b0;
      end
      if (opens || is_erased) begin
        next_slot_r <= (32'(item.head.slot) == ROUNDS - 1) ? '0 : item.head.slot + 1'b1;
        created_r   <= created_r + SEQ_W'(opens ? skip : '0) + 1'b1;
      end
      if (i_release && (ring_head_r + 1'b1 + SEQ_W'(open_r) <= created_r)) begin
        ring_head_r <= ring_head_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !init_r && i_run && run_r) begin
`ifdef CHECK_ROUNDS
      // rounds are created in consecutive slots, erased ones exactly at the
      // next slot, and never into a full ring
      if (is_erased) begin
        a_erased_slot : assert (item.head.slot == next_slot_r);
      end
      if (opens || is_erased) begin
        a_ring_room : assert ((32'(item.head.slot) < ROUNDS) && (32'(held) <= ROUNDS));
      end
      if (opens) begin
        a_skip : assert (32'(skip) < 15);
      end
      // later beats of a round stay in its slot
      if (is_beat && !opens) begin
        a_beat_slot : assert (item.head.slot == open_slot_r);
      end
      if (is_close) begin
        a_close_open : assert (open_r);
      end
`endif
`ifdef CHECK_NOISE
      // every beat of a round reads the copy it opened with
      if (is_beat && !opens) begin
        a_one_copy : assert (item.head.noise_copy == open_copy_r);
      end
`endif
    end
  end

endmodule
