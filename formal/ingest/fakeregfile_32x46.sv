// =============================================================================
// fakeregfile_32x46.sv : formal model of the 32x46 register-file macro
// =============================================================================
// Formal only. The rtl model is empty under SYNTHESIS, so the ingest proofs
// read this one in its place: same name and ports, registered read.

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  localparam int unsigned DEPTH = 32;

  logic [45:0] mem_r[DEPTH];
  logic [45:0] rdata_r;

  // write port, masked
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // read port: address sampled at the edge, old word on a same-address write.
  // The output after a cycle without a read is undefined in the macro and
  // unused by tol_ram_1r1w, so it holds here.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_r <= mem_r[raddr_in];
    end
  end

  assign rdata_out = rdata_r;

endmodule
