// =============================================================================
// tol_msgmem_write_mux.sv : one-hot write select of one bank
// =============================================================================

module tol_msgmem_write_mux #(
    parameter int unsigned NLANE = tol_pkg::NLANE
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                [NLANE-1:0]                         i_select,
    input logic                [NLANE-1:0][tol_pkg::BANKADR_W-1:0] i_addr,
    input tol_pkg::post_word_t [NLANE-1:0]                         i_word,

    // write of the selected lane, one cycle later
    output logic                                         o_valid,
    output logic                [tol_pkg::BANKADR_W-1:0] o_addr,
    output tol_pkg::post_word_t                          o_word
);

  // ===========================================================================
  // AND-OR select
  // ===========================================================================
  logic                [tol_pkg::BANKADR_W-1:0] addr;
  tol_pkg::post_word_t                          word;

  always_comb begin
    addr = '0;
    word = '0;
    for (int unsigned l = 0; l < NLANE; l++) begin
      addr = addr | ({tol_pkg::BANKADR_W{i_select[l]}} & i_addr[l]);
      word = word | ({$bits(tol_pkg::post_word_t) {i_select[l]}} & i_word[l]);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                                         valid_r;
  logic                [tol_pkg::BANKADR_W-1:0] addr_r;
  tol_pkg::post_word_t                          word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= (i_select != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= addr;
    word_r <= word;
  end

  assign o_valid = valid_r;
  assign o_addr  = addr_r;
  assign o_word  = word_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_one_select;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_select
    );
  endproperty
  a_one_select :
  assert property (p_one_select);
`endif

endmodule
