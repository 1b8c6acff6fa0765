// =============================================================================
// tol_cnp_delay.sv : check processor data delay line
// =============================================================================

module tol_cnp_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    // unused when DEPTH is 0, where the line is a wire
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // ===========================================================================
  // Shift register
  // ===========================================================================
  // Data only. Whatever sits in the line after reset is never pushed, because
  // the row strobes that qualify it are reset.
  if (DEPTH == 0) begin : g_wire
    assign o_data = i_data;
  end else begin : g_line
    logic [WIDTH-1:0] line_r[DEPTH];

    always_ff @(posedge i_clk) begin
      line_r[0] <= i_data;
      for (int unsigned stage = 1; stage < DEPTH; stage++) begin
        line_r[stage] <= line_r[stage-1];
      end
    end

    assign o_data = line_r[DEPTH-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (WIDTH == 0) begin : g_bad_width
    $fatal(1, "tol_cnp_delay: WIDTH must be at least 1");
  end

endmodule
