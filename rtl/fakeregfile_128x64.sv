// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128x64 register-file macro
// =============================================================================
// Simulation only. Synthesis takes the cell from the platform's Liberty view.
`ifndef SYNTHESIS

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned DEPTH = 128;

  logic [63:0] mem_r[DEPTH];

  // ===========================================================================
  // Write port
  // ===========================================================================
  // A set mask bit writes its data bit.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  // The address is sampled at the clock edge and the data follows it, so a
  // read and a write of one address at one edge return the old word. The
  // Liberty view defines no output for a cycle without a read, so the model
  // drives X (a random value in Verilator) to keep the wrapper honest.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

`endif
