// =============================================================================
// tol_window.sv : round ring, window scheduling, engine load and readout
// =============================================================================

module tol_window #(
    parameter int unsigned N_MAX       = tol_pkg::N_MAX,
    parameter int unsigned M_MAX       = tol_pkg::M_MAX,
    parameter int unsigned W_MAX       = tol_pkg::W_MAX,
    parameter int unsigned NLANE       = tol_pkg::NLANE,
    parameter int unsigned LLR_LATENCY = 14
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_item_valid,
    input  tol_pkg::llr_item_t                             i_item,
    input  logic                                           i_run,
    // The engines read the other fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::dec_cfg_t                              i_cfg,
    // Only the window and budget fields of the staged configuration are read.
    input  tol_pkg::dec_cfg_t                              i_staged_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [  tol_pkg::CYCLE_W-1:0] i_cycle,
    output logic                  [    tol_pkg::SEQ_W-1:0] o_ring_head,
    output logic                  [                   4:0] o_ring_level,
    output logic                  [                   4:0] o_backlog,
    output logic                                           o_busy,
    output logic                                           o_drain_pending,
    output logic                                           o_drain_done,
    input  logic                                           i_record_done,
    input  logic                                           i_swap_pending,
    output logic                                           o_swap_grant,
    input  logic                                           i_swap_done,
    output logic                                           o_ldx_valid,
    input  logic                                           i_ldx_ready,
    output logic                                           o_ldx_meas,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_ldx_round,
    output logic                  [  tol_pkg::QUBIT_W-1:0] o_ldx_base,
    output tol_pkg::llr_t         [             NLANE-1:0] o_ldx_prior,
    output logic                  [             NLANE-1:0] o_ldx_det,
    output logic                  [             NLANE-1:0] o_ldx_lane,
    output logic                                           o_ldz_valid,
    input  logic                                           i_ldz_ready,
    output logic                                           o_ldz_meas,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_ldz_round,
    output logic                  [  tol_pkg::QUBIT_W-1:0] o_ldz_base,
    output tol_pkg::llr_t         [             NLANE-1:0] o_ldz_prior,
    output logic                  [             NLANE-1:0] o_ldz_det,
    output logic                  [             NLANE-1:0] o_ldz_lane,
    output logic                                           o_start,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_length,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_commit,
    output logic                  [  tol_pkg::CYCLE_W-1:0] o_deadline,
    output logic                  [  tol_pkg::CYCLE_W-1:0] o_queue_limit,
    input  logic                                           i_done_x,
    input  logic                                           i_done_z,
    input  logic                                           i_converged_x,
    input  logic                                           i_converged_z,
    input  logic                                           i_budget_limited_x,
    input  logic                                           i_budget_limited_z,
    input  logic                  [   tol_pkg::ITER_W-1:0] i_iterations_x,
    input  logic                  [   tol_pkg::ITER_W-1:0] i_iterations_z,
    input  logic                  [tol_pkg::RESTART_W-1:0] i_restarts_x,
    input  logic                  [tol_pkg::RESTART_W-1:0] i_restarts_z,
    input  tol_pkg::osd_result_t                           i_osd_x,
    input  tol_pkg::osd_result_t                           i_osd_z,
    output logic                                           o_rdx_valid,
    input  logic                                           i_rdx_ready,
    output logic                                           o_rdx_meas,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_rdx_round,
    output logic                  [  tol_pkg::QUBIT_W-1:0] o_rdx_base,
    input  logic                                           i_rdx_valid,
    input  logic                  [             NLANE-1:0] i_rdx_bits,
    output logic                                           o_rdz_valid,
    input  logic                                           i_rdz_ready,
    output logic                                           o_rdz_meas,
    output logic                  [  tol_pkg::ROUND_W-1:0] o_rdz_round,
    output logic                  [  tol_pkg::QUBIT_W-1:0] o_rdz_base,
    input  logic                                           i_rdz_valid,
    input  logic                  [             NLANE-1:0] i_rdz_bits,
    output logic                                           o_release,
    output logic                                           o_hdr_valid,
    input  logic                                           i_hdr_ready,
    output tol_pkg::commit_hdr_t                           o_hdr,
    output logic                                           o_word_valid,
    output tol_pkg::commit_word_t                          o_word
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================
  localparam int unsigned SEQ_W = tol_pkg::SEQ_W;
  localparam int unsigned SLOT_W = tol_pkg::SLOT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned TAG_W = tol_pkg::TAG_W;
  localparam int unsigned ROUNDS = tol_pkg::RING_ROUNDS;
  localparam int unsigned CARRY_W = tol_pkg::carry_w(M_MAX, NLANE);

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_LOAD,
    WIN_DECODE,
    WIN_HEADER,
    WIN_READ_X,
    WIN_READ_Z
  } win_state_e;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (W_MAX < 2 || W_MAX >= (1 << ROUND_W) || 2 * W_MAX > ROUNDS) begin : g_bad_window
    $fatal(1, "tol_window: W_MAX %0d out of range", W_MAX);
  end

  // ===========================================================================
  // Rounds in the ring
  // ===========================================================================
  logic               beat_x;
  logic               beat_z;
  logic               beat_opens;
  logic               close_round;
  logic               new_round;
  logic [ SLOT_W-1:0] skipped;
  logic               is_drain;
  logic [ SLOT_W-1:0] beat_slot;
  logic [ SLOT_W-1:0] close_slot;
  logic [  SEQ_W-1:0] created_r;
  logic [  SEQ_W-1:0] closed_r;
  logic [ ROUNDS-1:0] erased_r;
  logic [CYCLE_W-1:0] stamp_r     [ROUNDS];
  logic [  TAG_W-1:0] tag_r       [ROUNDS];

  tol_window_rounds #(
      .N_MAX      (N_MAX),
      .M_MAX      (M_MAX),
      .LLR_LATENCY(LLR_LATENCY)
  ) u_rounds (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_item_valid(i_item_valid),
      .i_head      (i_item.head),
      .i_n         (i_cfg.n),
      .i_m_x       (i_cfg.m_x),
      .i_m_z       (i_cfg.m_z),
      .o_beat_x    (beat_x),
      .o_beat_z    (beat_z),
      .o_open      (beat_opens),
      .o_close     (close_round),
      .o_new_round (new_round),
      .o_skipped   (skipped),
      .o_drain     (is_drain),
      .o_beat_slot (beat_slot),
      .o_close_slot(close_slot),
      .o_created   (created_r),
      .o_closed    (closed_r),
      .o_erased    (erased_r),
      .o_stamp     (stamp_r),
      .o_tag       (tag_r)
  );

  // ===========================================================================
  // Window start, drain point and window in decode
  // ===========================================================================
  win_state_e               state_r;
  win_state_e               state_nxt;
  logic                     window_start;
  logic       [ROUND_W-1:0] start_length;
  logic       [  SEQ_W-1:0] base;
  logic       [ SLOT_W-1:0] base_slot;
  logic                     first_window;
  logic       [  SEQ_W-1:0] ring_end;
  logic                     drain_valid;
  logic       [  SEQ_W-1:0] drain_end;
  logic                     drain_finish;
  logic       [  SEQ_W-1:0] window_base;
  logic       [ SLOT_W-1:0] window_slot;
  logic       [ROUND_W-1:0] window_length;
  logic       [ROUND_W-1:0] window_commit;
  logic                     window_final;
  logic       [CYCLE_W-1:0] window_stamp;
  logic       [CYCLE_W-1:0] deadline;
  logic       [ROUND_W-1:0] erased_count;
  logic                     walk_busy;
  logic                     release_pulse;
  logic                     grant_r;

  tol_window_start #(
      .W_MAX(W_MAX)
  ) u_start (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (i_run),
      .i_idle         (state_r == WIN_IDLE),
      .i_hold         (i_swap_pending || grant_r),
      .i_drain        (is_drain),
      .i_drain_stamp  (i_item.head.stamp),
      .i_created      (created_r),
      .i_closed       (closed_r),
      .i_stamp        (stamp_r),
      .i_erased       (erased_r),
      .i_w            (i_cfg.w),
      .i_c            (i_cfg.c),
      .i_bound        (i_cfg.latency_bound),
      .i_cycle        (i_cycle),
      .i_release      (release_pulse),
      .i_record_done  (i_record_done),
      .o_start        (window_start),
      .o_length       (start_length),
      .o_base         (base),
      .o_base_slot    (base_slot),
      .o_first        (first_window),
      .o_end          (ring_end),
      .o_drain_valid  (drain_valid),
      .o_drain_end    (drain_end),
      .o_drain_done   (drain_finish),
      .o_window_base  (window_base),
      .o_window_slot  (window_slot),
      .o_window_length(window_length),
      .o_window_commit(window_commit),
      .o_window_final (window_final),
      .o_window_stamp (window_stamp),
      .o_deadline     (deadline),
      .o_erased       (erased_count),
      .o_walk_busy    (walk_busy)
  );

  // ===========================================================================
  // Window sequence
  // ===========================================================================
  logic             loaded;
  logic             both_done;
  logic             hdr_fire;
  logic             load_busy [2];
  logic             read_busy [2];
  logic [     31:0] number_r;
  logic [SEQ_W-1:0] head_r;
  logic             start_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      WIN_IDLE: begin
        if (window_start) begin
          state_nxt = WIN_LOAD;
        end
      end
      WIN_LOAD: begin
        if (loaded) begin
          state_nxt = WIN_DECODE;
        end
      end
      WIN_DECODE: begin
        if (both_done) begin
          state_nxt = WIN_HEADER;
        end
      end
      WIN_HEADER: begin
        if (hdr_fire) begin
          state_nxt = WIN_READ_X;
        end
      end
      WIN_READ_X: begin
        if (!read_busy[0]) begin
          state_nxt = WIN_READ_Z;
        end
      end
      WIN_READ_Z: begin
        if (!read_busy[1]) begin
          state_nxt = WIN_IDLE;
        end
      end
      default: begin
        state_nxt = WIN_IDLE;
      end
    endcase
  end

  assign release_pulse = (state_r == WIN_READ_Z) && !read_busy[1];

  // A loaded final window keeps only its last round in the ring, for the
  // syndrome bits of the next window. Its other slots can take new rounds
  // while it decodes, so the first tag is taken at the start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_r  <= WIN_IDLE;
      number_r <= '0;
      head_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (loaded) begin
        head_r <= window_final ? ring_end - 1'b1 : window_base;
      end
      if (release_pulse) begin
        number_r <= number_r + 1'b1;
      end
    end
  end

  assign loaded = (state_r == WIN_LOAD) && !load_busy[0] && !load_busy[1] && !walk_busy;

  logic [TAG_W-1:0] window_tag_r;

  always_ff @(posedge i_clk) begin
    if (window_start) begin
      window_tag_r <= tag_r[base_slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      start_r <= 1'b0;
    end else begin
      start_r <= loaded;
    end
  end

  assign o_start    = start_r;
  assign o_length   = window_length;
  assign o_commit   = window_commit;
  assign o_deadline = deadline;

  // ===========================================================================
  // Engine results and header
  // ===========================================================================
  logic                 done_x_r;
  logic                 done_z_r;
  tol_pkg::osd_result_t osd_x_r;
  tol_pkg::osd_result_t osd_z_r;
  logic                 hdr_valid_r;
  tol_pkg::commit_hdr_t hdr_r;

  assign both_done = (state_r == WIN_DECODE) && (done_x_r || i_done_x) && (done_z_r || i_done_z);
  assign hdr_fire  = hdr_valid_r && i_hdr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || (state_r != WIN_DECODE)) begin
      done_x_r <= 1'b0;
      done_z_r <= 1'b0;
    end else begin
      done_x_r <= done_x_r || i_done_x;
      done_z_r <= done_z_r || i_done_z;
    end
  end

  // the OSD result is valid only in the cycle of its done
  always_ff @(posedge i_clk) begin
    if (i_done_x) begin
      osd_x_r <= i_osd_x;
    end
    if (i_done_z) begin
      osd_z_r <= i_osd_z;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      hdr_valid_r <= 1'b0;
    end else if (both_done) begin
      hdr_valid_r <= 1'b1;
    end else if (hdr_fire) begin
      hdr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (both_done) begin
      hdr_r.window       <= number_r;
      hdr_r.first_tag    <= window_tag_r;
      hdr_r.committed    <= window_commit;
      hdr_r.length       <= window_length;
      hdr_r.final_window <= window_final;
      hdr_r.erased       <= erased_count;
      hdr_r.start_stamp  <= window_stamp;
      hdr_r.iter_x       <= i_iterations_x;
      hdr_r.iter_z       <= i_iterations_z;
      hdr_r.restart_x    <= i_restarts_x;
      hdr_r.restart_z    <= i_restarts_z;
      hdr_r.conv_x       <= i_converged_x;
      hdr_r.conv_z       <= i_converged_z;
      hdr_r.budget_x     <= i_budget_limited_x;
      hdr_r.budget_z     <= i_budget_limited_z;
      hdr_r.osd_x        <= i_done_x ? i_osd_x : osd_x_r;
      hdr_r.osd_z        <= i_done_z ? i_osd_z : osd_z_r;
    end
  end

  assign o_hdr_valid = hdr_valid_r;
  assign o_hdr       = hdr_r;

  // ===========================================================================
  // Store, load, FIFO and readout per type
  // ===========================================================================
  logic                                         beat_wr     [2];
  logic                  [  tol_pkg::CHECK_W:0] check_count [2];
  logic                                         read_start  [2];
  logic                                         carry_valid [2];
  logic                  [         CARRY_W-1:0] carry_index [2];
  logic                  [           NLANE-1:0] carry_bits  [2];
  logic                                         word_valid  [2];
  tol_pkg::commit_word_t                        word        [2];
  logic                                         ld_valid    [2];
  logic                                         ld_ready    [2];
  logic                                         ld_meas     [2];
  logic                  [         ROUND_W-1:0] ld_round    [2];
  logic                  [tol_pkg::QUBIT_W-1:0] ld_base     [2];
  tol_pkg::llr_t         [           NLANE-1:0] ld_prior    [2];
  logic                  [           NLANE-1:0] ld_det      [2];
  logic                  [           NLANE-1:0] ld_lane     [2];
  logic                                         rd_valid    [2];
  logic                                         rd_ready    [2];
  logic                                         rd_meas     [2];
  logic                  [         ROUND_W-1:0] rd_round    [2];
  logic                  [tol_pkg::QUBIT_W-1:0] rd_base     [2];
  logic                                         answer_valid[2];
  logic                  [           NLANE-1:0] answer_bits [2];

  assign beat_wr      = '{beat_x, beat_z};
  assign check_count  = '{i_cfg.m_x, i_cfg.m_z};
  assign read_start   = '{hdr_fire, (state_r == WIN_READ_X) && !read_busy[0]};
  assign ld_ready     = '{i_ldx_ready, i_ldz_ready};
  assign rd_ready     = '{i_rdx_ready, i_rdz_ready};
  assign answer_valid = '{i_rdx_valid, i_rdz_valid};
  assign answer_bits  = '{i_rdx_bits, i_rdz_bits};

  for (genvar typ = 0; typ < 2; typ++) begin : g_type
    // widths of the store and load ports
    localparam int unsigned BANKS = tol_pkg::ring_banks(NLANE);
    localparam int unsigned WORD_W = tol_pkg::ring_word_w(N_MAX, M_MAX, NLANE);
    localparam int unsigned ROW_W = tol_pkg::ring_row_w(N_MAX, M_MAX, NLANE);
    localparam int unsigned OFFSET_W = tol_pkg::ring_offset_w(NLANE);
    localparam int unsigned LEVEL_W = tol_pkg::LOAD_LEVEL_W;

    logic                                              store_active;
    logic                                              issue;
    logic                                              issue_push;
    logic                                              read_meas;
    logic                                              read_first;
    logic [         ROUND_W-1:0]                       read_round;
    logic [         CARRY_W-1:0]                       read_index;
    logic [tol_pkg::QUBIT_W-1:0]                       read_base;
    logic [tol_pkg::QUBIT_W-1:0]                       read_remaining;
    logic [        OFFSET_W-1:0]                       read_offset;
    logic                                              read_straddle;
    logic [          WORD_W-1:0]                       read_word;
    logic [          SLOT_W-1:0]                       read_slot;
    logic [           BANKS-1:0][8*tol_pkg::LLR_W-1:0] bank_data;
    logic [           ROW_W-1:0]                       row_data;
    logic                                              stages_busy;
    logic [                 2:0]                       inflight;
    logic                                              beat_push;
    logic                                              beat_meas;
    logic [         ROUND_W-1:0]                       beat_round;
    logic [tol_pkg::QUBIT_W-1:0]                       beat_base;
    logic [           NLANE-1:0][  tol_pkg::LLR_W-1:0] beat_prior;
    logic [           NLANE-1:0]                       beat_det;
    logic [           NLANE-1:0]                       beat_lane;
    logic [         LEVEL_W-1:0]                       fifo_level;

    tol_window_store #(
        .N_MAX(N_MAX),
        .M_MAX(M_MAX),
        .NLANE(NLANE)
    ) u_store (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_n          (i_cfg.n),
        .i_m          (check_count[typ]),
        .i_wr_valid   (beat_wr[typ]),
        .i_wr_slot    (beat_slot),
        .i_wr_beat    (i_item.head.beat),
        .i_wr_llr     (i_item.llr),
        .i_open       (beat_opens),
        .i_close      (close_round),
        .i_close_slot (close_slot),
        .i_load_start (window_start),
        .i_load_slot  (base_slot),
        .i_load_length(start_length),
        .i_load_first (first_window),
        .i_level      (fifo_level),
        .i_inflight   (inflight),
        .o_active     (store_active),
        .o_issue      (issue),
        .o_push       (issue_push),
        .o_meas       (read_meas),
        .o_first      (read_first),
        .o_round      (read_round),
        .o_index      (read_index),
        .o_base       (read_base),
        .o_remaining  (read_remaining),
        .o_offset     (read_offset),
        .o_straddle   (read_straddle),
        .o_word       (read_word),
        .o_slot       (read_slot),
        .o_bank_data  (bank_data),
        .o_row_data   (row_data)
    );

    tol_window_load #(
        .N_MAX(N_MAX),
        .M_MAX(M_MAX),
        .NLANE(NLANE)
    ) u_load (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_issue      (issue),
        .i_push       (issue_push),
        .i_meas       (read_meas),
        .i_first      (read_first),
        .i_round      (read_round),
        .i_index      (read_index),
        .i_base       (read_base),
        .i_remaining  (read_remaining),
        .i_offset     (read_offset),
        .i_straddle   (read_straddle),
        .i_word       (read_word),
        .i_slot       (read_slot),
        .i_erased     (erased_r),
        .i_bank_data  (bank_data),
        .i_row_data   (row_data),
        .i_load_start (window_start),
        .i_carry_valid(carry_valid[typ]),
        .i_carry_index(carry_index[typ]),
        .i_carry_bits (carry_bits[typ]),
        .o_busy       (stages_busy),
        .o_inflight   (inflight),
        .o_push       (beat_push),
        .o_meas       (beat_meas),
        .o_round      (beat_round),
        .o_base       (beat_base),
        .o_prior      (beat_prior),
        .o_det        (beat_det),
        .o_lane       (beat_lane)
    );

    tol_window_fifo #(
        .NLANE(NLANE)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_run  (i_run),
        .i_valid(beat_push),
        .i_meas (beat_meas),
        .i_round(beat_round),
        .i_base (beat_base),
        .i_prior(beat_prior),
        .i_det  (beat_det),
        .i_lane (beat_lane),
        .o_level(fifo_level),
        .o_valid(ld_valid[typ]),
        .i_ready(ld_ready[typ]),
        .o_meas (ld_meas[typ]),
        .o_round(ld_round[typ]),
        .o_base (ld_base[typ]),
        .o_prior(ld_prior[typ]),
        .o_det  (ld_det[typ]),
        .o_lane (ld_lane[typ])
    );

    assign load_busy[typ] = store_active || stages_busy || ld_valid[typ];

    tol_window_readout #(
        .N_MAX(N_MAX),
        .M_MAX(M_MAX),
        .NLANE(NLANE),
        .TYPE (1'(typ))
    ) u_readout (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_start      (read_start[typ]),
        .i_commit     (window_commit),
        .i_n          (i_cfg.n),
        .i_m          (check_count[typ]),
        .o_busy       (read_busy[typ]),
        .o_rd_valid   (rd_valid[typ]),
        .i_rd_ready   (rd_ready[typ]),
        .o_rd_meas    (rd_meas[typ]),
        .o_rd_round   (rd_round[typ]),
        .o_rd_base    (rd_base[typ]),
        .i_rd_valid   (answer_valid[typ]),
        .i_rd_bits    (answer_bits[typ]),
        .o_word_valid (word_valid[typ]),
        .o_word       (word[typ]),
        .o_carry_valid(carry_valid[typ]),
        .o_carry_index(carry_index[typ]),
        .o_carry_bits (carry_bits[typ])
    );
  end

  // engine ports
  assign o_ldx_valid  = ld_valid[0];
  assign o_ldx_meas   = ld_meas[0];
  assign o_ldx_round  = ld_round[0];
  assign o_ldx_base   = ld_base[0];
  assign o_ldx_prior  = ld_prior[0];
  assign o_ldx_det    = ld_det[0];
  assign o_ldx_lane   = ld_lane[0];
  assign o_ldz_valid  = ld_valid[1];
  assign o_ldz_meas   = ld_meas[1];
  assign o_ldz_round  = ld_round[1];
  assign o_ldz_base   = ld_base[1];
  assign o_ldz_prior  = ld_prior[1];
  assign o_ldz_det    = ld_det[1];
  assign o_ldz_lane   = ld_lane[1];
  assign o_rdx_valid  = rd_valid[0];
  assign o_rdx_meas   = rd_meas[0];
  assign o_rdx_round  = rd_round[0];
  assign o_rdx_base   = rd_base[0];
  assign o_rdz_valid  = rd_valid[1];
  assign o_rdz_meas   = rd_meas[1];
  assign o_rdz_round  = rd_round[1];
  assign o_rdz_base   = rd_base[1];

  assign o_word_valid = word_valid[0] || word_valid[1];
  assign o_word       = word_valid[0] ? word[0] : word[1];
  assign o_release    = release_pulse;

  // ===========================================================================
  // Queue limit
  // ===========================================================================
  // While a swap is pending, the windows that a valid staged geometry would
  // form after the decoding window are queued as well, because the swap can
  // still be accepted. The staged fields are registered first, so the scan
  // over them starts from flops.
  logic [ROUND_W-1:0] staged_w_r;
  logic [ROUND_W-1:0] staged_c_r;
  logic [       15:0] staged_bound_r;
  logic [       15:0] staged_zero_r;
  logic               staged_valid;
  logic               staged_run_r;
  logic [CYCLE_W-1:0] active_limit;
  logic [CYCLE_W-1:0] staged_limit;
  logic [CYCLE_W-1:0] queue_limit_r;
  logic               staged_earlier;

  assign staged_valid = (staged_w_r >= ROUND_W'(2)) && (32'(staged_w_r) <= W_MAX)
      && (staged_c_r != '0) && (staged_c_r < staged_w_r)
      && (32'(staged_w_r) + 32'(staged_c_r) <= ROUNDS - 1);

  always_ff @(posedge i_clk) begin
    staged_w_r     <= i_staged_cfg.w;
    staged_c_r     <= i_staged_cfg.c;
    staged_bound_r <= i_staged_cfg.latency_bound;
    staged_zero_r  <= i_staged_cfg.zero_cost;
    if (!i_rst_n) begin
      staged_run_r <= 1'b0;
    end else begin
      staged_run_r <= i_run && i_swap_pending && staged_valid;
    end
  end

  tol_window_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (i_run),
      .i_restart    (window_start),
      .i_base       (base),
      .i_base_slot  (base_slot),
      .i_closed     (closed_r),
      .i_stamp      (stamp_r),
      .i_w          (i_cfg.w),
      .i_c          (i_cfg.c),
      .i_bound      (i_cfg.latency_bound),
      .i_zero_cost  (i_cfg.zero_cost),
      .i_drain_valid(drain_valid),
      .i_drain_end  (drain_end),
      .i_deadline   (deadline),
      .o_queue_limit(active_limit)
  );

  tol_window_queue u_queue_staged (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (staged_run_r),
      .i_restart    (window_start),
      .i_base       (base),
      .i_base_slot  (base_slot),
      .i_closed     (closed_r),
      .i_stamp      (stamp_r),
      .i_w          (staged_w_r),
      .i_c          (staged_c_r),
      .i_bound      (staged_bound_r),
      .i_zero_cost  (staged_zero_r),
      .i_drain_valid(drain_valid),
      .i_drain_end  (drain_end),
      .i_deadline   (deadline),
      .o_queue_limit(staged_limit)
  );

  // deadlines are compared as differences, so the cycle counter may wrap
  assign staged_earlier = $signed(staged_limit - active_limit) < 0;

  always_ff @(posedge i_clk) begin
    queue_limit_r <= staged_earlier ? staged_limit : active_limit;
  end

  assign o_queue_limit = queue_limit_r;

  // ===========================================================================
  // Swap point and status
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_swap_done) begin
      grant_r <= 1'b0;
    end else if (i_swap_pending && ((state_r == WIN_IDLE) || !i_run) && !window_start) begin
      grant_r <= 1'b1;
    end
  end

  logic [SEQ_W-1:0] backlog;
  logic [SEQ_W-1:0] ring_level;
  logic [SEQ_W-1:0] held;
  logic [SEQ_W-1:0] base_held;
  logic [SEQ_W-1:0] window_held;

  assign backlog         = closed_r - ring_end;
  assign ring_level      = closed_r - head_r;
  assign held            = created_r - head_r;
  assign base_held       = base - head_r;
  assign window_held     = window_base - head_r;

  assign o_swap_grant    = grant_r;
  assign o_ring_head     = head_r;
  assign o_ring_level    = 5'(ring_level);
  assign o_backlog       = backlog[SEQ_W-1] ? '0 : ((backlog[SEQ_W-2:5] != '0) ? '1 : backlog[4:0]);
  assign o_busy          = (state_r != WIN_IDLE);
  assign o_drain_pending = drain_valid;
  assign o_drain_done    = drain_finish;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // committed rounds and headers of the stream, for the order checks
  logic [SEQ_W-1:0] sva_next_r;
  logic [     31:0] sva_windows_r;
  logic             sva_drain_r;
  logic [SEQ_W-1:0] sva_drain_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      sva_next_r    <= '0;
      sva_windows_r <= '0;
    end else if (hdr_fire) begin
      sva_next_r    <= sva_next_r + SEQ_W'(o_hdr.committed);
      sva_windows_r <= sva_windows_r + 1'b1;
    end
  end

  // drain state in the cycle the window started
  always_ff @(posedge i_clk) begin
    if (window_start) begin
      sva_drain_r     <= drain_valid;
      sva_drain_end_r <= drain_end;
    end
  end

  property p_window_order;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      hdr_fire |-> (window_base == sva_next_r) && (o_hdr.window == sva_windows_r)
          && (window_final || (o_hdr.first_tag == tag_r[window_slot]));
  endproperty
  property p_window_ordinary;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      hdr_fire && !o_hdr.final_window |-> (o_hdr.length == i_cfg.w) && (o_hdr.committed == i_cfg.c)
          && (!sva_drain_r || (sva_drain_end_r - sva_next_r > SEQ_W'(i_cfg.w)));
  endproperty
  property p_window_final;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      hdr_fire && o_hdr.final_window |-> sva_drain_r && (o_hdr.committed == o_hdr.length)
          && (o_hdr.length != '0) && (sva_next_r + SEQ_W'(o_hdr.length) == sva_drain_end_r);
  endproperty
  property p_drain_covered;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      drain_finish |-> drain_valid && (sva_next_r == drain_end);
  endproperty
  property p_start_ring;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_start |-> (closed_r - sva_next_r >= SEQ_W'(o_length))
          && (head_r == (window_final ? sva_next_r + SEQ_W'(o_length) - 1'b1 : sva_next_r));
  endproperty
  property p_grant_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_swap_grant && !i_swap_done |=> o_swap_grant;
  endproperty
  property p_grant_no_start;
    @(posedge i_clk) disable iff (!i_rst_n) o_swap_grant |=> !o_busy;
  endproperty
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      window_start |-> !load_busy[0] && !load_busy[1];
  endproperty
  property p_commit_rounds;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_start |-> (o_commit == (window_final ? o_length : i_cfg.c)) && (o_commit != '0);
  endproperty
  a_window_order :
  assert property (p_window_order);
  a_grant_held :
  assert property (p_grant_held);
  a_grant_no_start :
  assert property (p_grant_no_start);
  a_commit_rounds :
  assert property (p_commit_rounds);
  a_start_idle :
  assert property (p_start_idle);
  a_window_ordinary :
  assert property (p_window_ordinary);
  a_window_final :
  assert property (p_window_final);
  a_drain_covered :
  assert property (p_drain_covered);
  a_start_ring :
  assert property (p_start_ring);

  property p_ring_free;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      new_round |-> (32'(held) + 32'(skipped) < ROUNDS);
  endproperty
  property p_hdr_hold;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_hdr_valid && !i_hdr_ready |=> o_hdr_valid && $stable(
        o_hdr
    );
  endproperty
  property p_done_in_decode;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_done_x || i_done_z |-> (state_r == WIN_DECODE);
  endproperty
  property p_word_in_readout;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_word_valid |-> (state_r == WIN_READ_X) || (state_r == WIN_READ_Z);
  endproperty
  property p_one_word;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) !(word_valid[0] && word_valid[1]);
  endproperty
  property p_swap_grant;
    @(posedge i_clk) disable iff (!i_rst_n) o_swap_grant |-> !o_busy || !i_run;
  endproperty
  property p_swap_done;
    @(posedge i_clk) disable iff (!i_rst_n) i_swap_done |-> o_swap_grant;
  endproperty
  property p_window_held;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      !first_window |-> (base_held != '0) && (32'(base_held) <= ROUNDS);
  endproperty
  property p_head_forward;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) loaded |-> (32'(window_held) < ROUNDS);
  endproperty
  property p_ring_level;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(ring_level) <= ROUNDS;
  endproperty
  a_ring_free :
  assert property (p_ring_free);
  a_hdr_hold :
  assert property (p_hdr_hold);
  a_done_in_decode :
  assert property (p_done_in_decode);
  a_word_in_readout :
  assert property (p_word_in_readout);
  a_one_word :
  assert property (p_one_word);
  a_swap_grant :
  assert property (p_swap_grant);
  a_swap_done :
  assert property (p_swap_done);
  a_window_held :
  assert property (p_window_held);
  a_head_forward :
  assert property (p_head_forward);
  a_ring_level :
  assert property (p_ring_level);
`endif

endmodule
