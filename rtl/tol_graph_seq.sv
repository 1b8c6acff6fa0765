// =============================================================================
// tol_graph_seq.sv : layer sequencer, slot lanes and iteration boundaries
// =============================================================================

module tol_graph_seq #(
    parameter int unsigned NCP          = tol_pkg::NCP,
    parameter int unsigned N_MAX        = tol_pkg::N_MAX,
    parameter int unsigned W_MAX        = tol_pkg::W_MAX,
    parameter int unsigned G_MAX        = tol_pkg::G_MAX,
    parameter int unsigned NLANE        = 2 * NCP,
    parameter int unsigned LAYER_WORDS  = (G_MAX * W_MAX + 3) / 4,
    parameter int unsigned LAYER_WORD_W = (LAYER_WORDS > 1) ? $clog2(LAYER_WORDS) : 1,
    parameter int unsigned HISTORY      = 32,
    parameter int unsigned IDLE_MARGIN  = 8
) (
    input  logic                                                                  i_clk,
    input  logic                                                                  i_rst_n,
    input  logic                                                                  i_start,
    input  logic                                                                  i_abort,
    input  logic                [  tol_pkg::ROUND_W-1:0]                          i_length,
    input  logic                [  tol_pkg::QUBIT_W-1:0]                          i_n,
    input  logic                [    tol_pkg::CHECK_W:0]                          i_m,
    input  logic                [  tol_pkg::GROUP_W-1:0]                          i_groups,
    input  logic                [  tol_pkg::ROUND_W-1:0]                          i_w,
    output logic                                                                  o_layer_rd_en,
    output logic                [      LAYER_WORD_W-1:0]                          o_layer_rd_word,
    input  logic                [                   3:0][   tol_pkg::ROUND_W-1:0] i_layer_round,
    input  logic                [                   3:0][   tol_pkg::GROUP_W-1:0] i_layer_group,
    output logic                [  tol_pkg::GROUP_W-1:0]                          o_group,
    input  logic                [  tol_pkg::GROUP_W-1:0]                          i_group_rows,
    input  logic                [tol_pkg::SLOTCNT_W-1:0]                          i_group_slots,
    output logic                                                                  o_row_rd_en,
    output logic                                                                  o_row_hold,
    output logic                [  tol_pkg::GROUP_W-1:0]                          o_row_rd_group,
    output logic                                                                  o_row_rd_half,
    input  logic                [               NCP-1:0][tol_pkg::AXI_DATA_W-1:0] i_row_rd_data,
    output logic                                                                  o_slot_valid,
    input  logic                                                                  i_slot_ready,
    output tol_pkg::lane_req_t  [             NLANE-1:0]                          o_slot_lane,
    output tol_pkg::slot_info_t                                                   o_slot_info,
    input  logic                                                                  i_slot_done,
    input  logic                                                                  i_iter_start,
    input  tol_pkg::slot_info_t                                                   i_iter_info,
    input  logic                                                                  i_iter_go,
    input  logic                                                                  i_iter_cancel,
    input  logic                                                                  i_iter_abort,
    input  logic                                                                  i_iter_flush,
    output logic                                                                  o_iter_begin,
    output logic                                                                  o_iter_wait,
    output logic                                                                  o_iter_issued,
    output logic                [                  15:0]                          o_iter_cycles,
    output logic                                                                  o_pipe_idle,
    output logic                [                  31:0]                          o_dep_stalls
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NBANK = NLANE;
  localparam int unsigned BANK_SHIFT = $clog2(NBANK);
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned CHECK_W = tol_pkg::CHECK_W;
  localparam int unsigned SLOTCNT_W = tol_pkg::SLOTCNT_W;
  localparam int unsigned LIN_W = tol_pkg::LIN_W;
  localparam int unsigned VAR_W = tol_pkg::VAR_W;
  localparam int unsigned BANK_W = tol_pkg::BANK_W;
  localparam int unsigned BANKADR_W = tol_pkg::BANKADR_W;
  localparam int unsigned ENTRY_IDX_W = $clog2(4 * LAYER_WORDS + 1);
  localparam int unsigned DATA_WORDS = N_MAX * W_MAX / NBANK;
  localparam int unsigned HALF_ROUNDS = (W_MAX + 1) / 2;
  localparam int unsigned COLUMN_NONE = tol_pkg::COLUMN_NONE;
  localparam int unsigned COL_LSB = tol_pkg::ROW_COL_LSB;
  localparam int unsigned COL_PITCH = tol_pkg::ROW_COL_PITCH;
  localparam int unsigned LEN_W = 10;
  localparam int unsigned IDLE_W = $clog2(IDLE_MARGIN + 1);

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [GROUP_W-1:0]   group;
    logic [ROUND_W-1:0]   round;
    logic [GROUP_W-1:0]   rows;
    logic [SLOTCNT_W-1:0] slots;
    logic [LIN_W-1:0]     round_n;
    logic [VAR_W-1:0]     var_now;    // variable of f(0, t)
    logic [VAR_W-1:0]     var_prev;   // variable of f(0, t-1)
    logic [BANKADR_W-1:0] word_now;
    logic [BANKADR_W-1:0] word_prev;
  } prep_t;

  typedef struct packed {
    logic                 iter_first;  // first slot of an iteration
    logic                 iter_end;    // last slot of an iteration
    logic                 layer_last;
    logic                 first;
    logic                 last;
    logic                 meas;
    logic                 idle;        // odd iteration's last slot, one idle cycle before
    logic [2:0]           slot;
    logic [SLOTCNT_W-1:0] slots;
    logic [LEN_W-1:0]     predicted;   // expected read length of the layer
    logic [GROUP_W-1:0]   group;
    logic [ROUND_W-1:0]   round;
  } slot_meta_t;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((NBANK & (NBANK - 1)) != 0 || NBANK > (1 << BANK_W) || NLANE != 2 * NCP) begin : g_bad_banks
    $fatal(1, "tol_graph_seq: NCP %0d gives an unsupported bank count", NCP);
  end
  if (DATA_WORDS + G_MAX * HALF_ROUNDS > (1 << BANKADR_W)) begin : g_bad_words
    $fatal(1, "tol_graph_seq: bank words exceed %0d", 1 << BANKADR_W);
  end

  // ===========================================================================
  // Window constants
  // ===========================================================================
  logic                   flush;
  logic [    ROUND_W-1:0] length_r;
  logic [    QUBIT_W-1:0] n_r;
  logic [      CHECK_W:0] m_r;
  logic [ENTRY_IDX_W-1:0] entries_r;
  logic [      VAR_W-1:0] nl_r;
  logic [      VAR_W-1:0] nl_m_r;
  logic                   active_r;
  logic                   ready_r;

  assign flush = i_start || i_abort || i_iter_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ready_r  <= 1'b0;
    end else begin
      active_r <= (active_r && !i_abort) || i_start;
      ready_r  <= active_r && !flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      length_r  <= i_length;
      n_r       <= i_n;
      m_r       <= i_m;
      entries_r <= ENTRY_IDX_W'(32'(i_groups) * 32'(i_w));
      nl_r      <= VAR_W'(32'(i_n) * 32'(i_length));
    end
    nl_m_r <= nl_r - VAR_W'(m_r);
  end

  // ===========================================================================
  // Layer walker
  // ===========================================================================
  logic               walk_valid;
  logic               walk_pop;
  logic               walk_first;
  logic               walk_last;
  logic [GROUP_W-1:0] walk_group;
  logic [ROUND_W-1:0] walk_round;
  logic [  LIN_W-1:0] walk_round_n;
  logic [  LIN_W-1:0] walk_round_m;

  tol_graph_walk #(
      .LAYER_WORDS (LAYER_WORDS),
      .LAYER_WORD_W(LAYER_WORD_W),
      .ENTRY_IDX_W (ENTRY_IDX_W)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_ready        (ready_r),
      .i_entries      (entries_r),
      .i_length       (length_r),
      .i_n            (n_r),
      .i_m            (m_r),
      .o_layer_rd_en  (o_layer_rd_en),
      .o_layer_rd_word(o_layer_rd_word),
      .i_layer_round  (i_layer_round),
      .i_layer_group  (i_layer_group),
      .o_valid        (walk_valid),
      .i_pop          (walk_pop),
      .o_first        (walk_first),
      .o_last         (walk_last),
      .o_group        (walk_group),
      .o_round        (walk_round),
      .o_round_n      (walk_round_n),
      .o_round_m      (walk_round_m)
  );

  // ===========================================================================
  // Layer preparation
  // ===========================================================================
  logic  prep_valid_r;
  prep_t prep_r;
  prep_t prep;
  logic  prep_take;

  assign o_group = walk_group;

  always_comb begin
    logic [BANKADR_W-1:0] base;
    logic [  ROUND_W-1:0] round_prev;
    prep.first   = walk_first;
    prep.last    = walk_last;
    prep.group   = walk_group;
    prep.round   = walk_round;
    prep.round_n = walk_round_n;
    prep.rows    = (32'(i_group_rows) > NCP) ? GROUP_W'(NCP) : i_group_rows;
    if (i_group_slots < 3'd2) begin
      prep.slots = 3'd2;
    end else if (i_group_slots > 3'(tol_pkg::SLOTS_ROW_MAX)) begin
      prep.slots = 3'(tol_pkg::SLOTS_ROW_MAX);
    end else begin
      prep.slots = i_group_slots;
    end
    prep.var_now   = nl_r + VAR_W'(walk_round_m);
    prep.var_prev  = nl_m_r + VAR_W'(walk_round_m);
    base           = BANKADR_W'(DATA_WORDS + 32'(walk_group) * HALF_ROUNDS);
    round_prev     = walk_round - 1'b1;
    prep.word_now  = base + BANKADR_W'(walk_round >> 1);
    prep.word_prev = base + BANKADR_W'(round_prev >> 1);
  end

  // ===========================================================================
  // Current layer and row table reads
  // ===========================================================================
  // Row words are read in layer order, word 0 of a layer at its first slot
  // and word 1 at its third when it has more than three slots, one read in
  // flight. Word 0 of the next layer is prefetched.
  logic        cur_valid_r;
  prep_t       cur_r;
  logic  [2:0] cur_slot_r;
  logic        cur_w0_req_r;
  logic        cur_w1_req_r;
  logic        prep_w0_req_r;
  logic        rd_pend_r;
  logic        rd_pend_half_r;
  logic        cur_needs_w1;
  logic        cur_is_data;
  logic        cur_is_last;
  logic        slot_data_ok;
  logic        gen_fire;
  logic        consume;
  logic        cur_done;
  logic        cur_take;
  logic        read_cur_w0;
  logic        read_cur_w1;
  logic        read_prep_w0;
  logic        row_read;
  logic        st_free;
  logic        gen_odd_r;
  logic        gen_before;
  logic        iter_odd;

  assign cur_needs_w1 = cur_r.slots > 3'd3;
  assign cur_is_last  = (cur_slot_r == cur_r.slots - 1'b1);
  assign cur_is_data  = !cur_is_last;

  always_comb begin
    if (cur_slot_r == 3'd0) begin
      slot_data_ok = rd_pend_r && !rd_pend_half_r;
    end else if ((cur_slot_r == 3'd2) && cur_is_data) begin
      slot_data_ok = rd_pend_r && rd_pend_half_r;
    end else begin
      slot_data_ok = 1'b1;
    end
  end

  assign gen_fire  = cur_valid_r && st_free && slot_data_ok;
  assign consume   = gen_fire && ((cur_slot_r == 3'd0) || ((cur_slot_r == 3'd2) && cur_is_data));
  assign cur_done  = gen_fire && cur_is_last;
  assign cur_take  = prep_valid_r && (!cur_valid_r || cur_done);
  assign prep_take = walk_valid && (!prep_valid_r || cur_take);
  assign walk_pop  = prep_take;

  always_comb begin
    logic port;
    port = !rd_pend_r || consume;
    read_cur_w0 = port && cur_valid_r && !cur_w0_req_r;
    read_cur_w1  = port && cur_valid_r && cur_w0_req_r && cur_needs_w1 && !cur_w1_req_r
        && ((cur_slot_r != 3'd0) || consume);
    read_prep_w0 = port && prep_valid_r && !prep_w0_req_r && !read_cur_w0 && !read_cur_w1
        && (!cur_valid_r || (cur_w0_req_r && (!cur_needs_w1 || cur_w1_req_r)));
    row_read = read_cur_w0 || read_cur_w1 || read_prep_w0;
  end

  assign o_row_rd_en    = row_read;
  assign o_row_hold     = rd_pend_r;
  assign o_row_rd_group = read_prep_w0 ? prep_r.group : cur_r.group;
  assign o_row_rd_half  = read_cur_w1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      prep_valid_r   <= 1'b0;
      prep_w0_req_r  <= 1'b0;
      cur_valid_r    <= 1'b0;
      cur_w0_req_r   <= 1'b0;
      cur_w1_req_r   <= 1'b0;
      cur_slot_r     <= '0;
      rd_pend_r      <= 1'b0;
      rd_pend_half_r <= 1'b0;
    end else begin
      if (row_read) begin
        rd_pend_r      <= 1'b1;
        rd_pend_half_r <= read_cur_w1;
      end else if (consume) begin
        rd_pend_r <= 1'b0;
      end

      if (cur_take) begin
        cur_valid_r  <= 1'b1;
        cur_slot_r   <= '0;
        cur_w0_req_r <= prep_w0_req_r || read_prep_w0;
        cur_w1_req_r <= 1'b0;
      end else begin
        if (cur_done) begin
          cur_valid_r <= 1'b0;
        end else if (gen_fire) begin
          cur_slot_r <= cur_slot_r + 1'b1;
        end
        if (read_cur_w0) begin
          cur_w0_req_r <= 1'b1;
        end
        if (read_cur_w1) begin
          cur_w1_req_r <= 1'b1;
        end
      end

      if (prep_take) begin
        prep_valid_r  <= 1'b1;
        prep_w0_req_r <= 1'b0;
      end else begin
        if (cur_take) begin
          prep_valid_r <= 1'b0;
        end
        if (read_prep_w0) begin
          prep_w0_req_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_take) begin
      prep_r <= prep;
    end
    if (cur_take) begin
      cur_r <= prep_r;
    end
  end

  // ===========================================================================
  // Slot lanes
  // ===========================================================================
  // Slots 0 and 2 take their columns from the RAM word just read, slots 1
  // and 3 from the second column pair kept at slots 0 and 2, and the
  // measurement slot from the check numbers kept at slot 0.
  localparam int unsigned PAIR_W = 2 * COL_PITCH;

  logic               [LEN_W-1:0]              predicted;
  logic               [LEN_W-1:0]              layer_predicted;
  logic               [  NCP-1:0][ PAIR_W-1:0] pair_r;
  logic               [  NCP-1:0][CHECK_W-1:0] check_r;
  tol_pkg::lane_req_t [NLANE-1:0]              lanes;
  slot_meta_t                                  meta;

  always_ff @(posedge i_clk) begin
    if (consume) begin
      for (int unsigned k = 0; k < NCP; k++) begin
        pair_r[k] <= i_row_rd_data[k][COL_LSB+PAIR_W+:PAIR_W];
      end
    end
    if (gen_fire && (cur_slot_r == 3'd0)) begin
      for (int unsigned k = 0; k < NCP; k++) begin
        check_r[k] <= i_row_rd_data[k][tol_pkg::ROW_CHECK_LSB+:CHECK_W];
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NCP; k++) begin
      logic [PAIR_W-1:0] pair;
      logic              used;
      used = (k < 32'(cur_r.rows));
      pair = cur_slot_r[0] ? pair_r[k] : i_row_rd_data[k][COL_LSB+:PAIR_W];
      for (int unsigned p = 0; p < 2; p++) begin
        logic [QUBIT_W-1:0] column;
        logic [  LIN_W-1:0] index;
        logic [  VAR_W-1:0] variable;
        logic               at_now;
        at_now   = (p == 1);
        column   = pair[p*COL_PITCH+:QUBIT_W];
        index    = cur_r.round_n + LIN_W'(column);
        variable = (at_now ? cur_r.var_now : cur_r.var_prev) + VAR_W'(check_r[k]);
        if (cur_is_data) begin
          lanes[2*k+p].valid    = used && (32'(column) != COLUMN_NONE);
          lanes[2*k+p].bank     = BANK_W'(32'(index) & (NBANK - 1));
          lanes[2*k+p].addr     = BANKADR_W'(32'(index) >> BANK_SHIFT);
          lanes[2*k+p].variable = VAR_W'(index);
        end else begin
          lanes[2*k+p].valid    = used && (at_now || (cur_r.round != '0));
          lanes[2*k+p].bank     = BANK_W'(2 * k + 32'(at_now ? cur_r.round[0] : !cur_r.round[0]));
          lanes[2*k+p].addr     = at_now ? cur_r.word_now : cur_r.word_prev;
          lanes[2*k+p].variable = variable;
        end
      end
    end
  end

  // slot parity of the iteration, exact in its last layer
  assign gen_before = !(cur_r.first && (cur_slot_r == 3'd0)) && gen_odd_r;
  assign iter_odd = gen_before ^ cur_r.slots[0] ^ cur_slot_r[0];

  // the last layer of an odd iteration reads one cycle longer
  assign layer_predicted = ((predicted > LEN_W'(cur_r.slots)) ? predicted : LEN_W'(cur_r.slots))
      + LEN_W'(cur_r.last && iter_odd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      gen_odd_r <= 1'b0;
    end else if (gen_fire) begin
      gen_odd_r <= !gen_before;
    end
  end

  always_comb begin
    meta.first      = (cur_slot_r == 3'd0);
    meta.last       = cur_is_last;
    meta.meas       = cur_is_last;
    meta.idle       = cur_r.last && cur_is_last && iter_odd;
    meta.slot       = cur_slot_r;
    meta.slots      = cur_r.slots;
    meta.predicted  = layer_predicted;
    meta.group      = cur_r.group;
    meta.round      = cur_r.round;
    meta.layer_last = cur_r.last;
    meta.iter_first = cur_r.first && (cur_slot_r == 3'd0);
    meta.iter_end   = cur_r.last && cur_is_last;
  end

  // ===========================================================================
  // Staged slot
  // ===========================================================================
  logic                           st_valid_r;
  tol_pkg::lane_req_t [NLANE-1:0] st_lane_r;
  slot_meta_t                     st_r;
  logic                           out_load;

  assign st_free = !st_valid_r || out_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      st_valid_r <= 1'b0;
    end else if (gen_fire) begin
      st_valid_r <= 1'b1;
    end else if (out_load) begin
      st_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_fire) begin
      st_lane_r <= lanes;
      st_r      <= meta;
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================
  logic                [                 15:0] iter_len_r;
  logic                                        pend_valid_r;
  tol_pkg::slot_info_t                         pend_info_r;
  logic                                        iter_valid_r;
  tol_pkg::slot_info_t                         iter_info_r;
  logic                                        iter_started_r;
  logic                                        iter_last_loaded_r;
  logic                                        gap_seen_r;
  logic                                        idle_ok;
  logic                                        abort_r;
  logic                                        out_valid_r;
  // only the flags and the layer of the slot are read after acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t                                  out_meta_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        out_accept;
  logic                                        out_free;
  logic                                        iter_end_accept;
  logic                                        prev_ended;
  logic                                        begin_ready;
  logic                                        iter_begin;
  logic                                        iter_slot_ok;
  logic                                        layer_ok;
  logic                                        il_valid_r;
  logic                                        any_remain;
  logic                [tol_pkg::MSGADR_W-1:0] msg_count_r;
  logic                [tol_pkg::MSGADR_W-1:0] msg_next;

  assign out_accept = out_valid_r && i_slot_ready;
  assign out_free = !out_valid_r || out_accept;
  assign iter_end_accept = out_accept && out_meta_r.iter_end;

  // The message memory pairs slot words, so the last slot of an odd
  // iteration follows one cycle in which the memory was ready and offered
  // nothing. It is logged in the last layer and replayed on the write side.
  // Read-end padding before the slot counts as that cycle.
  assign idle_ok = !st_r.idle || (!out_valid_r && (i_slot_ready || gap_seen_r));
  assign prev_ended = !iter_valid_r || (iter_last_loaded_r && iter_end_accept);
  assign begin_ready = pend_valid_r && prev_ended && st_valid_r && st_r.iter_first && !abort_r;
  assign iter_begin = begin_ready && i_iter_go && !i_iter_cancel;

  assign iter_slot_ok = !st_r.iter_first || iter_begin || (iter_valid_r && !iter_started_r);
  assign out_load = st_valid_r && out_free && iter_slot_ok && layer_ok && idle_ok
      && !(abort_r && st_r.first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pend_valid_r       <= 1'b0;
      iter_valid_r       <= 1'b0;
      iter_started_r     <= 1'b0;
      iter_last_loaded_r <= 1'b0;
      gap_seen_r         <= 1'b0;
      abort_r            <= 1'b0;
      iter_len_r         <= '0;
    end else begin
      if (i_iter_start) begin
        pend_valid_r <= 1'b1;
      end else if (iter_begin || i_iter_cancel) begin
        pend_valid_r <= 1'b0;
      end

      if (i_iter_abort) begin
        abort_r <= 1'b1;
      end

      if (iter_begin) begin
        iter_valid_r       <= 1'b1;
        iter_started_r     <= 1'b0;
        iter_last_loaded_r <= 1'b0;
        iter_len_r         <= 16'd1;
      end else begin
        if (iter_end_accept || (abort_r && !il_valid_r && !out_valid_r)) begin
          iter_valid_r <= 1'b0;
        end
        if (out_load) begin
          iter_started_r <= 1'b1;
        end
        if (out_load && st_r.iter_end) begin
          iter_last_loaded_r <= 1'b1;
        end
        if (iter_len_r != '1) begin
          iter_len_r <= iter_len_r + 1'b1;
        end
      end

      gap_seen_r <= !out_valid_r && (i_slot_ready || gap_seen_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_iter_start) begin
      pend_info_r <= i_iter_info;
    end
    if (iter_begin) begin
      iter_info_r <= pend_info_r;
    end
  end

  // iteration length, from the begin to the first cycle the next may begin
  logic        issued_r;
  logic [15:0] cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      issued_r <= 1'b0;
    end else begin
      issued_r <= iter_end_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (iter_end_accept) begin
      cycles_r <= iter_len_r;
    end
  end

  assign o_iter_begin  = iter_begin;
  assign o_iter_wait   = begin_ready;
  assign o_iter_issued = issued_r;
  assign o_iter_cycles = cycles_r;

  // ===========================================================================
  // Output slot
  // ===========================================================================
  tol_pkg::lane_req_t [NLANE-1:0] out_lane_r;
  tol_pkg::slot_info_t out_info_r;
  tol_pkg::slot_info_t info;
  tol_pkg::slot_info_t run_info;

  assign msg_next = st_r.iter_first ? '0 : msg_count_r;
  assign run_info = iter_begin ? pend_info_r : iter_info_r;

  always_comb begin
    info            = run_info;
    info.msg_addr   = msg_next;
    info.slot       = st_r.slot;
    info.first_slot = st_r.first;
    info.last_slot  = st_r.last;
    info.meas       = st_r.meas;
    info.round      = st_r.round;
    info.group      = st_r.group;
    info.iter_last  = st_r.layer_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      out_valid_r <= 1'b0;
      msg_count_r <= '0;
    end else begin
      if (out_load) begin
        out_valid_r <= 1'b1;
        msg_count_r <= msg_next + 1'b1;
      end else if (out_accept) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_lane_r <= st_lane_r;
      out_info_r <= info;
      out_meta_r <= st_r;
    end
  end

  assign o_slot_valid = out_valid_r;
  assign o_slot_lane  = out_lane_r;
  assign o_slot_info  = out_info_r;

  // ===========================================================================
  // Layer hazards
  // ===========================================================================

  tol_graph_hazard #(
      .G_MAX  (G_MAX),
      .HISTORY(HISTORY),
      .LEN_W  (LEN_W)
  ) u_hazard (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_flush        (flush),
      .i_slot_ready   (i_slot_ready),
      .i_out_valid    (out_valid_r),
      .i_out_first    (out_meta_r.first),
      .i_out_last     (out_meta_r.last),
      .i_out_group    (out_meta_r.group),
      .i_out_round    (out_meta_r.round),
      .i_load_first   (out_load && st_r.first),
      .i_st_first     (st_r.first),
      .i_st_last      (st_r.last),
      .i_st_group     (st_r.group),
      .i_st_round     (st_r.round),
      .i_st_predicted (st_r.predicted),
      .i_st_waits     (st_valid_r && st_r.first && out_free && iter_slot_ok && !abort_r),
      .i_predict_group(cur_r.group),
      .o_predicted    (predicted),
      .o_layer_ok     (layer_ok),
      .o_issuing      (il_valid_r),
      .o_in_flight    (any_remain),
      .o_dep_stalls   (o_dep_stalls)
  );

  // ===========================================================================
  // Pipe idle
  // ===========================================================================
  logic              busy;
  logic [IDLE_W-1:0] idle_count_r;

  assign busy = iter_valid_r || out_valid_r || il_valid_r || any_remain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || busy) begin
      idle_count_r <= '0;
    end else if (32'(idle_count_r) < IDLE_MARGIN) begin
      idle_count_r <= idle_count_r + 1'b1;
    end
  end

  assign o_pipe_idle = !busy && (32'(idle_count_r) == IDLE_MARGIN);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // a cycle since the last acceptance with the memory ready and no slot
  logic a_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || out_accept) begin
      a_gap_r <= 1'b0;
    end else if (i_slot_ready && !o_slot_valid) begin
      a_gap_r <= 1'b1;
    end
  end

  property p_slot_stable;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (o_slot_valid && !i_slot_ready) |=> (o_slot_valid && $stable(
        o_slot_info
    ) && $stable(
        o_slot_lane
    ));
  endproperty
  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n || flush) i_iter_start |-> !pend_valid_r;
  endproperty
  // the measurement slot is conflict free, so it is done when accepted
  property p_meas_single;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (out_accept && out_meta_r.meas) |-> ##[0:4] i_slot_done;
  endproperty
  property p_begin_budget;
    @(posedge i_clk) disable iff (!i_rst_n) iter_begin |-> i_iter_go;
  endproperty
  // the idle cycle of an odd iteration comes right before its last slot
  property p_odd_idle;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (out_accept && out_meta_r.iter_end && !o_slot_info.msg_addr[0]) |-> a_gap_r;
  endproperty
  property p_idle_parity;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (out_load && st_r.iter_end) |-> (st_r.idle == !msg_next[0]);
  endproperty
  a_slot_stable :
  assert property (p_slot_stable);
  a_odd_idle :
  assert property (p_odd_idle);
  a_idle_parity :
  assert property (p_idle_parity);
  a_one_grant :
  assert property (p_one_grant);
  a_meas_single :
  assert property (p_meas_single);
  a_begin_budget :
  assert property (p_begin_budget);
`endif

endmodule
