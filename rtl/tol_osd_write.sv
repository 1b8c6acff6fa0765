// =============================================================================
// tol_osd_write.sv : best-bit writes of tol_osd
// =============================================================================

module tol_osd_write #(
    parameter int unsigned VARS = tol_pkg::OSD_VARS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_run,
    input logic [$clog2(VARS+1)-1:0] i_columns,

    // flip of the current column, then its variable one cycle after the fetch
    output logic                [$clog2(VARS)-1:0] o_column,
    input  logic                                   i_flip,
    output logic                                   o_fetch,
    input  tol_pkg::osd_var_t                      i_var,
    input  tol_pkg::post_word_t                    i_word,

    output logic                o_post_wr_valid,
    input  logic                i_post_wr_ready,
    output tol_pkg::osd_var_t   o_post_wr_var,
    output tol_pkg::post_word_t o_post_wr_word,
    output logic                o_done
);

  localparam int unsigned IDX_W = $clog2(VARS);
  localparam int unsigned CNT_W = $clog2(VARS + 1);

  // ===========================================================================
  // Column walk, a fetch for every flipped column
  // ===========================================================================
  // The fetched variable stays at the inputs until the next fetch, so a
  // fetch is made only when the one before moves to the output register.
  logic [CNT_W-1:0] column_r;
  logic             fetched_r;
  logic             write_valid_r;
  logic             out_free;
  logic             step;

  assign out_free = !write_valid_r || i_post_wr_ready;
  assign step     = i_run && (column_r < i_columns) && (!i_flip || !fetched_r || out_free);
  assign o_fetch  = step && i_flip;
  assign o_column = IDX_W'(column_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      column_r      <= '0;
      fetched_r     <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      column_r  <= column_r + CNT_W'(step);
      fetched_r <= o_fetch || (fetched_r && !out_free);
      if (fetched_r && out_free) begin
        write_valid_r <= 1'b1;
      end else if (i_post_wr_ready) begin
        write_valid_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (fetched_r && out_free) begin
      o_post_wr_var       <= i_var;
      o_post_wr_word      <= i_word;
      o_post_wr_word.best <= !i_word.best;
    end
  end

  assign o_post_wr_valid = write_valid_r;
  assign o_done          = (column_r == i_columns) && !fetched_r && !write_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_write_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
        o_post_wr_valid && !i_post_wr_ready |=> o_post_wr_valid && $stable(
        o_post_wr_var
    ) && $stable(
        o_post_wr_word
    );
  endproperty
  property p_walk_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) column_r <= i_columns;
  endproperty
  property p_fetch_in_run;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) fetched_r || write_valid_r |-> i_run;
  endproperty
  a_write_held :
  assert property (p_write_held);
  a_walk_bound :
  assert property (p_walk_bound);
  a_fetch_in_run :
  assert property (p_fetch_in_run);
`endif

endmodule
