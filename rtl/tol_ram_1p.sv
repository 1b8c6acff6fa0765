// =============================================================================
// tol_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module tol_ram_1p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // ===========================================================================
  // Storage
  // ===========================================================================
  // One access per cycle, read or write. A read returns its data the next
  // cycle and the output holds until the next read. Contents are never reset.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rd_data_r <= mem_r[i_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_addr_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_range : assert property (p_addr_range);
`endif

endmodule
