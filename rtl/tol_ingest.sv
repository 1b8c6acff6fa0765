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
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned BEAT_W = tol_pkg::BEAT_W;
  localparam int unsigned XW_W = tol_pkg::XW_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned BEATS = (N_MAX + M_MAX + 7) / 8;
  localparam int unsigned COUNT_W = $clog2(2 * BEATS + 1);
  localparam int unsigned SEEN_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned FREE_W = $clog2(ROUNDS + 1);
  localparam int unsigned PENDING_W = CYCLE_W;

  // Erased rounds take item slots only when the round opened with them
  // overflows. Its beats, and those of every round up to the next entry, are
  // then dropped, so the queue empties before more items come. One cycle adds
  // at most 14 ERASED items or two beats, and a drain point.
  localparam int unsigned ITEM_LIMIT = 32;
  localparam int unsigned LEVEL_W = $clog2(ITEM_LIMIT + 1);

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (BEATS > (1 << BEAT_W) || N_MAX >= (1 << QUBIT_W) || BEATS < 1) begin : g_bad_sizes
    $fatal(1, "tol_ingest: N_MAX %0d, M_MAX %0d out of range", N_MAX, M_MAX);
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  // tready is low only in reset. A beat is handled one cycle after the port,
  // together with the level of i_run in its own cycle.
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

  assign o_s_tready = i_rst_n;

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
      in_tag_r   <= i_s_tuser[tol_pkg::TU_TAG_LSB+:TAG_W];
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

  // ===========================================================================
  // Geometry and beat checks
  // ===========================================================================
  logic [QUBIT_W-1:0] limit_x_r;
  logic [QUBIT_W-1:0] limit_z_r;
  logic [COUNT_W-1:0] round_beats_r;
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
  logic                           started_r;
  logic [    TAG_W-1:0]           tag_r;
  logic                           open_r;
  logic                           open_ring_r;
  logic                           open_copy_r;
  logic [   SLOT_W-1:0]           open_slot_r;
  logic [  CYCLE_W-1:0]           last_stamp_r;
  logic [  COUNT_W-1:0]           accepted_r;
  logic [    BEATS-1:0]           seen_r        [2];
  logic                           held_valid_r;
  logic [    TAG_W-1:0]           held_tag_r;
  logic                           held_type_r;
  logic [   BEAT_W-1:0]           held_beat_r;
  logic [   SEEN_W-1:0]           held_seen_r;
  logic [          7:0]           held_lanes_r;
  logic [          7:0]           held_clip_r;
  logic [          7:0]           held_leak_r;
  logic                           held_last_r;
  logic [          7:0][XW_W-1:0] held_x_r;
  logic                           cand_valid_r;
  logic [    TAG_W-1:0]           cand_tag_r;
  logic [          3:0]           cand_count_r;
  logic [          3:0]           tokens_r;
  logic [         15:0]           phase_r;
  logic [         15:0]           idle_r;
  logic [    SEQ_W-1:0]           entered_r;
  logic [   SLOT_W-1:0]           slot_r;
  logic [    TAG_W-1:0]           entered_tag_r;
  logic [PENDING_W-1:0]           pending_r;
  logic [   FREE_W-1:0]           free_r;
  logic                           noise_copy_r;

  // ===========================================================================
  // Round-tag rules
  // ===========================================================================
  // Before the first round, and for a beat on the candidate's tag or the tag
  // after it, only the held-beat pair rule applies, whatever the distance.
  logic [    TAG_W-1:0]           delta;
  logic [    TAG_W-1:0]           back;
  logic                           cand_hit;
  logic                           paired;
  logic                           same;
  logic                           late;
  logic                           confirm;
  logic                           hold;
  logic                           first;
  logic                           near;
  logic                           far;
  logic [          3:0]           confirm_min;
  logic [          3:0]           far_count;
  logic                           far_reached;
  logic                           wanted;
  logic [          3:0]           tokens_avail;
  logic [          3:0]           tokens_need;
  logic [          3:0]           erased_req;
  logic [    TAG_W-1:0]           erased_tag;
  logic                           create;
  logic                           confirm_fail;
  logic                           held_below;

  assign delta = in_tag_r - tag_r;
  assign back = tag_r - in_tag_r;
  assign cand_hit = cand_valid_r && ((in_tag_r == cand_tag_r) || (in_tag_r == cand_tag_r + 1'b1));
  assign paired = !started_r || cand_hit;

  assign same = good && !paired && (delta == '0);
  assign late = good && !paired && (back != '0) && (back <= TAG_W'(i_gap));
  assign confirm = good && !same && !late && held_valid_r && (held_tag_r == in_tag_r);
  assign hold = good && !same && !late && !confirm;
  assign first = confirm && !started_r;
  assign near = confirm && started_r && (delta != '0) && (delta <= TAG_W'(i_gap));
  assign far = confirm && started_r && !near;

  // CONFIRM 0 is outside the register range and is taken as 1.
  assign confirm_min = (i_confirm == '0) ? 4'd1 : i_confirm;

  always_comb begin
    if (cand_valid_r && (cand_tag_r == in_tag_r)) begin
      far_count = cand_count_r;
    end else if (cand_valid_r && (cand_tag_r + 1'b1 == in_tag_r)) begin
      far_count = (cand_count_r == 4'hF) ? 4'hF : cand_count_r + 1'b1;
    end else begin
      far_count = 4'd1;
    end
  end

  assign far_reached  = far_count >= confirm_min;
  assign wanted       = first || near || (far && far_reached);
  assign tokens_avail = (tokens_r > i_rate_burst) ? i_rate_burst : tokens_r;

  always_comb begin
    if (near) begin
      tokens_need = delta[3:0];
      erased_req  = delta[3:0] - 1'b1;
    end else if (far) begin
      tokens_need = confirm_min;
      erased_req  = confirm_min - 1'b1;
    end else begin
      tokens_need = 4'd1;
      erased_req  = 4'd0;
    end
  end

  assign erased_tag = in_tag_r - TAG_W'(erased_req);
  assign held_below = {held_type_r, held_beat_r} < {in_type_r[0], in_beat};

  // ===========================================================================
  // Round creation and ring slots
  // ===========================================================================
  logic [LEVEL_W-1:0] level;
  logic [        4:0] create_rounds;
  logic [        4:0] enter_rounds;
  logic [        3:0] erased_enter;
  logic               new_enters;
  logic [        4:0] overflow_rounds;
  logic [ SLOT_W-1:0] new_slot;
  logic [   SLOT_W:0] new_slot_sum;
  logic [   SLOT_W:0] slot_sum;

  function automatic logic [SLOT_W-1:0] slot_wrap(input logic [SLOT_W:0] sum);
    return (32'(sum) >= ROUNDS) ? SLOT_W'(32'(sum) - ROUNDS) : SLOT_W'(sum);
  endfunction

  assign create = wanted && (tokens_avail >= tokens_need);
  assign confirm_fail = confirm && !create;

  always_comb begin
    create_rounds = create ? 5'(erased_req) + 5'd1 : '0;
    if (pending_r != '0) begin
      enter_rounds = '0;
    end else if (32'(create_rounds) > 32'(free_r)) begin
      enter_rounds = free_r;
    end else begin
      enter_rounds = create_rounds;
    end
    erased_enter    = (enter_rounds > 5'(erased_req)) ? erased_req : 4'(enter_rounds);
    new_enters      = create && (enter_rounds == create_rounds);
    overflow_rounds = create_rounds - enter_rounds;
  end

  assign new_slot_sum = (SLOT_W + 1)'(slot_r) + (SLOT_W + 1)'(erased_enter);
  assign new_slot     = slot_wrap(new_slot_sum);
  assign slot_sum     = (SLOT_W + 1)'(slot_r) + (SLOT_W + 1)'(enter_rounds);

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
  logic               round_ring;
  logic [ SLOT_W-1:0] round_slot;
  logic               round_copy;
  logic [COUNT_W-1:0] accepted_nxt;
  logic               complete;
  logic               tlast_close;
  logic               closes;

  assign seen_in      = seen_r[in_type_r[0]][in_seen];
  assign accept_held  = create && held_below;
  assign accept_in    = (same && open_r && !seen_in) || create;
  assign dup          = same && open_r && seen_in;
  assign round_ring   = create ? new_enters : open_ring_r;
  assign round_slot   = create ? new_slot : open_slot_r;
  assign round_copy   = create ? noise_copy_r : open_copy_r;

  assign accepted_nxt = (create ? '0 : accepted_r) + COUNT_W'(accept_held) + COUNT_W'(accept_in);
  assign complete     = (accept_held || accept_in) && (accepted_nxt == round_beats_r);
  assign tlast_close  = (accept_held && held_last_r) || (accept_in && in_last_r);
  assign closes       = complete || tlast_close;

  // ===========================================================================
  // Drain, idle timeout and round close
  // ===========================================================================
  logic                 drain_wait_r;
  logic [PENDING_W-1:0] drain_left_r;
  logic [  CYCLE_W-1:0] drain_stamp_r;
  logic                 drain_take;
  logic                 open_beat;
  logic                 open_drain;
  logic                 restart;
  logic                 held_after;
  logic                 waiting;
  logic                 timeout;
  logic                 timeout_close;
  logic                 open_end;
  logic [PENDING_W-1:0] pending_add;
  logic                 entry;
  logic                 drain_now;
  logic                 beat_record;
  logic [PENDING_W-1:0] pending_nxt;

  assign drain_take = i_drain_req && run_r && !drain_wait_r;
  assign open_beat = (create || open_r) && !closes;
  assign open_drain = open_beat && !drain_take;

  // idle timer
  assign restart = accept_held || accept_in || hold;
  assign held_after = hold || (held_valid_r && !good);
  assign waiting = open_drain || held_after;
  assign timeout = waiting && !restart && (i_idle != '0) && (idle_r + 1'b1 >= i_idle);
  assign timeout_close = timeout && open_drain;
  assign open_end = open_drain && !timeout;

  assign pending_add = PENDING_W'(overflow_rounds);
  assign beat_record = (erased_enter != '0) || (round_ring && (accept_held || accept_in));
  assign entry = run_r && (pending_r != '0) && (free_r != '0) && (level == '0) && !beat_record;
  assign pending_nxt = pending_r + pending_add - PENDING_W'(entry);
  assign drain_now   = (drain_take && (pending_nxt == '0))
      || (drain_wait_r && entry && (drain_left_r == PENDING_W'(1'b1)));

  // ===========================================================================
  // Explicit close
  // ===========================================================================
  // A round closes in tol_window on its last beat, or when an erased round, a
  // beat of the next round or the drain point follows. Only a close without
  // such an item (tlast or idle timeout before all beats, a drain that waits,
  // a next round that overflows) needs ITEM_CLOSE. It is sent when the queue
  // is empty, so it never costs an item slot, and dropped if an implying item
  // comes first.
  logic               close_valid_r;
  logic [ SLOT_W-1:0] close_slot_r;
  logic [  TAG_W-1:0] close_tag_r;
  logic [CYCLE_W-1:0] close_stamp_r;
  logic               implied;
  logic               old_close;
  logic               cur_close;
  logic               close_set;
  logic [ SLOT_W-1:0] close_slot;
  logic [CYCLE_W-1:0] close_stamp;
  logic               close_push;

  assign implied   = (erased_enter != '0) || (new_enters && (accept_held || accept_in)) || entry
      || drain_now;
  assign old_close = create && open_r && open_ring_r && !implied;
  assign cur_close = round_ring && (create || open_r) && !drain_now
      && ((tlast_close && !complete) || (open_beat && drain_take) || timeout_close);
  assign close_set = old_close || cur_close;
  assign close_slot = cur_close ? round_slot : open_slot_r;
  assign close_stamp = (cur_close && (accept_held || accept_in)) ? in_cycle_r : last_stamp_r;
  assign close_push = run_r && close_valid_r && !implied && !beat_record && (level == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_r) begin
      close_valid_r <= 1'b0;
    end else if (close_set) begin
      close_valid_r <= 1'b1;
    end else if (implied || close_push) begin
      close_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_set) begin
      close_slot_r  <= close_slot;
      close_tag_r   <= cur_close ? (create ? in_tag_r : tag_r) : tag_r;
      close_stamp_r <= close_stamp;
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_r) begin
      started_r    <= 1'b0;
      open_r       <= 1'b0;
      held_valid_r <= 1'b0;
      cand_valid_r <= 1'b0;
      tokens_r     <= i_rate_burst;
      phase_r      <= '0;
      idle_r       <= '0;
      entered_r    <= '0;
      slot_r       <= '0;
      pending_r    <= '0;
      drain_wait_r <= 1'b0;
    end else begin
      // stream and round
      if (create) begin
        started_r   <= 1'b1;
        tag_r       <= in_tag_r;
        open_ring_r <= new_enters;
        open_copy_r <= noise_copy_r;
        open_slot_r <= new_slot;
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

      // token bucket
      if ((i_rate_interval != '0) && (phase_r + 1'b1 >= i_rate_interval)) begin
        phase_r <= '0;
      end else begin
        phase_r <= phase_r + 1'b1;
      end
      tokens_r <= tokens_next(
          tokens_avail,
          create,
          tokens_need,
          (i_rate_interval != '0) && (phase_r + 1'b1 >= i_rate_interval),
          i_rate_burst
      );

      // idle timer
      if (restart || !waiting || timeout) begin
        idle_r <= '0;
      end else begin
        idle_r <= idle_r + 1'b1;
      end

      // ring slots and overflow
      entered_r <= entered_r + SEQ_W'(enter_rounds) + SEQ_W'(entry);
      slot_r    <= slot_wrap(slot_sum + (SLOT_W + 1)'(entry));
      pending_r <= pending_nxt;
      if (drain_take && !drain_now) begin
        drain_wait_r  <= 1'b1;
        drain_left_r  <= pending_nxt;
        drain_stamp_r <= i_cycle;
      end else if (drain_wait_r && entry) begin
        drain_left_r <= drain_left_r - 1'b1;
        drain_wait_r <= !drain_now;
      end
    end
  end

  function automatic logic [3:0] tokens_next(input logic [3:0] avail, input logic created,
                                             input logic [3:0] need, input logic refill,
                                             input logic [3:0] burst);
    logic [3:0] left;
    if (created) begin
      left = avail - need;
    end else begin
      left = avail;
    end
    if (refill && (left < burst)) begin
      left = left + 1'b1;
    end
    return left;
  endfunction

  // held beat, bitmap and entered tag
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
    if (new_enters) begin
      entered_tag_r <= in_tag_r;
    end else if (erased_enter != '0) begin
      entered_tag_r <= erased_tag + TAG_W'(erased_enter) - 1'b1;
    end else if (entry) begin
      entered_tag_r <= entered_tag_r + 1'b1;
    end
  end

  // Free slots are computed from the head of the previous cycle, which can
  // only be behind, so the count is never too high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_r) begin
      free_r <= FREE_W'(ROUNDS);
    end else begin
      free_r <= free_count(entered_r + SEQ_W'(enter_rounds) + SEQ_W'(entry), i_ring_head);
    end
  end

  function automatic logic [FREE_W-1:0] free_count(input logic [SEQ_W-1:0] entered,
                                                   input logic [SEQ_W-1:0] head);
    logic [SEQ_W-1:0] held;
    held = entered - head;
    return (32'(held) >= ROUNDS) ? '0 : FREE_W'(ROUNDS - 32'(held));
  endfunction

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
  // Records
  // ===========================================================================
  logic                                     push;
  logic [        1:0]                       record_beats;
  logic [        1:0]                       beat_typ;
  logic [        1:0][BEAT_W-1:0]           beat_index;
  logic [        1:0][       7:0][XW_W-1:0] beat_x;
  logic [        1:0][       7:0]           beat_erase;
  logic [        3:0]                       record_erased;
  logic [ SLOT_W-1:0]                       record_slot;
  logic [  TAG_W-1:0]                       record_tag;
  logic [CYCLE_W-1:0]                       record_stamp;

  always_comb begin
    record_beats = '0;
    beat_typ     = '0;
    beat_index   = '0;
    beat_x       = '0;
    beat_erase   = '0;
    if (round_ring && accept_held) begin
      record_beats  = 2'd1;
      beat_typ[0]   = held_type_r;
      beat_index[0] = held_beat_r;
      beat_x[0]     = held_x_r;
      beat_erase[0] = held_clip_r | held_leak_r | ~held_lanes_r;
    end
    if (round_ring && accept_in) begin
      beat_typ[record_beats[0]]   = in_type_r[0];
      beat_index[record_beats[0]] = in_beat;
      beat_x[record_beats[0]]     = in_x_r;
      beat_erase[record_beats[0]] = in_clip_r | in_leak_r | ~in_lanes;
      record_beats                = record_beats + 1'b1;
    end
  end

  always_comb begin
    record_erased = erased_enter;
    record_slot   = create ? slot_r : open_slot_r;
    record_tag    = (erased_enter != '0) ? erased_tag : (create ? in_tag_r : tag_r);
    record_stamp  = in_cycle_r;
    if (close_push) begin
      record_slot  = close_slot_r;
      record_tag   = close_tag_r;
      record_stamp = close_stamp_r;
    end else if (entry) begin
      record_erased = 4'd1;
      record_slot   = slot_r;
      record_tag    = entered_tag_r + 1'b1;
      record_stamp  = i_cycle;
    end
  end

  assign push = run_r && (beat_record || entry || drain_now || close_push);

  tol_ingest_items #(
      .ITEM_LIMIT(ITEM_LIMIT)
  ) u_items (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (!run_r),
      .i_push       (push),
      .i_close      (close_push),
      .i_erased     (record_erased),
      .i_slot       (record_slot),
      .i_tag        (record_tag),
      .i_stamp      (record_stamp),
      .i_beats      (record_beats),
      .i_opens      (new_enters),
      .i_copy       (round_copy),
      .i_beat_typ   (beat_typ),
      .i_beat_index (beat_index),
      .i_beat_x     (beat_x),
      .i_beat_erase (beat_erase),
      .i_drain      (drain_now),
      .i_drain_stamp(drain_take ? i_cycle : drain_stamp_r),
      .o_level      (level),
      .o_item_valid (o_item_valid),
      .o_item       (o_item),
      .o_rounds_inc (o_rounds_inc)
  );

  // ===========================================================================
  // Fault counts
  // ===========================================================================
  logic [tol_pkg::FAULT_NUM-1:0][4:0] fault_nxt;
  logic [tol_pkg::FAULT_NUM-1:0][4:0] fault_r;
  logic [                   7:0]      clip_held;
  logic [                   7:0]      clip_in;
  logic [                   7:0]      leak_held;
  logic [                   7:0]      leak_in;
  logic                               held_dropped;

  assign clip_held = (round_ring && accept_held) ? held_clip_r & held_lanes_r : '0;
  assign leak_held = (round_ring && accept_held) ? held_leak_r & held_lanes_r : '0;
  assign clip_in = (round_ring && accept_in) ? in_clip_r & in_lanes : '0;
  assign leak_in = (round_ring && accept_in) ? in_leak_r & in_lanes : '0;
  assign held_dropped = held_valid_r && (same || late || hold);

  function automatic logic [3:0] ones(input logic [7:0] flags);
    logic [3:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < 8; lane++) begin
      count = count + 4'(flags[lane]);
    end
    return count;
  endfunction

  always_comb begin
    fault_nxt = '0;
    fault_nxt[tol_pkg::FAULT_CLIPPED] = 5'(ones(clip_held)) + 5'(ones(clip_in));
    fault_nxt[tol_pkg::FAULT_LEAK] = 5'(ones(leak_held)) + 5'(ones(leak_in));
    fault_nxt[tol_pkg::FAULT_MISSING] = create ? 5'(erased_req) : '0;
    fault_nxt[tol_pkg::FAULT_LATE] = 5'(late || (same && !open_r));
    fault_nxt[tol_pkg::FAULT_DUP_BEAT] = 5'(dup);
    fault_nxt[tol_pkg::FAULT_MALFORMED] = 5'(malformed);
    fault_nxt[tol_pkg::FAULT_CORRUPT_TAG] = 5'(held_dropped) + (confirm_fail ? 5'd2 : 5'd0)
        + 5'(create && !held_below) + 5'(timeout && held_after);
    fault_nxt[tol_pkg::FAULT_RESYNC] = 5'(far && create);
    fault_nxt[tol_pkg::FAULT_OVERFLOW] = overflow_rounds;
    fault_nxt[tol_pkg::FAULT_FLUSHED] = 5'(flushed);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= '0;
    end else begin
      fault_r <= fault_nxt;
    end
  end

  assign o_fault_inc = fault_r;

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
  property p_free_slots;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) 32'(free_r) <= ROUNDS;
  endproperty
  property p_ring_not_overwritten;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      (32'(enter_rounds) + 32'(entry)) <= 32'(free_r);
  endproperty
  property p_pending_blocks;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) (pending_r != '0) |-> !new_enters;
  endproperty
  property p_erased_items;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      (erased_enter != '0) && !new_enters |-> (pending_nxt != '0);
  endproperty
  property p_tokens;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r) create |-> tokens_avail >= tokens_need;
  endproperty
  property p_drain_order;
    @(posedge i_clk) disable iff (!i_rst_n || !run_r)
      drain_wait_r |-> (drain_left_r != '0) && (drain_left_r <= pending_r);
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
  a_free_slots :
  assert property (p_free_slots);
  a_ring_not_overwritten :
  assert property (p_ring_not_overwritten);
  a_pending_blocks :
  assert property (p_pending_blocks);
  a_erased_items :
  assert property (p_erased_items);
  a_tokens :
  assert property (p_tokens);
  a_drain_order :
  assert property (p_drain_order);
  a_count_range :
  assert property (p_count_range);
  a_candidate_in_stream :
  assert property (p_candidate_in_stream);
  a_open_in_stream :
  assert property (p_open_in_stream);
`endif

endmodule
