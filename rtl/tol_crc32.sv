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

  localparam int unsigned DATA_W = BYTES * 8;

  logic [31:0] state_r;
  logic [31:0] state_nxt;

  function automatic logic [31:0] crc_step(input logic [31:0] state,
                                           input logic [DATA_W-1:0] data);
    logic [31:0] value;
    value = state;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (value[0] ^ data[bit_index]) begin
        value = (value >> 1) ^ POLY_REFLECTED;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Update matrix
  // ===========================================================================
  // The step is linear, so every next state bit is the parity of a fixed set
  // of state and data bits. The sets are taken from the bit-serial step at
  // elaboration, which gives one balanced XOR tree per bit instead of a chain
  // through every data bit.
  typedef logic [31:0][31:0] state_masks_t;
  typedef logic [31:0][DATA_W-1:0] data_masks_t;

  function automatic state_masks_t state_masks();
    state_masks_t masks;
    logic [31:0] column;
    masks = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      column = crc_step(32'(1) << i, '0);
      for (int unsigned j = 0; j < 32; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  function automatic data_masks_t data_masks();
    data_masks_t masks;
    logic [31:0] column;
    masks = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      column = crc_step('0, DATA_W'(1) << i);
      for (int unsigned j = 0; j < 32; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam state_masks_t STATE_MASKS = state_masks();
  localparam data_masks_t DATA_MASKS = data_masks();

  always_comb begin
    for (int unsigned j = 0; j < 32; j++) begin
      state_nxt[j] = (^(state_r & STATE_MASKS[j])) ^ (^(i_data & DATA_MASKS[j]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= 32'hFFFF_FFFF;
    end else if (i_valid) begin
      state_r <= state_nxt;
    end
  end

  assign o_crc = ~state_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_matrix;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (state_nxt == crc_step(state_r, i_data));
  endproperty
  a_matrix :
  assert property (p_matrix);
`endif

endmodule
