// =============================================================================
// tol_osd_elim.sv : GF(2) elimination array of tol_osd
// =============================================================================

module tol_osd_elim #(
    parameter int unsigned VARS   = tol_pkg::OSD_VARS,
    parameter int unsigned CHECKS = tol_pkg::OSD_CHECKS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // matrix rows
    input logic                      i_wr_valid,
    input logic [$clog2(CHECKS)-1:0] i_wr_row,
    input logic                      i_wr_rhs,
    input logic [          VARS-1:0] i_wr_bits,

    // elimination over the first i_columns columns
    input  logic                      i_start,
    input  logic [$clog2(VARS+1)-1:0] i_columns,
    output logic                      o_busy,
    output logic                      o_done,
    output logic                      o_consistent,

    // variable of a column flipped
    input  logic [$clog2(VARS)-1:0] i_flip_column,
    output logic                    o_flip
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ROW_W = $clog2(CHECKS);
  localparam int unsigned COL_W = $clog2(VARS);
  localparam int unsigned CNT_W = $clog2(VARS + 1);

  // lowest set bit, with a prefix OR of logarithmic depth
  function automatic logic [CHECKS-1:0] lowest(input logic [CHECKS-1:0] bits);
    logic [CHECKS-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < CHECKS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  // ===========================================================================
  // Matrix
  // ===========================================================================
  // Rows turn by one column after every step, so the current column is
  // always bit 0 and the search needs no column select. The rows are a
  // packed array, because every row is read and written in the same cycle
  // and a memory inferred from them would exceed the flow's size limit.
  logic [CHECKS-1:0][VARS-1:0] bits_r;
  logic [CHECKS-1:0]           rhs_r;
  logic [CHECKS-1:0]           pivoted_r;
  logic [  VARS-1:0]           col_pivot_r;
  logic [ ROW_W-1:0]           pivot_row_r  [VARS];

  // ===========================================================================
  // Control, a search and an xor step per column
  // ===========================================================================
  logic                        run_r;
  logic                        xor_step_r;
  logic [ CNT_W-1:0]           column_r;
  logic [ CNT_W-1:0]           columns_r;
  logic                        check_r;
  logic                        done_r;
  logic                        consistent_r;
  logic                        last_column;

  assign last_column = (column_r + 1'b1 == columns_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      run_r      <= 1'b0;
      xor_step_r <= 1'b0;
      column_r   <= '0;
      check_r    <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      done_r  <= check_r;
      check_r <= 1'b0;
      if (i_start) begin
        run_r      <= (i_columns != '0);
        check_r    <= (i_columns == '0);
        xor_step_r <= 1'b0;
        column_r   <= '0;
      end else if (run_r) begin
        xor_step_r <= !xor_step_r;
        if (xor_step_r) begin
          column_r <= column_r + 1'b1;
          run_r    <= !last_column;
          check_r  <= last_column;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      columns_r <= i_columns;
    end
  end

  // ===========================================================================
  // Pivot search
  // ===========================================================================
  logic [CHECKS-1:0] candidate;
  logic [CHECKS-1:0] first;
  logic [ ROW_W-1:0] first_index;
  logic [CHECKS-1:0] pivot_r;
  logic              found_r;
  logic [ ROW_W-1:0] pivot_index_r;

  always_comb begin
    for (int unsigned p = 0; p < CHECKS; p++) begin
      candidate[p] = bits_r[p][0] && !pivoted_r[p];
    end
    first       = lowest(candidate);
    first_index = '0;
    for (int unsigned p = 0; p < CHECKS; p++) begin
      first_index = first_index | (first[p] ? ROW_W'(p) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_r && !xor_step_r) begin
      pivot_r       <= first;
      found_r       <= (candidate != '0);
      pivot_index_r <= first_index;
    end
  end

  // ===========================================================================
  // Row xor
  // ===========================================================================
  logic [VARS-1:0] pivot_bits;
  logic            pivot_rhs;
  logic            xor_step;

  assign xor_step = run_r && xor_step_r;

  always_comb begin
    pivot_bits = '0;
    pivot_rhs  = 1'b0;
    for (int unsigned p = 0; p < CHECKS; p++) begin
      pivot_bits = pivot_bits | (pivot_r[p] ? bits_r[p] : '0);
      pivot_rhs  = pivot_rhs | (pivot_r[p] && rhs_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rhs_r     <= '0;
      pivoted_r <= '0;
      bits_r    <= '0;
    end else if (xor_step) begin
      for (int unsigned p = 0; p < CHECKS; p++) begin
        logic [VARS-1:0] row;
        logic            reduce;
        reduce = found_r && bits_r[p][0] && !pivot_r[p];
        row = reduce ? bits_r[p] ^ pivot_bits : bits_r[p];
        bits_r[p] <= {row[0], row[VARS-1:1]};
        rhs_r[p]  <= reduce ? rhs_r[p] ^ pivot_rhs : rhs_r[p];
      end
      pivoted_r <= pivoted_r | (found_r ? pivot_r : '0);
    end else if (i_wr_valid) begin
      bits_r[i_wr_row] <= i_wr_bits;
      rhs_r[i_wr_row]  <= i_wr_rhs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      col_pivot_r <= '0;
    end else if (xor_step) begin
      col_pivot_r[COL_W'(column_r)] <= found_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xor_step) begin
      pivot_row_r[COL_W'(column_r)] <= pivot_index_r;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (check_r) begin
      consistent_r <= ((rhs_r & ~pivoted_r) == '0);
    end
  end

  assign o_busy       = run_r || check_r;
  assign o_done       = done_r;
  assign o_consistent = consistent_r;
  assign o_flip       = col_pivot_r[i_flip_column] && rhs_r[pivot_row_r[i_flip_column]];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [CHECKS-1:0] column_moved;

  always_comb begin
    for (int unsigned p = 0; p < CHECKS; p++) begin
      column_moved[p] = bits_r[p][VARS-1];
    end
  end

  property p_no_write_while_running;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_busy |-> !i_wr_valid && !i_start;
  endproperty
  property p_columns_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> (32'(i_columns) <= VARS);
  endproperty
  property p_pivot_onehot;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) xor_step |-> $onehot0(
        pivot_r
    );
  endproperty
  // after a step with a pivot only the pivot row keeps a 1 in that column
  property p_column_cleared;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) xor_step && found_r |=> (column_moved == pivot_r);
  endproperty
  property p_pivot_rows;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(
        pivoted_r
    ) <= VARS;
  endproperty
  a_no_write_while_running :
  assert property (p_no_write_while_running);
  a_columns_bound :
  assert property (p_columns_bound);
  a_pivot_onehot :
  assert property (p_pivot_onehot);
  a_column_cleared :
  assert property (p_column_cleared);
  a_pivot_rows :
  assert property (p_pivot_rows);
`endif

endmodule
