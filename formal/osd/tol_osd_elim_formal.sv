// =============================================================================
// tol_osd_elim_formal.sv : proof harness of the OSD elimination result
// =============================================================================

module tol_osd_elim_formal (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_clear,
    input logic                              i_wr_valid,
    input logic [$clog2(`FORMAL_CHECKS)-1:0] i_wr_row,
    input logic                              i_wr_rhs,
    input logic [          `FORMAL_VARS-1:0] i_wr_bits,
    input logic                              i_start,
    input logic [$clog2(`FORMAL_VARS+1)-1:0] i_columns
);

  localparam int unsigned VARS = `FORMAL_VARS;
  localparam int unsigned CHECKS = `FORMAL_CHECKS;
  localparam int unsigned COL_W = $clog2(VARS);
  localparam int unsigned CNT_W = $clog2(VARS + 1);

  // ===========================================================================
  // Steps of the run
  // ===========================================================================
  // Step 0 is the reset, steps 1 to CHECKS load the rows, the elimination
  // starts at START, and the flips are read one column a cycle after done.
  localparam int unsigned START = CHECKS + 1;
  localparam int unsigned DONE_BY = START + 2 * VARS + 2;
  localparam int unsigned LAST = DONE_BY + VARS + 1;
  localparam int unsigned STEP_W = $clog2(LAST + 2);

  logic              init_r = 1'b1;
  logic [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      step_r <= STEP_W'(1);
    end else if (32'(step_r) <= LAST) begin
      step_r <= step_r + 1'b1;
    end
  end

  // ===========================================================================
  // Inputs as tol_osd drives them
  // ===========================================================================
  // Rows are written freely, in any order and any number of times, with a
  // clear allowed in any load cycle. After the start the inputs are quiet,
  // as in tol_osd from the elimination to the end of the write phase.
  always_comb begin
    assume (i_rst_n == !init_r);
    if (!init_r) begin
      assume (i_start == (32'(step_r) == START));
      if (32'(step_r) >= START) begin
        assume (!i_wr_valid);
        assume (!i_clear);
      end
      if (i_start) begin
        assume (32'(i_columns) <= VARS);
      end
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic             done;
  logic             consistent;
  logic [COL_W-1:0] flip_column;
  logic             flip;

  tol_osd_elim #(
      .VARS  (VARS),
      .CHECKS(CHECKS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_wr_valid   (i_wr_valid),
      .i_wr_row     (i_wr_row),
      .i_wr_rhs     (i_wr_rhs),
      .i_wr_bits    (i_wr_bits),
      .i_start      (i_start),
      .i_columns    (i_columns),
      .o_busy       (),
      .o_done       (done),
      .o_consistent (consistent),
      .i_flip_column(flip_column),
      .o_flip       (flip)
  );

  // ===========================================================================
  // Copy of the loaded system
  // ===========================================================================
  logic [CHECKS-1:0][VARS-1:0] rows_r;
  logic [CHECKS-1:0]           rhs_r;
  logic [ CNT_W-1:0]           columns_r;
  logic [  VARS-1:0]           column_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rows_r <= '0;
      rhs_r  <= '0;
    end else if (i_wr_valid) begin
      rows_r[i_wr_row] <= i_wr_bits;
      rhs_r[i_wr_row]  <= i_wr_rhs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      columns_r <= i_columns;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < VARS; c++) begin
      column_mask[c] = (c < 32'(columns_r));
    end
  end

  // ===========================================================================
  // Result and flip set, read a column a cycle as tol_osd_write does
  // ===========================================================================
  logic             seen_done_r;
  logic             result_r;
  logic             reading_r;
  logic [CNT_W-1:0] read_r;
  logic [ VARS-1:0] flips_r;
  logic             flips_valid_r;

  assign flip_column = COL_W'(read_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_done_r   <= 1'b0;
      result_r      <= 1'b0;
      reading_r     <= 1'b0;
      read_r        <= '0;
      flips_r       <= '0;
      flips_valid_r <= 1'b0;
    end else begin
      if (done) begin
        seen_done_r <= 1'b1;
        result_r    <= consistent;
        reading_r   <= consistent;
      end
      if (reading_r) begin
        flips_r[flip_column] <= flip && column_mask[flip_column];
        read_r               <= read_r + 1'b1;
        if (32'(read_r) == VARS - 1) begin
          reading_r     <= 1'b0;
          flips_valid_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Solutions of the copy
  // ===========================================================================
  function automatic logic solves(input logic [VARS-1:0] x, input logic [CHECKS-1:0][VARS-1:0] rows,
                                  input logic [CHECKS-1:0] rhs);
    logic ok;
    ok = 1'b1;
    for (int unsigned p = 0; p < CHECKS; p++) begin
      ok = ok && ((^(rows[p] & x)) == rhs[p]);
    end
    return ok;
  endfunction

  logic solvable;

  always_comb begin
    solvable = 1'b0;
    for (int unsigned x = 0; x < (1 << VARS); x++) begin
      solvable = solvable || (((VARS'(x) & ~column_mask) == '0) && solves(VARS'(x), rows_r, rhs_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every assertion is tied to one step of the run, so no state past LAST
  // can fail one and k-induction closes at any depth beyond LAST + 1.
  always_comb begin
    if (!init_r && i_rst_n) begin
      if (32'(step_r) == DONE_BY + 1) begin
        a_done_in_time : assert (seen_done_r);
      end
      if (32'(step_r) == LAST) begin
`ifdef CHECK_SOLVE
        // the applied flips satisfy every loaded row
        a_flips_solve : assert (!result_r || (flips_valid_r && solves(flips_r, rows_r, rhs_r)));
`endif
`ifdef CHECK_UNSOLVABLE
        // inconsistent only when no assignment of the columns satisfies every row
        a_inconsistent_unsolvable : assert (result_r || !solvable);
`endif
      end
    end
  end

`ifdef COVER_ELIM
  always_comb begin
    if (!init_r && i_rst_n) begin
      c_corrected : cover (flips_valid_r && (32'(columns_r) == VARS) && ($countones(flips_r) > 1));
      c_skipped : cover (flips_valid_r && (32'(columns_r) == VARS) && !u_dut.col_pivot_r[0]);
      c_inconsistent : cover (done && !consistent && (rhs_r != '0) && (32'(columns_r) == VARS));
      c_partial :
      cover (flips_valid_r && (columns_r != '0) && (32'(columns_r) < VARS) && (flips_r != '0));
    end
  end
`endif

endmodule
