// =============================================================================
// tol_crc32.sv : CRC-32 over whole bytes, several bytes a cycle
// =============================================================================

module tol_crc32 #(
    parameter int unsigned BYTES = 12
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  logic                 i_valid,
    input  logic [BYTES*8-1:0]   i_data,
    output logic [31:0]          o_crc
);

  // ===========================================================================
  // Reflected CRC-32, polynomial 0x04C11DB7
  // ===========================================================================
  // Byte 0 is i_data[7:0] and goes first. The register holds the running value
  // before the final inversion, so o_crc equals zlib.crc32 of the byte stream.
  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  logic [31:0] state_r;
  logic [31:0] state_nxt;

  function automatic logic [31:0] crc_step(input logic [31:0] state,
                                           input logic [BYTES*8-1:0] data);
    logic [31:0] value;
    value = state;
    for (int unsigned bit_index = 0; bit_index < BYTES * 8; bit_index++) begin
      if (value[0] ^ data[bit_index]) begin
        value = (value >> 1) ^ POLY_REFLECTED;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  assign state_nxt = crc_step(state_r, i_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= 32'hFFFF_FFFF;
    end else if (i_valid) begin
      state_r <= state_nxt;
    end
  end

  assign o_crc = ~state_r;

endmodule
