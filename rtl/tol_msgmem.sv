// =============================================================================
// tol_msgmem.sv : posterior banks, message memory and write replay
// =============================================================================

module tol_msgmem #(
    parameter int unsigned NCP       = tol_pkg::NCP,
    parameter int unsigned N_MAX     = tol_pkg::N_MAX,
    parameter int unsigned W_MAX     = tol_pkg::W_MAX,
    parameter int unsigned G_MAX     = tol_pkg::G_MAX,
    parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX,
    parameter int unsigned TYPE      = 0,
    parameter int unsigned NLANE     = 2 * NCP,
    parameter int unsigned NBANK     = NLANE
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input tol_pkg::dec_cfg_t i_cfg,

    // slots from tol_graph
    input  logic                            i_slot_valid,
    output logic                            o_slot_ready,
    input  tol_pkg::lane_req_t  [NLANE-1:0] i_slot_lane,
    input  tol_pkg::slot_info_t             i_slot_info,
    output logic                            o_slot_done,

    // reads to tol_vnp, RD_LATENCY after the issue
    output logic                [NLANE-1:0] o_rd_valid,
    output tol_pkg::post_word_t [NLANE-1:0] o_rd_word,
    output tol_pkg::msg_t       [NLANE-1:0] o_rd_msg,
    output tol_pkg::lane_req_t  [NLANE-1:0] o_rd_lane,
    output tol_pkg::slot_info_t             o_rd_info,
    output logic                            o_rd_subset_last,

    // write replay to tol_vnp
    output logic                [NLANE-1:0] o_wr_replay,
    output tol_pkg::slot_info_t             o_wr_info,
    output logic                            o_wr_subset_last,

    // new words and messages from tol_vnp, VNP_WR_LATENCY after the replay
    input logic                [NLANE-1:0] i_wr_valid,
    input tol_pkg::post_word_t [NLANE-1:0] i_wr_word,
    input tol_pkg::msg_t       [NLANE-1:0] i_wr_msg,

    // load beats
    input  logic                                 i_ld_valid,
    output logic                                 o_ld_ready,
    input  logic                                 i_ld_meas,
    input  logic          [tol_pkg::ROUND_W-1:0] i_ld_round,
    input  logic          [tol_pkg::QUBIT_W-1:0] i_ld_base,
    input  tol_pkg::llr_t [           NLANE-1:0] i_ld_prior,
    input  logic          [           NLANE-1:0] i_ld_det,
    input  logic          [           NLANE-1:0] i_ld_lane,

    // check map of tol_graph
    output logic                                              o_cmap_rd_en,
    output logic [tol_pkg::CHECK_W-1:0]                       o_cmap_rd_word,
    input  logic [           NLANE-1:0][tol_pkg::GROUP_W-1:0] i_cmap_group,
    input  logic [           NLANE-1:0][  tol_pkg::POS_W-1:0] i_cmap_pos,

    // readout
    input  logic                                       i_rd_req_valid,
    output logic                                       o_rd_req_ready,
    input  logic                                       i_rd_req_meas,
    input  logic                [tol_pkg::ROUND_W-1:0] i_rd_req_round,
    input  logic                [tol_pkg::QUBIT_W-1:0] i_rd_req_base,
    input  tol_pkg::state_src_e                        i_rd_source,
    output logic                                       o_rd_bits_valid,
    output logic                [           NLANE-1:0] o_rd_bits,

    // restart fix
    input  logic                i_fix_valid,
    // the magnitude and variable of the candidate are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::cand_t      i_fix_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tol_pkg::state_src_e i_fix_copy,
    input  logic                i_fix_keep,
    output logic                o_fix_done,

    // post-processing words, returned in request order
    input  logic                      i_post_rd_valid,
    output logic                      o_post_rd_ready,
    input  tol_pkg::osd_var_t         i_post_rd_var,
    input  tol_pkg::state_src_e       i_post_source,
    output logic                      o_post_ret_valid,
    output logic                      o_post_ret_hd,
    output logic                [8:0] o_post_ret_rel,
    output tol_pkg::post_word_t       o_post_ret_word,
    input  logic                      i_post_wr_valid,
    output logic                      o_post_wr_ready,
    input  tol_pkg::osd_var_t         i_post_wr_var,
    input  tol_pkg::post_word_t       i_post_wr_word,
    output logic                      o_post_wr_idle
);

  localparam int unsigned LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam int unsigned BANK_BITS = $clog2(NBANK);
  localparam int unsigned DATA_WORDS = N_MAX * W_MAX / NBANK;
  localparam int unsigned MEAS_PITCH = (W_MAX + 1) / 2;
  localparam int unsigned BANK_DEPTH = DATA_WORDS + G_MAX * MEAS_PITCH;
  localparam int unsigned LOG_DEPTH = 64;
  localparam int unsigned STAGES = tol_pkg::RD_LATENCY;
  localparam int unsigned LOAD_COUNT_W = 3;

  // ===========================================================================
  // Read pipeline signals
  // ===========================================================================
  // Stage s of the read pipeline holds the subset issued s cycles ago.
  logic                                   stage_valid   [1:STAGES];
  tol_msgmem_pkg::op_kind_e               stage_kind    [1:STAGES];
  logic                       [NLANE-1:0] stage_grant   [1:STAGES];
  tol_pkg::lane_req_t         [NLANE-1:0] stage_lane    [1:STAGES];
  tol_pkg::slot_info_t                    stage_info    [1:STAGES];
  tol_pkg::state_src_e                    stage_source  [1:STAGES];
  logic                                   stage_first   [1:STAGES];
  logic                                   stage_last    [1:STAGES];
  logic                                   ret_slot;
  logic                                   ret_read;
  logic                                   ret_fix;
  tol_pkg::post_word_t        [NLANE-1:0] bank_word;

  // ===========================================================================
  // Intake: engine slots, then load and readout beats, then fixes
  // ===========================================================================
  // A slot is held back while any load beat taken at the load port has not
  // yet been written to its bank. A beat whose lanes share a bank takes one
  // subset per lane on it, so beats can still wait in the port after the
  // last one was taken, and a slot must not read a word ahead of its prior.
  logic                                   op_valid;
  logic                                   op_ready;
  tol_msgmem_pkg::op_kind_e               op_kind;
  tol_pkg::lane_req_t         [NLANE-1:0] op_lane;
  tol_msgmem_pkg::load_data_t [NLANE-1:0] op_data;
  tol_pkg::state_src_e                    op_source;
  logic                                   port_valid;
  logic                                   port_ready;
  tol_msgmem_pkg::op_kind_e               port_kind;
  tol_pkg::lane_req_t         [NLANE-1:0] port_lane;
  tol_msgmem_pkg::load_data_t [NLANE-1:0] port_data;
  tol_pkg::state_src_e                    port_source;
  tol_pkg::post_word_t                    port_word;
  logic                                   fix_pending_r;
  tol_msgmem_pkg::bank_addr_t             fix_cand_r;
  tol_pkg::state_src_e                    fix_copy_r;
  logic                                   fix_keep_r;
  logic                                   fix_take;
  logic                                   loads_idle;
  logic                                   slot_offer;

  assign slot_offer   = i_slot_valid && loads_idle;
  assign op_valid     = slot_offer || port_valid || fix_pending_r;
  assign port_ready   = op_ready && !slot_offer;
  assign fix_take     = op_ready && !slot_offer && !port_valid && fix_pending_r;
  assign o_slot_ready = op_ready && loads_idle;

  always_comb begin
    op_kind   = tol_msgmem_pkg::KIND_SLOT;
    op_lane   = i_slot_lane;
    op_data   = port_data;
    op_source = port_source;
    if (!slot_offer && port_valid) begin
      op_kind = port_kind;
      op_lane = port_lane;
    end else if (!slot_offer) begin
      op_kind          = tol_msgmem_pkg::KIND_FIX;
      op_lane          = '0;
      op_lane[0].valid = 1'b1;
      op_lane[0].bank  = fix_cand_r.bank;
      op_lane[0].addr  = fix_cand_r.addr;
      op_source        = fix_copy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fix_pending_r <= 1'b0;
    end else if (i_fix_valid) begin
      fix_pending_r <= 1'b1;
    end else if (fix_take) begin
      fix_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fix_valid) begin
      fix_cand_r.bank <= i_fix_cand.bank;
      fix_cand_r.addr <= i_fix_cand.addr;
      fix_copy_r <= i_fix_copy;
      fix_keep_r <= i_fix_keep;
    end
  end

  tol_msgmem_port #(
      .NLANE(NLANE),
      .NBANK(NBANK),
      .N_MAX(N_MAX),
      .W_MAX(W_MAX),
      .TYPE (TYPE)
  ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_cfg          (i_cfg),
      .i_ld_valid     (i_ld_valid),
      .o_ld_ready     (o_ld_ready),
      .i_ld_meas      (i_ld_meas),
      .i_ld_round     (i_ld_round),
      .i_ld_base      (i_ld_base),
      .i_ld_prior     (i_ld_prior),
      .i_ld_det       (i_ld_det),
      .i_ld_lane      (i_ld_lane),
      .i_rd_req_valid (i_rd_req_valid),
      .o_rd_req_ready (o_rd_req_ready),
      .i_rd_req_meas  (i_rd_req_meas),
      .i_rd_req_round (i_rd_req_round),
      .i_rd_req_base  (i_rd_req_base),
      .i_rd_source    (i_rd_source),
      .i_post_rd_valid(i_post_rd_valid),
      .o_post_rd_ready(o_post_rd_ready),
      .i_post_rd_var  (i_post_rd_var),
      .i_post_wr_valid(i_post_wr_valid),
      .o_post_wr_ready(o_post_wr_ready),
      .i_post_wr_var  (i_post_wr_var),
      .i_post_wr_word (i_post_wr_word),
      .o_cmap_rd_en   (o_cmap_rd_en),
      .o_cmap_rd_word (o_cmap_rd_word),
      .i_cmap_group   (i_cmap_group),
      .i_cmap_pos     (i_cmap_pos),
      .o_op_valid     (port_valid),
      .i_op_ready     (port_ready),
      .o_op_kind      (port_kind),
      .o_op_lane      (port_lane),
      .o_op_data      (port_data),
      .o_op_source    (port_source),
      .o_op_word      (port_word),
      .i_ret_valid    (ret_read),
      .i_ret_grant    (stage_grant[STAGES]),
      .i_ret_word     (bank_word),
      .i_ret_source   (stage_source[STAGES]),
      .i_ret_first    (stage_first[STAGES]),
      .i_ret_last     (stage_last[STAGES]),
      .o_rd_bits_valid(o_rd_bits_valid),
      .o_rd_bits      (o_rd_bits)
  );

  // ===========================================================================
  // Bank arbiter
  // ===========================================================================
  logic                                                                 iss_valid;
  tol_msgmem_pkg::op_kind_e                                             iss_kind;
  logic                       [                  NLANE-1:0]             iss_grant;
  tol_pkg::lane_req_t         [                  NLANE-1:0]             iss_lane;
  tol_msgmem_pkg::load_data_t [                  NLANE-1:0]             iss_data;
  tol_pkg::slot_info_t                                                  iss_info;
  tol_pkg::state_src_e                                                  iss_source;
  logic                                                                 iss_first;
  logic                                                                 iss_last;
  logic                       [                  NBANK-1:0]             bank_en;
  logic                       [                  NBANK-1:0][LANE_W-1:0] bank_lane;
  logic                                                                 log_valid;
  tol_pkg::slot_info_t                                                  log_info;
  logic                       [tol_msgmem_pkg::COUNT_W-1:0]             log_count;
  logic                       [  tol_msgmem_pkg::GAP_W-1:0]             log_gap;
  tol_msgmem_pkg::log_lane_t  [                  NLANE-1:0]             log_lane;

  tol_msgmem_arb #(
      .NLANE(NLANE),
      .NBANK(NBANK)
  ) u_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_op_valid  (op_valid),
      .o_op_ready  (op_ready),
      .i_op_kind   (op_kind),
      .i_op_lane   (op_lane),
      .i_op_data   (op_data),
      .i_op_info   (i_slot_info),
      .i_op_source (op_source),
      .o_slot_done (o_slot_done),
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
  // Read pipeline
  // ===========================================================================

  always_comb begin
    stage_valid[1]  = iss_valid;
    stage_kind[1]   = iss_kind;
    stage_grant[1]  = iss_grant;
    stage_lane[1]   = iss_lane;
    stage_info[1]   = iss_info;
    stage_source[1] = iss_source;
    stage_first[1]  = iss_first;
    stage_last[1]   = iss_last;
  end

  for (genvar s = 2; s <= STAGES; s++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        stage_valid[s] <= 1'b0;
        stage_grant[s] <= '0;
      end else begin
        stage_valid[s] <= stage_valid[s-1];
        stage_grant[s] <= stage_grant[s-1];
      end
    end

    always_ff @(posedge i_clk) begin
      stage_kind[s]   <= stage_kind[s-1];
      stage_lane[s]   <= stage_lane[s-1];
      stage_info[s]   <= stage_info[s-1];
      stage_source[s] <= stage_source[s-1];
      stage_first[s]  <= stage_first[s-1];
      stage_last[s]   <= stage_last[s-1];
    end
  end

  assign ret_slot = stage_valid[STAGES] && (stage_kind[STAGES] == tol_msgmem_pkg::KIND_SLOT);
  assign ret_read = stage_valid[STAGES] && (stage_kind[STAGES] == tol_msgmem_pkg::KIND_READ);
  assign ret_fix = stage_valid[STAGES] && (stage_kind[STAGES] == tol_msgmem_pkg::KIND_FIX);

  assign o_rd_valid = ret_slot ? stage_grant[STAGES] : '0;
  assign o_rd_word = bank_word;
  assign o_rd_lane = stage_lane[STAGES];
  assign o_rd_info = stage_info[STAGES];
  assign o_rd_subset_last = ret_slot && stage_last[STAGES];

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic                       [NLANE-1:0][tol_pkg::BANKADR_W-1:0] rd_addr;
  logic                       [NLANE-1:0][         BANK_BITS-1:0] rd_lane_bank;
  logic                       [NLANE-1:0]                         wr_valid;
  tol_msgmem_pkg::bank_addr_t [NLANE-1:0]                         wr_addr;
  tol_pkg::post_word_t        [NLANE-1:0]                         wr_word;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      rd_addr[l]      = iss_lane[l].addr;
      rd_lane_bank[l] = iss_lane[l].bank[BANK_BITS-1:0];
    end
  end

  tol_msgmem_bank #(
      .NLANE(NLANE),
      .NBANK(NBANK),
      .DEPTH(BANK_DEPTH)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_bank_en  (bank_en),
      .i_rd_bank_lane(bank_lane),
      .i_rd_addr     (rd_addr),
      .i_rd_lane_bank(rd_lane_bank),
      .o_rd_word     (bank_word),
      .i_wr_valid    (wr_valid),
      .i_wr_addr     (wr_addr),
      .i_wr_word     (wr_word)
  );

  // ===========================================================================
  // Bank writes: replays, load beats and fixes
  // ===========================================================================
  // The three never meet: loads and fixes come only while no layer is in
  // flight. A load lane is written one cycle after its issue, a fix when its
  // read returns.
  logic                                               ws_valid;
  tol_msgmem_pkg::bank_addr_t [            NLANE-1:0] ws_addr;
  logic                                               ws_first;
  logic                                               ws_last;
  logic                       [tol_pkg::MSGADR_W-1:0] ws_msg_addr;
  logic                                               ws_iter_end;
  logic                                               ws_run_first;
  logic                                               load_write;
  logic                                               post_write;
  tol_pkg::post_word_t                                post_word_r;
  tol_pkg::post_word_t                                fix_word;
  tol_pkg::llr_t                                      fix_value;

  assign load_write = iss_valid && (iss_kind == tol_msgmem_pkg::KIND_LOAD);
  assign post_write = iss_valid && (iss_kind == tol_msgmem_pkg::KIND_POST_WRITE);

  // A post-processing write has one lane, so it issues in the cycle the
  // arbiter takes it, and its word is held here for that issue.
  always_ff @(posedge i_clk) begin
    if (port_valid && port_ready && (port_kind == tol_msgmem_pkg::KIND_POST_WRITE)) begin
      post_word_r <= port_word;
    end
  end
  assign fix_value  = (stage_source[STAGES] == tol_pkg::SRC_COPY1) ? bank_word[0].copy1
                                                                   : bank_word[0].copy0;

  // A best state still held in the priors keeps the old prior sign here,
  // because the fixed prior no longer shows it.
  always_comb begin
    fix_word = bank_word[0];
    fix_word.prior = fix_value[tol_pkg::LLR_W-1] ? tol_pkg::llr_t'(tol_pkg::LLR_MAX)
                                                 : tol_pkg::llr_t'(-tol_pkg::LLR_MAX);
    if (fix_keep_r) begin
      fix_word.best = bank_word[0].prior[tol_pkg::LLR_W-1];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (ws_valid) begin
        wr_valid[l] = i_wr_valid[l];
        wr_addr[l]  = ws_addr[l];
        wr_word[l]  = i_wr_word[l];
      end else if (post_write) begin
        wr_valid[l]     = iss_grant[l];
        wr_addr[l].bank = iss_lane[l].bank;
        wr_addr[l].addr = iss_lane[l].addr;
        wr_word[l]      = post_word_r;
      end else if (load_write) begin
        wr_valid[l]      = iss_grant[l];
        wr_addr[l].bank  = iss_lane[l].bank;
        wr_addr[l].addr  = iss_lane[l].addr;
        wr_word[l].det   = iss_data[l].det;
        wr_word[l].epoch = tol_pkg::EPOCH_LOADED;
        // A variable in no check is never written again, so its best bit
        // keeps the prior sign, its hard decision in every iteration.
        wr_word[l].best  = iss_data[l].prior[tol_pkg::LLR_W-1];
        wr_word[l].copy1 = iss_data[l].prior;
        wr_word[l].copy0 = iss_data[l].prior;
        wr_word[l].prior = iss_data[l].prior;
      end else begin
        wr_valid[l]     = ret_fix && stage_grant[STAGES][l] && (l == 0);
        wr_addr[l].bank = stage_lane[STAGES][l].bank;
        wr_addr[l].addr = stage_lane[STAGES][l].addr;
        wr_word[l]      = fix_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_fix_done <= 1'b0;
    end else begin
      o_fix_done <= ret_fix;
    end
  end

  // ===========================================================================
  // Load beats in flight
  // ===========================================================================
  // A beat is counted from its handshake to the cycle its last subset is
  // written. The port holds at most two beats and the arbiter issues or
  // writes one more, so the count stays at three or below. It keeps a third
  // bit so that the bound can be asserted.
  logic [LOAD_COUNT_W-1:0] loads_pending_r;
  logic                    load_take;
  logic                    load_landed;

  assign load_take   = i_ld_valid && o_ld_ready;
  assign load_landed = load_write && iss_last;
  assign loads_idle  = (loads_pending_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      loads_pending_r <= '0;
    end else begin
      loads_pending_r <= loads_pending_r + LOAD_COUNT_W'(load_take) - LOAD_COUNT_W'(load_landed);
    end
  end

  // ===========================================================================
  // Post-processing answers and writes in flight
  // ===========================================================================
  // The word of the one granted lane is taken first, then its decision and
  // reliability. The reliability is the magnitude of the value that
  // i_post_source selects when its sign agrees with the best bit, and 0 when
  // it does not. SRC_BEST selects the newest copy. A copy or prior that
  // supplied the sweep's sign always agrees.
  logic                                     ret_post;
  logic                                     post_sel_valid_r;
  tol_pkg::post_word_t                      post_sel_r;
  tol_pkg::post_word_t                      post_sel;
  tol_pkg::llr_t                            post_value;
  logic                [tol_pkg::LLR_W-1:0] post_magnitude;
  logic                [               8:0] post_rel;
  logic                [               2:0] post_pending_r;
  logic                                     post_take;

  assign ret_post = stage_valid[STAGES] && (stage_kind[STAGES] == tol_msgmem_pkg::KIND_POST_READ);

  always_comb begin
    post_sel = '0;
    for (int unsigned l = 0; l < NLANE; l++) begin
      if (stage_grant[STAGES][l]) begin
        post_sel = post_sel | bank_word[l];
      end
    end
  end

  always_comb begin
    unique case (i_post_source)
      tol_pkg::SRC_PRIOR: post_value = post_sel_r.prior;
      tol_pkg::SRC_COPY0: post_value = post_sel_r.copy0;
      tol_pkg::SRC_COPY1: post_value = post_sel_r.copy1;
      tol_pkg::SRC_BEST:  post_value = post_sel_r.epoch[0] ? post_sel_r.copy1 : post_sel_r.copy0;
    endcase
    post_magnitude = post_value[tol_pkg::LLR_W-1] ? (~post_value + 1'b1) : post_value;
    if (post_value[tol_pkg::LLR_W-1] != post_sel_r.best) begin
      post_rel = '0;
    end else if (post_magnitude[tol_pkg::LLR_W-1]) begin
      post_rel = 9'(tol_pkg::LLR_MAX);
    end else begin
      post_rel = post_magnitude[8:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_sel_valid_r <= 1'b0;
      o_post_ret_valid <= 1'b0;
    end else begin
      post_sel_valid_r <= ret_post;
      o_post_ret_valid <= post_sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_post) begin
      post_sel_r <= post_sel;
    end
    if (post_sel_valid_r) begin
      o_post_ret_hd   <= post_sel_r.best;
      o_post_ret_rel  <= post_rel;
      o_post_ret_word <= post_sel_r;
    end
  end

  // writes taken by the port and not yet issued: the port stage, two FIFO
  // entries and the write the arbiter issues next, at most three. A write
  // taken at three meets the issue of the oldest, so the count keeps one
  // more bit than that bound.
  assign post_take = i_post_wr_valid && o_post_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_pending_r <= '0;
    end else begin
      post_pending_r <= post_pending_r + 3'(post_take) - 3'(post_write);
    end
  end

  assign o_post_wr_idle = (post_pending_r == '0);

  // ===========================================================================
  // Subset log and write replay
  // ===========================================================================
  tol_msgmem_log #(
      .NLANE    (NLANE),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_log_valid     (log_valid),
      .i_log_info      (log_info),
      .i_log_count     (log_count),
      .i_log_gap       (log_gap),
      .i_log_lane      (log_lane),
      .o_wr_replay     (o_wr_replay),
      .o_wr_info       (o_wr_info),
      .o_wr_subset_last(o_wr_subset_last),
      .o_ws_valid      (ws_valid),
      .o_ws_addr       (ws_addr),
      .o_ws_first      (ws_first),
      .o_ws_last       (ws_last),
      .o_ws_msg_addr   (ws_msg_addr),
      .o_ws_iter_end   (ws_iter_end),
      .o_ws_run_first  (ws_run_first)
  );

  // ===========================================================================
  // Message memory
  // ===========================================================================
  logic pop;

  assign pop = stage_valid[2] && (stage_kind[2] == tol_msgmem_pkg::KIND_SLOT) && stage_first[2];

  tol_msgmem_msg #(
      .NLANE    (NLANE),
      .MSG_WORDS(MSG_WORDS)
  ) u_msg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_pop          (pop),
      .i_pop_addr     (stage_info[2].msg_addr),
      .i_pop_end      (stage_info[2].iter_last && stage_info[2].last_slot),
      .i_pop_run_first(stage_info[2].run_first),
      .o_rd_msg       (o_rd_msg),
      .i_ws_valid     (ws_valid),
      .i_ws_first     (ws_first),
      .i_ws_last      (ws_last),
      .i_ws_addr      (ws_msg_addr),
      .i_ws_end       (ws_iter_end),
      .i_ws_run_first (ws_run_first),
      .i_wr_valid     (i_wr_valid),
      .i_wr_msg       (i_wr_msg)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_write_sources;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
        {ws_valid && (i_wr_valid != '0), load_write, ret_fix, post_write}
    );
  endproperty
  // a post-processing write has exactly one lane, and writes in flight are
  // counted without wrapping
  property p_post_one_lane;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (!post_write || $onehot(
        iss_grant
    )) && (!ret_post || $onehot(
        stage_grant[STAGES]
    ));
  endproperty
  property p_post_pending;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(post_write && (post_pending_r == '0)) && !(post_take && (post_pending_r == '1));
  endproperty
  property p_post_pending_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) post_pending_r <= 3'd3;
  endproperty
  a_post_one_lane :
  assert property (p_post_one_lane);
  a_post_pending :
  assert property (p_post_pending);
  a_post_pending_bound :
  assert property (p_post_pending_bound);
  property p_words_without_replay;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (i_wr_valid != '0) |-> ws_valid;
  endproperty
  property p_fix_one_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fix_valid |-> !fix_pending_r;
  endproperty
  property p_slot_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_slot_valid && !o_slot_ready) |=> (i_slot_valid && $stable(
        i_slot_info
    ));
  endproperty
  // no slot is taken while a load beat is anywhere between the load port and
  // its bank write, nor in the cycle a beat is taken, whose order against the
  // slot would be undefined
  property p_slot_after_loads;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_slot_valid && o_slot_ready) |-> (loads_pending_r == '0) && !load_take
          && !(port_valid && (port_kind == tol_msgmem_pkg::KIND_LOAD)) && !load_write;
  endproperty
  property p_loads_pending;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(load_landed && (loads_pending_r == '0)) && (loads_pending_r <= LOAD_COUNT_W'(3));
  endproperty
  a_write_sources :
  assert property (p_write_sources);
  a_words_without_replay :
  assert property (p_words_without_replay);
  a_fix_one_at_a_time :
  assert property (p_fix_one_at_a_time);
  a_slot_stable :
  assert property (p_slot_stable);
  a_slot_after_loads :
  assert property (p_slot_after_loads);
  a_loads_pending :
  assert property (p_loads_pending);
`endif

endmodule
