// =============================================================================
// tol_ingest.sv : input stream, round tags and ring slot allocation
// =============================================================================

module tol_ingest #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_s_tvalid,
    output logic                                              o_s_tready,
    input  logic               [tol_pkg::TDATA_IN_W-1:0]      i_s_tdata,
    input  logic               [   tol_pkg::TUSER_W-1:0]      i_s_tuser,
    input  logic                                              i_s_tlast,
    input  logic                                              i_run,
    input  logic               [                    3:0]      i_gap,
    input  logic               [                    3:0]      i_confirm,
    input  logic               [                   15:0]      i_idle,
    input  logic               [                   15:0]      i_rate_interval,
    input  logic               [                    3:0]      i_rate_burst,
    input  logic               [   tol_pkg::QUBIT_W-1:0]      i_n,
    input  logic               [     tol_pkg::CHECK_W:0]      i_m_x,
    input  logic               [     tol_pkg::CHECK_W:0]      i_m_z,
    input  logic                                              i_drain_req,
    input  logic                                              i_noise_swap,
    output logic                                              o_noise_pending,
    output logic                                              o_noise_swap_done,
    input  logic               [     tol_pkg::SEQ_W-1:0]      i_ring_head,
    input  logic               [   tol_pkg::CYCLE_W-1:0]      i_cycle,
    output logic                                              o_item_valid,
    output tol_pkg::ing_item_t                                o_item,
    output logic               [ tol_pkg::FAULT_NUM-1:0][4:0] o_fault_inc,
    output logic                                              o_rounds_inc
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned BEAT_W = tol_pkg::BEAT_W;
  localparam int unsigned XW_W = tol_pkg::XW_W;
  localparam int unsigned BEATS = (N_MAX + M_MAX + 7) / 8;
  localparam int unsigned COUNT_W = $clog2(2 * BEATS + 1);
  localparam int unsigned SEEN_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (BEATS > (1 << BEAT_W) || N_MAX >= (1 << QUBIT_W) || BEATS < 1) begin : g_bad_sizes
    $fatal(1, "tol_ingest: N_MAX %0d, M_MAX %0d out of range", N_MAX, M_MAX);
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  // tready is low only in reset. A beat is classified one cycle after the
  // port, together with the level of i_run in its own cycle, and enters the
  // ring one cycle after that.
  logic                         in_valid_r;
  logic                         run_r;
  logic [  TAG_W-1:0]           in_tag_r;
  logic [        1:0]           in_type_r;
  logic [QUBIT_W-1:0]           in_index_r;
  logic [        7:0]           in_clip_r;
  logic [        7:0]           in_leak_r;
  logic                         in_last_r;
  logic [        7:0][XW_W-1:0] in_x_r;
  logic [CYCLE_W-1:0]           in_cycle_r;
  logic [  TAG_W-1:0]           port_tag;

  assign o_s_tready = i_rst_n;
  assign port_tag   = i_s_tuser[tol_pkg::TU_TAG_LSB+:TAG_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      run_r      <= 1'b0;
    end else begin
      in_valid_r <= i_s_tvalid;
      run_r      <= i_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_tag_r   <= port_tag;
      in_type_r  <= i_s_tuser[tol_pkg::TU_TYPE_LSB+:tol_pkg::TU_TYPE_W];
      in_index_r <= i_s_tuser[tol_pkg::TU_IDX_LSB+:QUBIT_W];
      in_clip_r  <= i_s_tuser[tol_pkg::TU_CLIP_LSB+:8];
      in_leak_r  <= i_s_tuser[tol_pkg::TU_LEAK_LSB+:8];
      in_last_r  <= i_s_tlast;
      in_cycle_r <= i_cycle;
      for (int unsigned lane = 0; lane < 8; lane++) begin
        in_x_r[lane] <= i_s_tdata[lane*tol_pkg::SAMPLE_W+:XW_W];
      end
    end
  end

  // Configuration is registered here, so a register write applies from the
  // cycle after it reaches the port.
  logic [ 3:0] gap_r;
  logic [ 3:0] confirm_min_r;
  logic [15:0] idle_limit_r;
  logic [15:0] interval_r;
  logic [ 3:0] burst_r;

  // CONFIRM 0 is outside the register range and is taken as 1.
  always_ff @(posedge i_clk) begin
    gap_r         <= i_gap;
    confirm_min_r <= (i_confirm == '0) ? 4'd1 : i_confirm;
    idle_limit_r  <= i_idle;
    interval_r    <= i_rate_interval;
    burst_r       <= i_rate_burst;
  end

  // ===========================================================================
  // Geometry and beat checks
  // ===========================================================================
  logic [QUBIT_W-1:0] limit_x_r;
  logic [QUBIT_W-1:0] limit_z_r;
  logic [COUNT_W-1:0] round_beats_r;
  logic               beats_one_r;
  logic               beats_two_r;
  logic [QUBIT_W-1:0] limit;
  logic [QUBIT_W-1:0] lanes_left;
  logic [        7:0] in_lanes;
  logic               flushed;
  logic               malformed;
  logic               good;
  logic [ BEAT_W-1:0] in_beat;
  logic [ SEEN_W-1:0] in_seen;

  always_ff @(posedge i_clk) begin
    limit_x_r     <= i_n + i_m_x;
    limit_z_r     <= i_n + i_m_z;
    round_beats_r <= COUNT_W'((32'(limit_x_r) + 7) >> 3) + COUNT_W'((32'(limit_z_r) + 7) >> 3);
    beats_one_r   <= (round_beats_r == COUNT_W'(1));
    beats_two_r   <= (round_beats_r == COUNT_W'(2));
  end

  assign limit = in_type_r[0] ? limit_z_r : limit_x_r;
  assign lanes_left = limit - in_index_r;
  assign flushed = in_valid_r && !run_r;
  assign malformed  = in_valid_r && run_r
      && (in_type_r[1] || (in_index_r[2:0] != '0) || (in_index_r >= limit));
  assign good = in_valid_r && run_r && !malformed;
  assign in_beat = BEAT_W'(in_index_r >> 3);
  assign in_seen = SEEN_W'(in_index_r >> 3);

  always_comb begin
    for (int unsigned lane = 0; lane < 8; lane++) begin
      in_lanes[lane] = 32'(lanes_left) > lane;
    end
  end

  // ===========================================================================
  // Stream state
  // ===========================================================================
  logic                         started_r;
  logic [  TAG_W-1:0]           tag_r;
  logic                         open_r;
  logic                         open_copy_r;
  logic [CYCLE_W-1:0]           last_stamp_r;
  logic [COUNT_W-1:0]           accepted_r;
  logic [  BEATS-1:0]           seen_r       [2];
  logic                         held_valid_r;
  logic [  TAG_W-1:0]           held_tag_r;
  logic                         held_type_r;
  logic [ BEAT_W-1:0]           held_beat_r;
  logic [ SEEN_W-1:0]           held_seen_r;
  logic [        7:0]           held_lanes_r;
  logic [        7:0]           held_clip_r;
  logic [        7:0]           held_leak_r;
  logic                         held_last_r;
  logic [        7:0][XW_W-1:0] held_x_r;
  logic                         cand_valid_r;
  logic [  TAG_W-1:0]           cand_tag_r;
  logic [        3:0]           cand_count_r;
  logic [        3:0]           tokens_r;
  logic [       15:0]           phase_r;
  logic [       15:0]           idle_r;
  logic                         noise_copy_r;

  // ===========================================================================
  // Tag distances
  // ===========================================================================
  // Tag comparisons are made at the port, against the stream registers and
  // against the beat in the input register, which may replace them in the
  // same cycle. The beat picks the right set one cycle later.
  typedef struct packed {
    logic       zero;
    logic       ahead;
    logic       behind;
    logic [3:0] low;
  } distance_t;

  // d = to - from, with ahead for 1 <= d <= 15 and behind for -15 <= d <= -1
  function automatic distance_t tag_distance(input logic [TAG_W-1:0] to,
                                             input logic [TAG_W-1:0] from);
    logic      [TAG_W-1:0] diff;
    distance_t             result;
    diff          = to - from;
    result.zero   = (diff == '0);
    result.ahead  = (diff[TAG_W-1:4] == '0) && (diff[3:0] != '0);
    result.behind = (diff[TAG_W-1:4] == '1) && (diff[3:0] != '0);
    result.low    = diff[3:0];
    return result;
  endfunction

  distance_t to_tag_r;
  distance_t to_prev_r;
  logic      held_eq_r;
  logic      cand_eq_r;
  logic      cand_next_r;
  logic      created_r;
  logic      held_new_r;
  logic      cand_new_r;

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      to_tag_r    <= tag_distance(port_tag, tag_r);
      to_prev_r   <= tag_distance(port_tag, in_tag_r);
      held_eq_r   <= (port_tag == held_tag_r);
      cand_eq_r   <= (port_tag == cand_tag_r);
      cand_next_r <= (port_tag == cand_tag_r + 1'b1);
    end
  end

  // ===========================================================================
  // Round-tag rules
  // ===========================================================================
  // Before the first round, and for a beat on the candidate's tag or the tag
  // after it, only the held-beat pair rule applies, whatever the distance. A
  // beat on the current tag is excluded, so a candidate chain that runs into
  // the open round never opens a second round with the same tag.
  distance_t       delta;
  logic            held_hit;
  logic            cand_same;
  logic            cand_succ;
  logic            cand_hit;
  logic            paired;
  logic            same;
  logic            late;
  logic            confirm;
  logic            hold;
  logic            first;
  logic            near;
  logic            far;
  logic      [3:0] far_count;
  logic            far_reached;
  logic            wanted;
  logic      [3:0] tokens_avail;
  logic      [3:0] tokens_need;
  logic      [3:0] erased_req;
  logic            create;
  logic            confirm_fail;
  logic            held_below;

  assign delta     = created_r ? to_prev_r : to_tag_r;
  assign held_hit  = held_new_r ? to_prev_r.zero : held_eq_r;
  assign cand_same = cand_new_r ? to_prev_r.zero : cand_eq_r;
  assign cand_succ = cand_new_r ? (to_prev_r.ahead && (to_prev_r.low == 4'd1)) : cand_next_r;
  assign cand_hit  = cand_valid_r && (cand_same || cand_succ);
  assign paired    = !started_r || (cand_hit && !delta.zero);

  assign same      = good && !paired && delta.zero;
  assign late      = good && !paired && delta.behind && (5'd16 - 5'(delta.low) <= 5'(gap_r));
  assign confirm   = good && !same && !late && held_valid_r && held_hit;
  assign hold      = good && !same && !late && !confirm;
  assign first     = confirm && !started_r;
  assign near      = confirm && started_r && delta.ahead && (delta.low <= gap_r);
  assign far       = confirm && started_r && !near;

  always_comb begin
    if (cand_valid_r && cand_same) begin
      far_count = cand_count_r;
    end else if (cand_valid_r && cand_succ) begin
      far_count = (cand_count_r == 4'hF) ? 4'hF : cand_count_r + 1'b1;
    end else begin
      far_count = 4'd1;
    end
  end

  assign far_reached  = far_count >= confirm_min_r;
  assign wanted       = first || near || (far && far_reached);
  assign tokens_avail = (tokens_r > burst_r) ? burst_r : tokens_r;

  // A resynchronization fills every candidate round before its own, however
  // many attempts the bucket refused, and takes CONFIRM tokens.
  always_comb begin
    if (near) begin
      tokens_need = delta.low;
      erased_req  = delta.low - 1'b1;
    end else if (far) begin
      tokens_need = confirm_min_r;
      erased_req  = far_count - 1'b1;
    end else begin
      tokens_need = 4'd1;
      erased_req  = 4'd0;
    end
  end

  assign held_below   = {held_type_r, held_beat_r} < {in_type_r[0], in_beat};
  assign create       = wanted && (tokens_avail >= tokens_need);
  assign confirm_fail = confirm && !create;

  // ===========================================================================
  // Accepted beats
  // ===========================================================================
  // A held beat is accepted, ahead of the beat that confirmed it, only from a
  // lower position. Both count towards the round and its bitmap even in an
  // overflowed round, whose beats are then dropped.
  logic               seen_in;
  logic               accept_held;
  logic               accept_in;
  logic               dup;
  logic               round_copy;
  logic [COUNT_W-1:0] accepted_nxt;
  logic               one_left;
  logic               complete;
  logic               tlast_close;
  logic               closes;

  assign seen_in = seen_r[in_type_r[0]][in_seen];
  assign accept_held = create && held_below;
  assign accept_in = (same && open_r && !seen_in) || create;
  assign dup = same && open_r && seen_in;
  assign round_copy = create ? noise_copy_r : open_copy_r;

  assign accepted_nxt = (create ? '0 : accepted_r) + COUNT_W'(accept_held) + COUNT_W'(accept_in);
  assign one_left = (accepted_r + 1'b1 == round_beats_r);
  assign complete = create ? (accept_held ? beats_two_r : beats_one_r) : (accept_in && one_left);
  assign tlast_close = (accept_held && held_last_r) || (accept_in && in_last_r);
  assign closes = complete || tlast_close;

  // ===========================================================================
  // Drain, idle timeout and round close
  // ===========================================================================
  // A drain request waits while an earlier one still counts overflowed
  // rounds into the ring. That count is one cycle behind, so the ring's
  // next state is used.
  logic drain_wait_nxt;
  logic drain_take;
  logic open_beat;
  logic open_drain;
  logic restart;
  logic held_after;
  logic waiting;
  logic idle_due;
  logic timeout;
  logic timeout_close;
  logic open_end;

  assign drain_take = i_drain_req && run_r && !drain_wait_nxt;
  assign open_beat = (create || open_r) && !closes;
  assign open_drain = open_beat && !drain_take;

  // idle timer
  assign restart = accept_held || accept_in || hold;
  assign held_after = hold || (held_valid_r && !good);
  assign waiting = open_drain || held_after;
  assign idle_due = (idle_limit_r != '0) && (idle_r + 1'b1 >= idle_limit_r);
  assign timeout = waiting && !restart && idle_due;
  assign timeout_close = timeout && open_drain;
  assign open_end = open_drain && !timeout;

  // ===========================================================================
  // Stream state update
  // ===========================================================================
  logic refill;

  assign refill = (interval_r != '0) && (phase_r + 1'b1 >= interval_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_r) begin
      started_r    <= 1'b0;
      open_r       <= 1'b0;
      held_valid_r <= 1'b0;
      cand_valid_r <= 1'b0;
      tokens_r     <= burst_r;
      phase_r      <= '0;
      idle_r       <= '0;
      created_r    <= 1'b0;
      held_new_r   <= 1'b0;
      cand_new_r   <= 1'b0;
    end else begin
      // stream and round
      if (create) begin
        started_r   <= 1'b1;
        tag_r       <= in_tag_r;
        open_copy_r <= noise_copy_r;
      end
      open_r <= open_end;
      if (accept_held || accept_in) begin
        accepted_r   <= accepted_nxt;
        last_stamp_r <= in_cycle_r;
      end

      // held beat
      if (hold) begin
        held_valid_r <= 1'b1;
      end else if (good || timeout) begin
        held_valid_r <= 1'b0;
      end

      // resynchronization candidate
      if (create) begin
        cand_valid_r <= 1'b0;
      end else if (far) begin
        cand_valid_r <= 1'b1;
        cand_tag_r   <= in_tag_r;
        cand_count_r <= far_count;
      end

      // registers that moved, for the next beat's tag distances
      created_r <= create;
      held_new_r <= hold;
      cand_new_r <= far && !create;

      // token bucket
      phase_r <= refill ? '0 : phase_r + 1'b1;
      tokens_r <= tokens_next(tokens_avail, create, tokens_need, refill, burst_r);

      // idle timer
      if (restart || !waiting || timeout) begin
        idle_r <= '0;
      end else begin
        idle_r <= idle_r + 1'b1;
      end
    end
  end

  function automatic logic [3:0] tokens_next(input logic [3:0] avail, input logic created,
                                             input logic [3:0] need, input logic refill_now,
                                             input logic [3:0] burst);
    logic [3:0] left;
    if (created) begin
      left = avail - need;
    end else begin
      left = avail;
    end
    if (refill_now && (left < burst)) begin
      left = left + 1'b1;
    end
    return left;
  endfunction

  // held beat and bitmap
  always_ff @(posedge i_clk) begin
    if (hold) begin
      held_tag_r   <= in_tag_r;
      held_type_r  <= in_type_r[0];
      held_beat_r  <= in_beat;
      held_seen_r  <= in_seen;
      held_lanes_r <= in_lanes;
      held_clip_r  <= in_clip_r;
      held_leak_r  <= in_leak_r;
      held_last_r  <= in_last_r;
      held_x_r     <= in_x_r;
    end
    if (create) begin
      seen_r[0] <= '0;
      seen_r[1] <= '0;
      if (accept_held) begin
        seen_r[held_type_r][held_seen_r] <= 1'b1;
      end
      if (accept_in) begin
        seen_r[in_type_r[0]][in_seen] <= 1'b1;
      end
    end else if (accept_in) begin
      seen_r[in_type_r[0]][in_seen] <= 1'b1;
    end
  end


  // ===========================================================================
  // Noise copy
  // ===========================================================================
  // A swap moves every round opened after it to the other copy. It is done
  // once the round that was open at the swap has closed, by its own close or
  // because the next round opened.
  logic swap_wait_r;
  logic swap_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_copy_r <= 1'b0;
      swap_wait_r  <= 1'b0;
      swap_done_r  <= 1'b0;
    end else begin
      if (i_noise_swap) begin
        noise_copy_r <= !noise_copy_r;
      end
      if (i_noise_swap) begin
        swap_wait_r <= run_r && open_end;
        swap_done_r <= !(run_r && open_end);
      end else if (swap_wait_r && (!run_r || create || !open_end)) begin
        swap_wait_r <= 1'b0;
        swap_done_r <= 1'b1;
      end else begin
        swap_done_r <= 1'b0;
      end
    end
  end

  assign o_noise_pending   = swap_wait_r;
  assign o_noise_swap_done = swap_done_r;

  // ===========================================================================
  // Beats and faults of the cycle
  // ===========================================================================
  // Accepted beats are packed held beat first. Whether they reach the ring is
  // known one cycle later, together with their sample faults.
  logic [                   1:0]                       beat_count;
  logic [                   1:0]                       beat_typ;
  logic [                   1:0][BEAT_W-1:0]           beat_index;
  logic [                   1:0][       7:0][XW_W-1:0] beat_x;
  logic [                   1:0][       7:0]           beat_erase;
  logic [                   7:0]                       clip_held;
  logic [                   7:0]                       clip_in;
  logic [                   7:0]                       leak_held;
  logic [                   7:0]                       leak_in;
  logic [                   4:0]                       clip_count;
  logic [                   4:0]                       leak_count;
  logic                                                held_dropped;
  logic [tol_pkg::FAULT_NUM-1:0][       4:0]           stream_fault;

  function automatic logic [3:0] ones(input logic [7:0] flags);
    logic [3:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < 8; lane++) begin
      count = count + 4'(flags[lane]);
    end
    return count;
  endfunction

  always_comb begin
    beat_count = '0;
    beat_typ   = '0;
    beat_index = '0;
    beat_x     = '0;
    beat_erase = '0;
    if (accept_held) begin
      beat_count    = 2'd1;
      beat_typ[0]   = held_type_r;
      beat_index[0] = held_beat_r;
      beat_x[0]     = held_x_r;
      beat_erase[0] = held_clip_r | held_leak_r | ~held_lanes_r;
    end
    if (accept_in) begin
      beat_typ[beat_count[0]]   = in_type_r[0];
      beat_index[beat_count[0]] = in_beat;
      beat_x[beat_count[0]]     = in_x_r;
      beat_erase[beat_count[0]] = in_clip_r | in_leak_r | ~in_lanes;
      beat_count                = beat_count + 1'b1;
    end
  end

  assign clip_held  = accept_held ? held_clip_r & held_lanes_r : '0;
  assign leak_held  = accept_held ? held_leak_r & held_lanes_r : '0;
  assign clip_in    = accept_in ? in_clip_r & in_lanes : '0;
  assign leak_in    = accept_in ? in_leak_r & in_lanes : '0;
  assign clip_count = 5'(ones(clip_held)) + 5'(ones(clip_in));
  assign leak_count = 5'(ones(leak_held)) + 5'(ones(leak_in));
  assign held_dropped = held_valid_r && (same || late || hold);

  always_comb begin
    stream_fault = '0;
    stream_fault[tol_pkg::FAULT_MISSING] = create ? 5'(erased_req) : '0;
    stream_fault[tol_pkg::FAULT_LATE] = 5'(late || (same && !open_r));
    stream_fault[tol_pkg::FAULT_DUP_BEAT] = 5'(dup);
    stream_fault[tol_pkg::FAULT_MALFORMED] = 5'(malformed);
    stream_fault[tol_pkg::FAULT_CORRUPT_TAG] = 5'(held_dropped) + (confirm_fail ? 5'd2 : 5'd0)
        + 5'(create && !held_below) + 5'(timeout && held_after);
    stream_fault[tol_pkg::FAULT_RESYNC] = 5'(far && create);
    stream_fault[tol_pkg::FAULT_FLUSHED] = 5'(flushed);
  end

  // ===========================================================================
  // Ring slots and item records
  // ===========================================================================
  tol_ingest_ring u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run_r),
      .i_create       (create),
      .i_erased_req   (erased_req),
      .i_open         (open_r),
      .i_tlast_close  (tlast_close),
      .i_complete     (complete),
      .i_drain_close  (open_beat && drain_take),
      .i_drain_take   (drain_take),
      .i_timeout_close(timeout_close),
      .i_beat_tag     (in_tag_r),
      .i_tag          (tag_r),
      .i_stamp        (in_cycle_r),
      .i_last_stamp   (last_stamp_r),
      .i_cycle        (i_cycle),
      .i_copy         (round_copy),
      .i_beats        (beat_count),
      .i_beat_typ     (beat_typ),
      .i_beat_index   (beat_index),
      .i_beat_x       (beat_x),
      .i_beat_erase   (beat_erase),
      .i_clip         (clip_count),
      .i_leak         (leak_count),
      .i_fault        (stream_fault),
      .i_ring_head    (i_ring_head),
      .o_drain_wait   (drain_wait_nxt),
      .o_item_valid   (o_item_valid),
      .o_item         (o_item),
      .o_fault_inc    (o_fault_inc),
      .o_rounds_inc   (o_rounds_inc)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_tready;
    @(posedge i_clk) o_s_tready == i_rst_n;
  endproperty
  property p_one_case;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {same, late, confirm, hold, malformed, flushed}
    );
  endproperty
  property p_good_beat_case;
    @(posedge i_clk) disable iff (!i_rst_n) good |-> $onehot(
        {same, late, confirm, hold}
    );
  endproperty
  property p_tag_distance;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) good && started_r |-> delta == tag_distance(
        in_tag_r, tag_r
    );
  endproperty
  property p_held_tag;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      good && held_valid_r |-> held_hit == (held_tag_r == in_tag_r);
  endproperty
  property p_candidate_tag;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      good && cand_valid_r |-> cand_hit == ((cand_tag_r == in_tag_r)
        || (cand_tag_r + 1'b1 == in_tag_r));
  endproperty
  property p_complete;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      complete == ((accept_held || accept_in) && (accepted_nxt == round_beats_r));
  endproperty
  property p_tokens;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) create |-> tokens_avail >= tokens_need;
  endproperty
  property p_resync_fill;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      far && create |-> (erased_req >= confirm_min_r - 1'b1) && (erased_req < 4'd15);
  endproperty
  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      (accept_held || accept_in) |-> (accepted_nxt <= round_beats_r);
  endproperty
  property p_candidate_in_stream;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) cand_valid_r |-> started_r;
  endproperty
  property p_open_in_stream;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) open_r |-> started_r;
  endproperty
  a_tready :
  assert property (p_tready);
  a_one_case :
  assert property (p_one_case);
  a_good_beat_case :
  assert property (p_good_beat_case);
  a_tag_distance :
  assert property (p_tag_distance);
  a_held_tag :
  assert property (p_held_tag);
  a_candidate_tag :
  assert property (p_candidate_tag);
  a_complete :
  assert property (p_complete);
  a_tokens :
  assert property (p_tokens);
  a_resync_fill :
  assert property (p_resync_fill);
  a_count_range :
  assert property (p_count_range);
  a_candidate_in_stream :
  assert property (p_candidate_in_stream);
  a_open_in_stream :
  assert property (p_open_in_stream);
`endif

endmodule
