// =============================================================================
// tol_rr_arbiter.sv : round-robin arbiter, one grant per cycle
// =============================================================================

module tol_rr_arbiter #(
    parameter int unsigned NREQ = 4,
    parameter int unsigned IDX_W = (NREQ > 1) ? $clog2(NREQ) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [ NREQ-1:0] i_request,
    input  logic             i_advance,
    output logic [ NREQ-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_index,
    output logic             o_grant_valid
);

  // ===========================================================================
  // Priority rotation
  // ===========================================================================
  // The requester after the last granted one has the highest priority. The
  // pointer moves only when the owner of the grant takes it (i_advance).
  logic [IDX_W-1:0] last_r;
  logic [IDX_W-1:0] pick;
  logic             found;

  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int unsigned offset = 1; offset <= NREQ; offset++) begin
      logic [IDX_W:0] candidate;
      candidate = (IDX_W + 1)'(last_r) + (IDX_W + 1)'(offset);
      if (32'(candidate) >= NREQ) begin
        candidate = candidate - (IDX_W + 1)'(NREQ);
      end
      if (!found && i_request[candidate[IDX_W-1:0]]) begin
        found = 1'b1;
        pick  = candidate[IDX_W-1:0];
      end
    end
  end

  assign o_grant_valid = found;
  assign o_grant_index = pick;
  assign o_grant       = found ? (NREQ'(1) << pick) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(NREQ - 1);
    end else if (i_advance && found) begin
      last_r <= pick;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_onehot_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant);
  endproperty
  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0;
  endproperty
  a_onehot_grant : assert property (p_onehot_grant);
  a_grant_requested : assert property (p_grant_requested);
`endif

endmodule
