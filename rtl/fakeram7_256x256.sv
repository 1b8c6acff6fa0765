// =============================================================================
// fakeram7_256x256.sv : simulation model of the 256x256 one-port SRAM macro
// =============================================================================
// Simulation only. Synthesis takes the cell from the platform's Liberty view.
`ifndef SYNTHESIS

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 256;

  logic [255:0] mem_r[DEPTH];

  // ===========================================================================
  // Access
  // ===========================================================================
  // The address is sampled at the clock edge and a read returns the word
  // after it. The Liberty view defines no output for a write or an idle
  // cycle, so the model drives X (a random value in Verilator) to keep the
  // wrapper honest.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

`endif
