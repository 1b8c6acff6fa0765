// =============================================================================
// tol_osd.sv : post-processing on small clusters, OSD-0
// =============================================================================

module tol_osd #(
    parameter int unsigned NCP    = tol_pkg::NCP,
    parameter int unsigned N_MAX  = tol_pkg::N_MAX,
    parameter int unsigned M_MAX  = tol_pkg::M_MAX,
    parameter int unsigned W_MAX  = tol_pkg::W_MAX,
    parameter int unsigned G_MAX  = tol_pkg::G_MAX,
    parameter int unsigned VARS   = tol_pkg::OSD_VARS,
    parameter int unsigned CHECKS = tol_pkg::OSD_CHECKS
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    input  logic                                        i_start,
    input  logic                 [tol_pkg::ROUND_W-1:0] i_commit,
    input  logic                 [tol_pkg::QUBIT_W-1:0] i_n,
    input  logic                                        i_sweep_done,
    output logic                                        o_done,
    output tol_pkg::osd_result_t                        o_result,

    // rows of the sweep from tol_cnp
    input logic                [NCP-1:0] i_row_valid,
    input logic                [NCP-1:0] i_row_unsat,
    // only the round and group fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::slot_info_t           i_row_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // active tables, data TAB_RD_LATENCY cycles after the request
    output logic                                                     o_row_rd_en,
    output logic [       tol_pkg::GROUP_W-1:0]                       o_row_rd_group,
    output logic [         tol_pkg::POS_W-1:0]                       o_row_rd_pos,
    input  logic [       tol_pkg::CHECK_W-1:0]                       i_row_check,
    input  logic [  tol_pkg::ROW_COLS_MAX-1:0][tol_pkg::QUBIT_W-1:0] i_row_cols,
    output logic                                                     o_cmap_rd_en,
    output logic [       tol_pkg::CHECK_W-1:0]                       o_cmap_rd_check,
    input  logic [       tol_pkg::GROUP_W-1:0]                       i_cmap_group,
    input  logic [         tol_pkg::POS_W-1:0]                       i_cmap_pos,
    output logic                                                     o_col_rd_en,
    output logic [       tol_pkg::QUBIT_W-1:0]                       o_col_rd_qubit,
    input  logic [                        3:0]                       i_col_count,
    input  logic [tol_pkg::COL_CHECKS_MAX-1:0][tol_pkg::CHECK_W-1:0] i_col_checks,

    // posterior words through the arbiter of tol_msgmem
    output logic                      o_post_rd_valid,
    input  logic                      i_post_rd_ready,
    output tol_pkg::osd_var_t         o_post_rd_var,
    input  logic                      i_post_ret_valid,
    input  logic                      i_post_ret_hd,
    input  logic                [8:0] i_post_ret_rel,
    input  tol_pkg::post_word_t       i_post_ret_word,
    output logic                      o_post_wr_valid,
    input  logic                      i_post_wr_ready,
    output tol_pkg::osd_var_t         o_post_wr_var,
    output tol_pkg::post_word_t       o_post_wr_word,
    input  logic                      i_post_wr_idle
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned CHECK_W = tol_pkg::CHECK_W;
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned POS_W = tol_pkg::POS_W;
  localparam int unsigned LANES = tol_pkg::COL_CHECKS_MAX;
  localparam int unsigned LATENCY = tol_pkg::TAB_RD_LATENCY;
  localparam int unsigned VIDX_W = $clog2(VARS);
  localparam int unsigned VCNT_W = $clog2(VARS + 1);
  localparam int unsigned CIDX_W = $clog2(CHECKS);
  localparam int unsigned CCNT_W = $clog2(CHECKS + 1);
  localparam int unsigned SEED_W = $clog2(CHECKS + 2);
  localparam int unsigned TAG_W = CIDX_W + 1;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_SWEEP  = 4'd1,
    ST_SETTLE = 4'd2,
    ST_DECIDE = 4'd3,
    ST_SEEDS  = 4'd4,
    ST_GATHER = 4'd5,
    ST_BUILD  = 4'd6,
    ST_ELIM   = 4'd7,
    ST_WRITE  = 4'd8,
    ST_FINISH = 4'd9
  } state_e;

  // row table request, a seed or a matrix row
  typedef struct packed {
    logic               valid;
    logic               discover;
    logic [ROUND_W-1:0] round;
    logic [POS_W-1:0]   pos;
    logic [CIDX_W-1:0]  row;
    logic               rhs;
    logic [CHECK_W-1:0] check;
  } row_tag_t;

  // check map request of a matrix row
  typedef struct packed {
    logic               valid;
    logic [ROUND_W-1:0] round;
    logic [CIDX_W-1:0]  row;
    logic               rhs;
    logic [CHECK_W-1:0] check;
  } cmap_tag_t;

  // column table request, or the slot of a measurement variable
  typedef struct packed {
    logic               valid;
    logic               meas;
    logic [ROUND_W-1:0] round;
    logic [QUBIT_W-1:0] index;
  } col_tag_t;

  // ===========================================================================
  // Control state
  // ===========================================================================
  state_e                             state_r;
  logic                 [ROUND_W-1:0] commit_r;
  logic                 [ VCNT_W-1:0] seeds_r;
  logic                 [ VCNT_W-1:0] seeds_taken_r;
  tol_pkg::osd_result_t               result_r;
  logic                               done_r;
  logic                               clear;

  assign clear = i_flush || i_start;

  // unit outputs
  logic                [ SEED_W-1:0] seed_count;
  logic                [GROUP_W-1:0] seed_group;
  logic                [  POS_W-1:0] seed_pos;
  logic                [ROUND_W-1:0] seed_round;
  logic                [ VCNT_W-1:0] var_count;
  logic                              var_overflow;
  logic                              bits_valid;
  logic                [  TAG_W-1:0] bits_tag;
  logic                [   VARS-1:0] bits;
  logic                              vars_busy;
  logic                [ VCNT_W-1:0] requested;
  logic                [ VCNT_W-1:0] returned;
  tol_pkg::osd_var_t                 rank_var;
  tol_pkg::post_word_t               rank_word;
  logic                [ CCNT_W-1:0] check_count;
  logic                              check_overflow;
  logic                              checks_busy;
  logic                [CHECK_W-1:0] list_check;
  logic                [ROUND_W-1:0] list_round;
  logic                              elim_busy;
  logic                              elim_done;
  logic                              elim_consistent;
  logic                              flip;
  logic                [ CCNT_W-1:0] matrix_r;
  logic                [ VIDX_W-1:0] write_column;

  // ===========================================================================
  // Table pipelines
  // ===========================================================================
  // Stage 0 of each tag pipeline is the request register at the port, and
  // stage LATENCY lines up with the returned data.
  row_tag_t                          row_tag_r       [LATENCY+1];
  cmap_tag_t                         cmap_tag_r      [LATENCY+1];
  col_tag_t                          col_tag_r       [LATENCY+1];
  logic                [GROUP_W-1:0] row_group_r;
  logic                [  POS_W-1:0] row_pos_r;
  row_tag_t                          row_next;
  logic                [GROUP_W-1:0] row_next_group;
  cmap_tag_t                         cmap_next;
  col_tag_t                          col_next;
  logic                              tables_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      for (int unsigned s = 0; s <= LATENCY; s++) begin
        row_tag_r[s].valid  <= 1'b0;
        cmap_tag_r[s].valid <= 1'b0;
        col_tag_r[s].valid  <= 1'b0;
      end
    end else begin
      row_tag_r[0].valid  <= row_next.valid;
      cmap_tag_r[0].valid <= cmap_next.valid;
      col_tag_r[0].valid  <= col_next.valid;
      for (int unsigned s = 1; s <= LATENCY; s++) begin
        row_tag_r[s].valid  <= row_tag_r[s-1].valid;
        cmap_tag_r[s].valid <= cmap_tag_r[s-1].valid;
        col_tag_r[s].valid  <= col_tag_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_tag_r[0][$bits(row_tag_t)-2:0]   <= row_next[$bits(row_tag_t)-2:0];
    cmap_tag_r[0][$bits(cmap_tag_t)-2:0] <= cmap_next[$bits(cmap_tag_t)-2:0];
    col_tag_r[0][$bits(col_tag_t)-2:0]   <= col_next[$bits(col_tag_t)-2:0];
    row_group_r                          <= row_next_group;
    row_pos_r                            <= row_next.pos;
    for (int unsigned s = 1; s <= LATENCY; s++) begin
      row_tag_r[s][$bits(row_tag_t)-2:0]   <= row_tag_r[s-1][$bits(row_tag_t)-2:0];
      cmap_tag_r[s][$bits(cmap_tag_t)-2:0] <= cmap_tag_r[s-1][$bits(cmap_tag_t)-2:0];
      col_tag_r[s][$bits(col_tag_t)-2:0]   <= col_tag_r[s-1][$bits(col_tag_t)-2:0];
    end
  end

  assign o_row_rd_en     = row_tag_r[0].valid;
  assign o_row_rd_group  = row_group_r;
  assign o_row_rd_pos    = row_pos_r;
  assign o_cmap_rd_en    = cmap_tag_r[0].valid;
  assign o_cmap_rd_check = cmap_tag_r[0].check;
  assign o_col_rd_en     = col_tag_r[0].valid && !col_tag_r[0].meas;
  assign o_col_rd_qubit  = col_tag_r[0].index;

  // ===========================================================================
  // Seeds
  // ===========================================================================
  logic seed_take;

  assign seed_take = (state_r == ST_SEEDS) && !var_overflow;

  tol_osd_seeds #(
      .NCP    (NCP),
      .DEPTH  (VARS),
      .CHECKS (CHECKS),
      .COUNT_W(SEED_W)
  ) u_seeds (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_capture  (state_r == ST_SWEEP),
      .i_commit   (commit_r),
      .i_row_valid(i_row_valid),
      .i_row_unsat(i_row_unsat),
      .i_row_round(i_row_info.round),
      .i_row_group(i_row_info.group),
      .o_count    (seed_count),
      .i_next     (seed_take),
      .o_group    (seed_group),
      .o_pos      (seed_pos),
      .o_round    (seed_round)
  );

  // ===========================================================================
  // Row requests, seeds then matrix rows from the check map
  // ===========================================================================
  always_comb begin
    row_next       = '0;
    row_next_group = i_cmap_group;
    if (seed_take) begin
      row_next.valid    = 1'b1;
      row_next.discover = 1'b1;
      row_next.round    = seed_round;
      row_next.pos      = seed_pos;
      row_next_group    = seed_group;
    end else if (cmap_tag_r[LATENCY].valid) begin
      row_next.valid = 1'b1;
      row_next.round = cmap_tag_r[LATENCY].round;
      row_next.pos   = i_cmap_pos;
      row_next.row   = cmap_tag_r[LATENCY].row;
      row_next.rhs   = cmap_tag_r[LATENCY].rhs;
      row_next.check = cmap_tag_r[LATENCY].check;
    end
  end

  // ===========================================================================
  // Row returns
  // ===========================================================================
  logic                                          row_ret_valid_r;
  logic                                          row_ret_discover_r;
  logic [                TAG_W-1:0]              row_ret_tag_r;
  logic [              ROUND_W-1:0]              row_ret_round_r;
  logic [                POS_W-1:0]              row_ret_pos_r;
  logic [              CHECK_W-1:0]              row_ret_check_r;
  logic [tol_pkg::ROW_COLS_MAX-1:0][QUBIT_W-1:0] row_ret_cols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      row_ret_valid_r <= 1'b0;
    end else begin
      row_ret_valid_r <= row_tag_r[LATENCY].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    row_ret_discover_r <= row_tag_r[LATENCY].discover;
    row_ret_tag_r      <= {row_tag_r[LATENCY].row, row_tag_r[LATENCY].rhs};
    row_ret_round_r    <= row_tag_r[LATENCY].round;
    row_ret_pos_r      <= row_tag_r[LATENCY].pos;
    row_ret_check_r    <= i_row_check;
    row_ret_cols_r     <= i_row_cols;
  end

  // ===========================================================================
  // Cluster variables
  // ===========================================================================
  logic              rank_en;
  logic [VIDX_W-1:0] rank;

  tol_osd_vars #(
      .VARS (VARS),
      .TAG_W(TAG_W)
  ) u_vars (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_row_valid     (row_ret_valid_r),
      .i_row_discover  (row_ret_discover_r),
      .i_row_tag       (row_ret_tag_r),
      .i_row_round     (row_ret_round_r),
      .i_row_check     (row_ret_check_r),
      .i_row_pos       (row_ret_pos_r),
      .i_row_cols      (row_ret_cols_r),
      .o_count         (var_count),
      .o_overflow      (var_overflow),
      .o_bits_valid    (bits_valid),
      .o_bits_tag      (bits_tag),
      .o_bits          (bits),
      .o_busy          (vars_busy),
      .i_read_stop     (var_overflow),
      .o_post_rd_valid (o_post_rd_valid),
      .i_post_rd_ready (i_post_rd_ready),
      .o_post_rd_var   (o_post_rd_var),
      .i_post_ret_valid(i_post_ret_valid),
      .i_post_ret_rel  (i_post_ret_rel),
      .i_post_ret_word (i_post_ret_word),
      .o_requested     (requested),
      .o_returned      (returned),
      .i_rank_en       (rank_en),
      .i_rank          (rank),
      .o_rank_var      (rank_var),
      .o_rank_word     (rank_word)
  );

  // ===========================================================================
  // Check list walk, one variable a cycle in column order
  // ===========================================================================
  logic [VCNT_W-1:0] walk_r;
  logic              walk_var_r;
  logic              walk_en;

  assign walk_en = (state_r == ST_BUILD) && (walk_r < var_count) && !check_overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      walk_r     <= '0;
      walk_var_r <= 1'b0;
    end else begin
      walk_r     <= walk_r + VCNT_W'(walk_en);
      walk_var_r <= walk_en;
    end
  end

  always_comb begin
    col_next.valid = walk_var_r;
    col_next.meas  = rank_var.meas;
    col_next.round = rank_var.round;
    col_next.index = rank_var.index;
  end

  // ===========================================================================
  // Check list additions
  // ===========================================================================
  // A seed is added alone and is never in the list yet. A data variable adds
  // the checks of its column-table word, f(j,t) adds (j,t) and (j,t+1).
  logic                                add_valid_r;
  logic                                add_dedup_r;
  logic     [ROUND_W-1:0]              add_round_r;
  logic     [  LANES-1:0]              add_lanes_r;
  logic     [  LANES-1:0]              add_next_r;
  logic     [  LANES-1:0][CHECK_W-1:0] add_check_r;
  col_tag_t                            col_done;
  logic                                next_round_ok;

  assign col_done      = col_tag_r[LATENCY];
  assign next_round_ok = (col_done.round + 1'b1 < commit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= col_done.valid || (row_tag_r[LATENCY].valid && row_tag_r[LATENCY].discover);
    end
  end

  always_ff @(posedge i_clk) begin
    add_lanes_r <= '0;
    add_next_r  <= '0;
    add_check_r <= '0;
    if (col_done.valid && col_done.meas) begin
      add_dedup_r    <= 1'b1;
      add_round_r    <= col_done.round;
      add_lanes_r[0] <= 1'b1;
      add_lanes_r[1] <= next_round_ok;
      add_next_r[1]  <= 1'b1;
      add_check_r[0] <= CHECK_W'(col_done.index);
      add_check_r[1] <= CHECK_W'(col_done.index);
    end else if (col_done.valid) begin
      add_dedup_r <= 1'b1;
      add_round_r <= col_done.round;
      for (int unsigned l = 0; l < LANES; l++) begin
        add_lanes_r[l] <= (l < 32'(i_col_count));
      end
      add_check_r <= i_col_checks;
    end else begin
      add_dedup_r    <= 1'b0;
      add_round_r    <= row_tag_r[LATENCY].round;
      add_lanes_r[0] <= 1'b1;
      add_check_r[0] <= i_row_check;
    end
  end

  tol_osd_checks #(
      .CHECKS(CHECKS),
      .LANES (LANES)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_add_valid(add_valid_r),
      .i_add_dedup(add_dedup_r),
      .i_add_round(add_round_r),
      .i_add_lanes(add_lanes_r),
      .i_add_next (add_next_r),
      .i_add_check(add_check_r),
      .o_count    (check_count),
      .o_overflow (check_overflow),
      .o_busy     (checks_busy),
      .i_rd_index (CIDX_W'(matrix_r)),
      .o_rd_check (list_check),
      .o_rd_round (list_round)
  );

  // ===========================================================================
  // Matrix walk, one cluster check a cycle
  // ===========================================================================
  logic matrix_en;

  assign matrix_en = (state_r == ST_BUILD) && (matrix_r < check_count) && !check_overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      matrix_r <= '0;
    end else begin
      matrix_r <= matrix_r + CCNT_W'(matrix_en);
    end
  end

  always_comb begin
    cmap_next.valid = matrix_en;
    cmap_next.round = list_round;
    cmap_next.row   = CIDX_W'(matrix_r);
    cmap_next.rhs   = (matrix_r < CCNT_W'(seeds_r));
    cmap_next.check = list_check;
  end

  // ===========================================================================
  // Elimination
  // ===========================================================================
  logic elim_start;

  tol_osd_elim #(
      .VARS  (VARS),
      .CHECKS(CHECKS)
  ) u_elim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_wr_valid   (bits_valid),
      .i_wr_row     (bits_tag[TAG_W-1:1]),
      .i_wr_rhs     (bits_tag[0]),
      .i_wr_bits    (bits),
      .i_start      (elim_start),
      .i_columns    (var_count),
      .o_busy       (elim_busy),
      .o_done       (elim_done),
      .o_consistent (elim_consistent),
      .i_flip_column(write_column),
      .o_flip       (flip)
  );

  // ===========================================================================
  // Best-bit writes
  // ===========================================================================
  logic write_fetch;
  logic write_done;

  tol_osd_write #(
      .VARS(VARS)
  ) u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_run          (state_r == ST_WRITE),
      .i_columns      (var_count),
      .o_column       (write_column),
      .i_flip         (flip),
      .o_fetch        (write_fetch),
      .i_var          (rank_var),
      .i_word         (rank_word),
      .o_post_wr_valid(o_post_wr_valid),
      .i_post_wr_ready(i_post_wr_ready),
      .o_post_wr_var  (o_post_wr_var),
      .o_post_wr_word (o_post_wr_word),
      .o_done         (write_done)
  );

  assign rank_en = walk_en || write_fetch;
  assign rank    = (state_r == ST_WRITE) ? write_column : VIDX_W'(walk_r);

  // ===========================================================================
  // Phases
  // ===========================================================================
  logic seeds_last;
  logic gather_quiet;
  logic build_quiet;
  logic build_complete;
  logic finish_quiet;

  always_comb begin
    tables_busy = row_ret_valid_r || add_valid_r || walk_var_r;
    for (int unsigned s = 0; s <= LATENCY; s++) begin
      tables_busy = tables_busy || row_tag_r[s].valid || cmap_tag_r[s].valid || col_tag_r[s].valid;
    end
  end

  assign seeds_last = seed_take && (seeds_taken_r + 1'b1 == seeds_r);
  assign gather_quiet = !tables_busy && !vars_busy && !checks_busy && !o_post_rd_valid
      && (requested == returned);
  assign build_quiet = !tables_busy && !vars_busy && !checks_busy;
  assign build_complete = build_quiet && (walk_r == var_count) && (matrix_r == check_count);
  assign finish_quiet = gather_quiet && !o_post_wr_valid && i_post_wr_idle;
  assign elim_start = (state_r == ST_BUILD) && build_complete && !check_overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= ST_IDLE;
      seeds_taken_r <= '0;
      done_r        <= 1'b0;
      result_r      <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r       <= ST_SWEEP;
            seeds_taken_r <= '0;
            result_r      <= '0;
          end
        end
        ST_SWEEP: begin
          if (i_sweep_done) begin
            state_r <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          state_r <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (seed_count == '0) begin
            result_r.satisfied <= 1'b1;
            state_r            <= ST_FINISH;
          end else if (32'(seed_count) > CHECKS) begin
            result_r.failed <= 1'b1;
            result_r.reason <= tol_pkg::OSD_FAIL_CHECKS;
            state_r         <= ST_FINISH;
          end else if (32'(seed_count) > VARS) begin
            // every seed (j,t) brings its own f(j,t), so the cluster is too large
            result_r.failed <= 1'b1;
            result_r.reason <= tol_pkg::OSD_FAIL_VARS;
            state_r         <= ST_FINISH;
          end else begin
            state_r <= ST_SEEDS;
          end
        end
        ST_SEEDS: begin
          seeds_taken_r <= seeds_taken_r + VCNT_W'(seed_take);
          if (var_overflow || seeds_last) begin
            state_r <= ST_GATHER;
          end
        end
        ST_GATHER: begin
          if (gather_quiet && var_overflow) begin
            result_r.failed <= 1'b1;
            result_r.reason <= tol_pkg::OSD_FAIL_VARS;
            state_r         <= ST_FINISH;
          end else if (gather_quiet && (requested == var_count)) begin
            state_r <= ST_BUILD;
          end
        end
        ST_BUILD: begin
          if (build_quiet && check_overflow) begin
            result_r.failed <= 1'b1;
            result_r.reason <= tol_pkg::OSD_FAIL_CHECKS;
            state_r         <= ST_FINISH;
          end else if (elim_start) begin
            state_r <= ST_ELIM;
          end
        end
        ST_ELIM: begin
          if (elim_done && elim_consistent) begin
            result_r.corrected <= 1'b1;
            state_r            <= ST_WRITE;
          end else if (elim_done) begin
            result_r.failed <= 1'b1;
            result_r.reason <= tol_pkg::OSD_FAIL_INCONSISTENT;
            state_r         <= ST_FINISH;
          end
        end
        ST_WRITE: begin
          if (write_done) begin
            state_r <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (finish_quiet) begin
            done_r  <= 1'b1;
            state_r <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      commit_r <= i_commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      seeds_r <= '0;
    end else if ((state_r == ST_DECIDE) && (32'(seed_count) <= VARS)) begin
      seeds_r <= VCNT_W'(seed_count);
    end
  end

  assign o_done   = done_r;
  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [QUBIT_W-1:0] n_r;
  logic [       31:0] cost_r;
  logic               timing_r;
  logic               row_cols_ok;
  logic               col_checks_ok;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_r <= i_n;
    end
  end

  // Cycles from i_sweep_done to o_done, and the cycles of that run in which
  // a posterior word waited at the port. The steps take at most
  // osd_cost(VARS, CHECKS) cycles with a port that takes a word every cycle,
  // which is OSD_COST at the package sizes. The port of tol_msgmem never
  // waits during OSD, and the unit testbench can stall it.
  localparam int unsigned COST_STEPS = tol_pkg::osd_cost(VARS, CHECKS);

  logic [31:0] port_wait_r;
  logic        port_wait;

  assign port_wait = (o_post_rd_valid && !i_post_rd_ready) || (o_post_wr_valid && !i_post_wr_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      timing_r    <= 1'b0;
      cost_r      <= '0;
      port_wait_r <= '0;
    end else if ((state_r == ST_SWEEP) && i_sweep_done) begin
      timing_r    <= 1'b1;
      cost_r      <= 32'd1;
      port_wait_r <= '0;
    end else if (o_done) begin
      timing_r <= 1'b0;
    end else if (timing_r) begin
      cost_r <= cost_r + 1'b1;
      if (port_wait) begin
        port_wait_r <= port_wait_r + 1'b1;
      end
    end
  end

  always_comb begin
    row_cols_ok = 1'b1;
    for (int unsigned c = 0; c < tol_pkg::ROW_COLS_MAX; c++) begin
      if ((i_row_cols[c] != QUBIT_W'(tol_pkg::COLUMN_NONE)) && (i_row_cols[c] >= n_r)) begin
        row_cols_ok = 1'b0;
      end
    end
    col_checks_ok = (32'(i_col_count) <= LANES);
    for (int unsigned l = 0; l < LANES; l++) begin
      if ((l < 32'(i_col_count)) && (32'(i_col_checks[l]) >= M_MAX)) begin
        col_checks_ok = 1'b0;
      end
    end
  end

  property p_cost_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        timing_r |-> (cost_r <= COST_STEPS + port_wait_r);
  endproperty
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> (state_r == ST_IDLE);
  endproperty
  property p_sweep_done_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_sweep_done |-> (state_r == ST_SWEEP);
  endproperty
  property p_no_rows_after_sweep;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        (state_r != ST_IDLE) && (state_r != ST_SWEEP) |-> (i_row_valid == '0);
  endproperty
  property p_commit_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_start |-> (i_commit != '0) && (32'(i_commit) <= W_MAX) && (32'(i_n) <= N_MAX);
  endproperty
  property p_seed_group_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) seed_take |-> (32'(seed_group) < G_MAX);
  endproperty
  property p_row_columns;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) row_tag_r[LATENCY].valid |-> row_cols_ok;
  endproperty
  property p_row_is_check;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        row_tag_r[LATENCY].valid && !row_tag_r[LATENCY].discover
        |-> (i_row_check == row_tag_r[LATENCY].check);
  endproperty
  property p_col_checks;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) col_done.valid && !col_done.meas |-> col_checks_ok;
  endproperty
  property p_decision_is_best;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_post_ret_valid |-> (i_post_ret_hd == i_post_ret_word.best);
  endproperty
  property p_write_after_decision;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_post_wr_valid |-> (state_r == ST_WRITE) && result_r.corrected && elim_consistent;
  endproperty
  property p_reads_before_build;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_post_rd_valid |-> (state_r == ST_SEEDS) || (state_r == ST_GATHER);
  endproperty
  property p_done_quiet;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_done |-> !elim_busy && (requested == returned) && !o_post_wr_valid;
  endproperty
  property p_result_onehot;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_done |-> $onehot(
        {o_result.satisfied, o_result.corrected, o_result.failed}
    ) && (o_result.failed == (o_result.reason != tol_pkg::OSD_FAIL_NONE));
  endproperty
  a_cost_bound :
  assert property (p_cost_bound);
  a_start_idle :
  assert property (p_start_idle);
  a_sweep_done_in_sweep :
  assert property (p_sweep_done_in_sweep);
  a_no_rows_after_sweep :
  assert property (p_no_rows_after_sweep);
  a_commit_range :
  assert property (p_commit_range);
  a_seed_group_range :
  assert property (p_seed_group_range);
  a_row_columns :
  assert property (p_row_columns);
  a_row_is_check :
  assert property (p_row_is_check);
  a_col_checks :
  assert property (p_col_checks);
  a_decision_is_best :
  assert property (p_decision_is_best);
  a_write_after_decision :
  assert property (p_write_after_decision);
  a_reads_before_build :
  assert property (p_reads_before_build);
  a_done_quiet :
  assert property (p_done_quiet);
  a_result_onehot :
  assert property (p_result_onehot);
`endif

endmodule
