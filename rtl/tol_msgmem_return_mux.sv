// =============================================================================
// tol_msgmem_return_mux.sv : bank word returned to one lane
// =============================================================================

module tol_msgmem_return_mux #(
    parameter int unsigned NBANK     = tol_pkg::NBANK,
    parameter int unsigned BANK_BITS = (NBANK > 1) ? $clog2(NBANK) : 1
) (
    input logic i_clk,

    input logic                [BANK_BITS-1:0] i_bank,
    input tol_pkg::post_word_t [    NBANK-1:0] i_word,

    // word of the selected bank, one cycle later
    output tol_pkg::post_word_t o_word
);

  if ((1 << BANK_BITS) < NBANK) begin : g_select_check
    $error("tol_msgmem_return_mux: BANK_BITS too narrow for NBANK");
  end

  // ===========================================================================
  // Select and register
  // ===========================================================================
  tol_pkg::post_word_t word_r;

  always_ff @(posedge i_clk) begin
    word_r <= i_word[i_bank];
  end

  assign o_word = word_r;

endmodule
