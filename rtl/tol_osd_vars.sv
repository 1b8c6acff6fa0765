// =============================================================================
// tol_osd_vars.sv : cluster variable list of tol_osd
// =============================================================================

module tol_osd_vars #(
    parameter int unsigned VARS  = tol_pkg::OSD_VARS,
    parameter int unsigned TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // rows of the row table, new variables or a matrix row
    input logic                                                   i_row_valid,
    input logic                                                   i_row_discover,
    input logic [                TAG_W-1:0]                       i_row_tag,
    input logic [     tol_pkg::ROUND_W-1:0]                       i_row_round,
    input logic [     tol_pkg::CHECK_W-1:0]                       i_row_check,
    input logic [       tol_pkg::POS_W-1:0]                       i_row_pos,
    input logic [tol_pkg::ROW_COLS_MAX-1:0][tol_pkg::QUBIT_W-1:0] i_row_cols,

    output logic [$clog2(VARS+1)-1:0] o_count,
    output logic                      o_overflow,
    output logic                      o_bits_valid,
    output logic [         TAG_W-1:0] o_bits_tag,
    output logic [          VARS-1:0] o_bits,
    output logic                      o_busy,

    // posterior reads
    input  logic                                     i_read_stop,
    output logic                                     o_post_rd_valid,
    input  logic                                     i_post_rd_ready,
    output tol_pkg::osd_var_t                        o_post_rd_var,
    input  logic                                     i_post_ret_valid,
    input  logic                [               8:0] i_post_ret_rel,
    input  tol_pkg::post_word_t                      i_post_ret_word,
    output logic                [$clog2(VARS+1)-1:0] o_requested,
    output logic                [$clog2(VARS+1)-1:0] o_returned,

    // variable of one column, one cycle after the request
    input  logic                                   i_rank_en,
    input  logic                [$clog2(VARS)-1:0] i_rank,
    output tol_pkg::osd_var_t                      o_rank_var,
    output tol_pkg::post_word_t                    o_rank_word
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned POS_W = tol_pkg::POS_W;
  localparam int unsigned NCOL = tol_pkg::ROW_COLS_MAX;
  localparam int unsigned NCAND = NCOL + 2;
  localparam int unsigned IDX_W = $clog2(VARS);
  localparam int unsigned CNT_W = $clog2(VARS + 1);
  localparam int unsigned SUM_W = $clog2(VARS + NCAND + 1);
  localparam int unsigned REL_W = 9;
  localparam int unsigned WORD_W = $bits(tol_pkg::post_word_t);
  localparam logic [QUBIT_W-1:0] COLUMN_NONE = QUBIT_W'(tol_pkg::COLUMN_NONE);
  localparam int unsigned TREE = 1 << $clog2(VARS);

  // A row brings up to NCAND new variables, counted over VARS bits.
  if (VARS < NCAND) begin : g_bad_size
    $fatal(1, "tol_osd_vars: VARS %0d is below the %0d candidates of a row", VARS, NCAND);
  end

  // adder trees, so the depth grows with the log of the width
  function automatic logic [CNT_W-1:0] count_ones(input logic [VARS-1:0] bits);
    logic [CNT_W-1:0] sum[TREE];
    for (int unsigned e = 0; e < TREE; e++) begin
      sum[e] = (e < VARS) ? CNT_W'(bits[e]) : '0;
    end
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned e = 0; e < width; e++) begin
        sum[e] = sum[2*e] + sum[2*e+1];
      end
    end
    return sum[0];
  endfunction

  // candidates of a row: data columns, then f(j,t) and f(j,t-1)
  localparam int unsigned CAND_NOW = NCOL;
  localparam int unsigned CAND_BEFORE = NCOL + 1;

  typedef struct packed {
    logic               valid;
    logic               meas;
    logic [ROUND_W-1:0] round;
    logic [QUBIT_W-1:0] index;
    logic [POS_W-1:0]   pos;
  } cand_t;

  // reliability, then data before measurement, round and physical index
  typedef struct packed {
    logic [REL_W-1:0]   rel;
    logic               meas;
    logic [ROUND_W-1:0] round;
    logic [QUBIT_W-1:0] index;
  } sort_key_t;

  // ===========================================================================
  // Entries, in the order of discovery
  // ===========================================================================
  logic               meas_r     [VARS];
  logic [ROUND_W-1:0] round_r    [VARS];
  logic [QUBIT_W-1:0] index_r    [VARS];
  logic [  POS_W-1:0] pos_r      [VARS];
  logic [  REL_W-1:0] rel_r      [VARS];
  logic [  IDX_W-1:0] rank_r     [VARS];
  logic [   VARS-1:0] inserted_r;
  logic [  CNT_W-1:0] count_r;
  logic               overflow_r;
  logic [   VARS-1:0] live;

  function automatic tol_pkg::osd_var_t entry_var(input logic [IDX_W-1:0] e);
    tol_pkg::osd_var_t var_out;
    var_out.meas  = meas_r[e];
    var_out.round = round_r[e];
    var_out.index = index_r[e];
    var_out.pos   = pos_r[e];
    return var_out;
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < VARS; e++) begin
      live[e] = (e < 32'(count_r));
    end
  end

  // ===========================================================================
  // Row stage 1: candidates against the list
  // ===========================================================================
  cand_t [NCAND-1:0]           cand;
  logic  [NCAND-1:0][VARS-1:0] hit;
  logic  [NCAND-1:0]           in_list;
  logic  [NCAND-1:0]           in_flight;
  logic  [ VARS-1:0]           entry_hit;

  always_comb begin
    for (int unsigned c = 0; c < NCOL; c++) begin
      cand[c].valid = (i_row_cols[c] != COLUMN_NONE);
      cand[c].meas  = 1'b0;
      cand[c].round = i_row_round;
      cand[c].index = i_row_cols[c];
      cand[c].pos   = '0;
    end
    cand[CAND_NOW].valid    = 1'b1;
    cand[CAND_NOW].meas     = 1'b1;
    cand[CAND_NOW].round    = i_row_round;
    cand[CAND_NOW].index    = QUBIT_W'(i_row_check);
    cand[CAND_NOW].pos      = i_row_pos;
    cand[CAND_BEFORE].valid = (i_row_round != '0);
    cand[CAND_BEFORE].meas  = 1'b1;
    cand[CAND_BEFORE].round = i_row_round - 1'b1;
    cand[CAND_BEFORE].index = QUBIT_W'(i_row_check);
    cand[CAND_BEFORE].pos   = i_row_pos;
  end

  // Every data candidate shares the round and both measurement candidates
  // share the check, so those compares are made once per entry.
  always_comb begin
    for (int unsigned e = 0; e < VARS; e++) begin
      logic data_round;
      logic meas_check;
      data_round = live[e] && !meas_r[e] && (round_r[e] == i_row_round);
      meas_check = live[e] && meas_r[e] && (index_r[e] == QUBIT_W'(i_row_check));
      for (int unsigned c = 0; c < NCOL; c++) begin
        hit[c][e] = data_round && (index_r[e] == i_row_cols[c]);
      end
      hit[CAND_NOW][e]    = meas_check && (round_r[e] == cand[CAND_NOW].round);
      hit[CAND_BEFORE][e] = meas_check && (round_r[e] == cand[CAND_BEFORE].round);
    end
  end

  always_comb begin
    entry_hit = '0;
    for (int unsigned c = 0; c < NCAND; c++) begin
      in_list[c] = cand[c].valid && (|hit[c]);
      entry_hit  = entry_hit | (cand[c].valid ? hit[c] : '0);
    end
  end

  // ===========================================================================
  // Row stage 2: new entries or the entry hits
  // ===========================================================================
  logic                         row2_valid_r;
  logic                         row2_discover_r;
  logic  [TAG_W-1:0]            row2_tag_r;
  cand_t [NCAND-1:0]            cand2_r;
  logic  [NCAND-1:0]            new2_r;
  logic  [ VARS-1:0]            hit2_r;
  logic  [NCAND-1:0][SUM_W-1:0] slot;
  logic  [SUM_W-1:0]            count_sum;

  // The new entries of the row before are written in this cycle, so the
  // candidates are also compared against them.
  always_comb begin
    for (int unsigned c = 0; c < NCAND; c++) begin
      in_flight[c] = 1'b0;
      for (int unsigned c2 = 0; c2 < NCAND; c2++) begin
        if (row2_valid_r && new2_r[c2] && (cand2_r[c2].meas == cand[c].meas)
            && (cand2_r[c2].round == cand[c].round) && (cand2_r[c2].index == cand[c].index)) begin
          in_flight[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      row2_valid_r <= 1'b0;
      new2_r       <= '0;
    end else begin
      row2_valid_r <= i_row_valid;
      for (int unsigned c = 0; c < NCAND; c++) begin
        new2_r[c] <= i_row_valid && i_row_discover && cand[c].valid && !in_list[c] && !in_flight[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row2_discover_r <= i_row_discover;
    row2_tag_r      <= i_row_tag;
    cand2_r         <= cand;
    hit2_r          <= entry_hit;
  end

  // Each slot is the count plus the new candidates before it.
  always_comb begin
    for (int unsigned c = 0; c < NCAND; c++) begin
      logic [VARS-1:0] earlier;
      earlier = VARS'(new2_r & NCAND'((1 << c) - 1));
      slot[c] = SUM_W'(count_r) + SUM_W'(count_ones(earlier));
    end
    count_sum = SUM_W'(count_r) + SUM_W'(count_ones(VARS'(new2_r)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else if (row2_valid_r && row2_discover_r) begin
      count_r    <= (32'(count_sum) > VARS) ? CNT_W'(VARS) : CNT_W'(count_sum);
      overflow_r <= overflow_r || (32'(count_sum) > VARS);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned c = 0; c < NCAND; c++) begin
      if (new2_r[c] && (32'(slot[c]) < VARS)) begin
        meas_r[IDX_W'(slot[c])]  <= cand2_r[c].meas;
        round_r[IDX_W'(slot[c])] <= cand2_r[c].round;
        index_r[IDX_W'(slot[c])] <= cand2_r[c].index;
        pos_r[IDX_W'(slot[c])]   <= cand2_r[c].pos;
      end
    end
  end

  assign o_count    = count_r;
  assign o_overflow = overflow_r;

  // ===========================================================================
  // Row stage 3: matrix row in column order
  // ===========================================================================
  logic [VARS-1:0] bits;

  always_comb begin
    bits = '0;
    for (int unsigned e = 0; e < VARS; e++) begin
      if (hit2_r[e]) begin
        bits[rank_r[e]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_bits_valid <= 1'b0;
    end else begin
      o_bits_valid <= row2_valid_r && !row2_discover_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_bits_tag <= row2_tag_r;
    o_bits     <= bits;
  end

  // ===========================================================================
  // Posterior reads, in the order of discovery
  // ===========================================================================
  logic             read_valid_r;
  logic [CNT_W-1:0] request_r;
  logic [CNT_W-1:0] request_nxt;
  logic [CNT_W-1:0] return_r;
  logic             accept;

  assign accept      = read_valid_r && i_post_rd_ready;
  assign request_nxt = request_r + CNT_W'(accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r <= 1'b0;
      request_r    <= '0;
    end else begin
      request_r <= request_nxt;
      if (!read_valid_r || i_post_rd_ready) begin
        read_valid_r <= (request_nxt < count_r) && !i_read_stop;
      end
    end
  end

  assign o_post_rd_valid = read_valid_r;
  assign o_post_rd_var   = entry_var(IDX_W'(request_r));
  assign o_requested     = request_r;
  assign o_returned      = return_r;

  // ===========================================================================
  // Sorted insertion of the returned variables
  // ===========================================================================
  // A variable's rank counts the inserted variables with a smaller key. The
  // compare against every entry takes one stage and the count and the
  // increments of the larger entries the next.
  logic                  insert1_valid_r;
  logic      [IDX_W-1:0] insert1_index_r;
  sort_key_t             insert1_key_r;
  logic                  insert2_valid_r;
  logic      [IDX_W-1:0] insert2_index_r;
  logic      [ VARS-1:0] greater2_r;
  logic      [ VARS-1:0] less2_r;
  logic      [ VARS-1:0] greater;
  logic      [IDX_W-1:0] below;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      return_r        <= '0;
      insert1_valid_r <= 1'b0;
    end else begin
      return_r        <= return_r + CNT_W'(i_post_ret_valid);
      insert1_valid_r <= i_post_ret_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_post_ret_valid) begin
      rel_r[IDX_W'(return_r)] <= i_post_ret_rel;
    end
    insert1_index_r     <= IDX_W'(return_r);
    insert1_key_r.rel   <= i_post_ret_rel;
    insert1_key_r.meas  <= meas_r[IDX_W'(return_r)];
    insert1_key_r.round <= round_r[IDX_W'(return_r)];
    insert1_key_r.index <= index_r[IDX_W'(return_r)];
  end

  always_comb begin
    for (int unsigned e = 0; e < VARS; e++) begin
      sort_key_t key;
      key.rel    = rel_r[e];
      key.meas   = meas_r[e];
      key.round  = round_r[e];
      key.index  = index_r[e];
      greater[e] = inserted_r[e] && (key > insert1_key_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      inserted_r      <= '0;
      insert2_valid_r <= 1'b0;
    end else begin
      if (insert1_valid_r) begin
        inserted_r[insert1_index_r] <= 1'b1;
      end
      insert2_valid_r <= insert1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    insert2_index_r <= insert1_index_r;
    greater2_r      <= greater;
    less2_r         <= inserted_r & ~greater;
  end

  assign below = IDX_W'(count_ones(less2_r));

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < VARS; e++) begin
      if (insert2_valid_r && (IDX_W'(e) == insert2_index_r)) begin
        rank_r[e] <= below;
      end else if (insert2_valid_r && greater2_r[e]) begin
        rank_r[e] <= rank_r[e] + 1'b1;
      end
    end
  end

  assign o_busy = row2_valid_r || o_bits_valid || insert1_valid_r || insert2_valid_r;

  // ===========================================================================
  // Variable by column
  // ===========================================================================
  logic [IDX_W-1:0] rank_entry;

  always_comb begin
    rank_entry = '0;
    for (int unsigned e = 0; e < VARS; e++) begin
      if (inserted_r[e] && (rank_r[e] == i_rank)) begin
        rank_entry = IDX_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rank_en) begin
      o_rank_var <= entry_var(rank_entry);
    end
  end

  tol_ram_1r1w #(
      .DEPTH(VARS),
      .WIDTH(WORD_W)
  ) u_words (
      .i_clk    (i_clk),
      .i_rd_en  (i_rank_en),
      .i_rd_addr(rank_entry),
      .o_rd_data(o_rank_word),
      .i_wr_en  (i_post_ret_valid),
      .i_wr_addr(IDX_W'(return_r)),
      .i_wr_data(i_post_ret_word)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NCAND-1:0] multi_hit;
  logic [ VARS-1:0] rank_hits;
  logic             columns_repeat;

  always_comb begin
    for (int unsigned c = 0; c < NCAND; c++) begin
      multi_hit[c] = !$onehot0(hit[c]);
    end
    for (int unsigned e = 0; e < VARS; e++) begin
      rank_hits[e] = inserted_r[e] && (rank_r[e] == i_rank);
    end
    columns_repeat = 1'b0;
    for (int unsigned c = 0; c < NCOL; c++) begin
      for (int unsigned c2 = c + 1; c2 < NCOL; c2++) begin
        if (cand[c].valid && cand[c2].valid && (cand[c].index == cand[c2].index)) begin
          columns_repeat = 1'b1;
        end
      end
    end
  end

  property p_read_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
        o_post_rd_valid && !i_post_rd_ready |=> o_post_rd_valid && $stable(
        o_post_rd_var
    );
  endproperty
  property p_returns_requested;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_post_ret_valid |-> (return_r < request_r);
  endproperty
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= VARS;
  endproperty
  property p_request_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (request_r <= count_r) && (return_r <= request_r);
  endproperty
  property p_entry_unique;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_row_valid |-> (multi_hit == '0);
  endproperty
  property p_columns_distinct;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_row_valid |-> !columns_repeat;
  endproperty
  property p_rank_unique;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_rank_en |-> $onehot(
        rank_hits
    );
  endproperty
  a_read_held :
  assert property (p_read_held);
  a_returns_requested :
  assert property (p_returns_requested);
  a_count_bound :
  assert property (p_count_bound);
  a_request_bound :
  assert property (p_request_bound);
  a_entry_unique :
  assert property (p_entry_unique);
  a_columns_distinct :
  assert property (p_columns_distinct);
  a_rank_unique :
  assert property (p_rank_unique);
`endif

endmodule
