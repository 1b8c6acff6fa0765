// =============================================================================
// tol_rr_arbiter_formal.sv : proof harness of the round-robin arbiter
// =============================================================================

module tol_rr_arbiter_formal #(
    parameter int unsigned NREQ  = `FORMAL_NREQ,
    parameter int unsigned IDX_W = (NREQ > 1) ? $clog2(NREQ) : 1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [NREQ-1:0] i_request,
    input logic            i_advance
);

  logic [ NREQ-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;

  tol_rr_arbiter #(
      .NREQ(NREQ)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (i_request),
      .i_advance    (i_advance),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_grant_valid(grant_valid)
  );

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Advancing grants to others while a request waits
  // ===========================================================================
  localparam int unsigned WAIT_W = $clog2(NREQ + 1);

  logic [NREQ-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < NREQ; r++) begin
      if (!i_rst_n || !i_request[r] || (i_advance && grant[r])) begin
        wait_r[r] <= '0;
      end else if (i_advance && grant_valid && wait_r[r] != '1) begin
        wait_r[r] <= wait_r[r] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r && i_rst_n) begin
`ifdef CHECK_ONE_GRANT
      a_one_grant : assert ((grant & (grant - 1'b1)) == '0);
`endif
`ifdef CHECK_GRANT_REQUESTED
      a_grant_requested : assert ((grant & ~i_request) == '0);
`endif
`ifdef CHECK_GRANT_INDEX
      a_grant_index :
      assert (grant_valid == (i_request != '0) &&
              grant == (grant_valid ? (NREQ'(1) << grant_index) : '0));
`endif
    end
  end

`ifdef CHECK_WAIT_BOUND
  for (genvar r = 0; r < NREQ; r++) begin : g_wait
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_wait_bound : assert (32'(wait_r[r]) < NREQ);
      end
    end
  end
`endif

endmodule
