// =============================================================================
// tol_msgmem_read_mux.sv : read address of one bank from the lanes
// =============================================================================

module tol_msgmem_read_mux #(
    parameter int unsigned NLANE  = tol_pkg::NLANE,
    parameter int unsigned LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1
) (
    input logic i_clk,

    input logic [LANE_W-1:0]                         i_lane,
    input logic [ NLANE-1:0][tol_pkg::BANKADR_W-1:0] i_addr,

    // address of the selected lane, one cycle later
    output logic [tol_pkg::BANKADR_W-1:0] o_addr
);

  if ((1 << LANE_W) < NLANE) begin : g_select_check
    $error("tol_msgmem_read_mux: LANE_W too narrow for NLANE");
  end

  // ===========================================================================
  // Select and register
  // ===========================================================================
  logic [tol_pkg::BANKADR_W-1:0] addr_r;

  always_ff @(posedge i_clk) begin
    addr_r <= i_addr[i_lane];
  end

  assign o_addr = addr_r;

endmodule
