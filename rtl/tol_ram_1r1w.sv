// =============================================================================
// tol_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module tol_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Behavioural model. Synthesis maps arrays above 4,096 bits to the
  // platform's register-file macros through the syn/ memory map, and keeps
  // smaller ones as flops. Contents are never reset.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // read before write on the same address
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_rd_addr_range;
    @(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  property p_wr_addr_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_rd_addr_range : assert property (p_rd_addr_range);
  a_wr_addr_range : assert property (p_wr_addr_range);
`endif

endmodule
