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
  // pointer moves only when the owner of the grant takes it (i_advance). The
  // lowest request above the pointer wins, else the lowest request, both
  // found with a prefix OR so that the depth grows with log2(NREQ).
  logic [IDX_W-1:0] last_r;
  logic [ NREQ-1:0] above;
  logic [ NREQ-1:0] upper;
  logic [ NREQ-1:0] grant;
  logic [IDX_W-1:0] pick;
  logic             found;

  function automatic logic [NREQ-1:0] lowest(input logic [NREQ-1:0] value);
    logic [NREQ-1:0] below;
    below = value << 1;
    for (int unsigned step = 1; step < NREQ; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NREQ; i++) begin
      above[i] = (i > 32'(last_r));
    end
  end

  assign upper = i_request & above;
  assign found = (i_request != '0);
  assign grant = (upper != '0) ? lowest(upper) : lowest(i_request);

  always_comb begin
    pick = '0;
    for (int unsigned i = 0; i < NREQ; i++) begin
      pick = pick | (grant[i] ? IDX_W'(i) : '0);
    end
  end

  assign o_grant_valid = found;
  assign o_grant_index = pick;
  assign o_grant       = grant;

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
  // Grants to others are counted for one watched requester at a time, which
  // moves on when its wait ends. A counter per requester would triple the
  // simulation model of the 64 bank arbiters of an engine.
  localparam int unsigned WAIT_W = $clog2(NREQ + 1);

  logic [IDX_W-1:0]  watch_r;
  logic [WAIT_W-1:0] wait_r;
  logic              wait_end;

  assign wait_end = !i_request[watch_r] || (i_advance && o_grant[watch_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= '0;
      wait_r  <= '0;
    end else if (wait_end) begin
      watch_r <= (32'(watch_r) == NREQ - 1) ? '0 : watch_r + 1'b1;
      wait_r  <= '0;
    end else if (i_advance && found && wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  property p_onehot_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant);
  endproperty
  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0;
  endproperty
  property p_grant_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_grant_valid == (i_request != '0)) &&
      (o_grant == (o_grant_valid ? (NREQ'(1) << o_grant_index) : '0));
  endproperty
  a_onehot_grant : assert property (p_onehot_grant);
  a_grant_requested : assert property (p_grant_requested);
  a_grant_index : assert property (p_grant_index);

  // a waiting requester sees at most NREQ - 1 grants to others
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_request[watch_r] && !o_grant[watch_r] && i_advance && o_grant_valid)
    |-> (32'(wait_r) < NREQ - 1));
`endif

endmodule
