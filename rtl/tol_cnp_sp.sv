// =============================================================================
// tol_cnp_sp.sv : sum-product forward, backward and extrinsic network
// =============================================================================

module tol_cnp_sp #(
    parameter int unsigned EDGES   = tol_pkg::RES_EDGES,
    parameter int unsigned VALUE_W = 10,
    parameter int unsigned LATENCY = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [EDGES-1:0]              i_has,
    input  logic [EDGES-1:0][VALUE_W-1:0] i_value,
    output logic [EDGES-1:0]              o_has,
    output logic [EDGES-1:0][VALUE_W-1:0] o_value
);

  // Every edge position gets a link in each chain, and a position without an
  // edge passes the chain value through. All extrinsic values come out
  // together, LINK_LATENCY times the number of links after the inputs.
  localparam int unsigned LINK_LATENCY = 2;
  localparam int unsigned LINKS = EDGES - 2;
  localparam int unsigned STRUCT_LATENCY = LINK_LATENCY * LINKS;
  localparam int unsigned NODE_W = VALUE_W + 1;

  // ===========================================================================
  // Chain ends
  // ===========================================================================
  // fwd_*[p] is F over positions 0 .. p, valid LINK_LATENCY p cycles after the
  // inputs. bwd_*[p] is B over positions p .. EDGES-1, valid LINK_LATENCY
  // (EDGES-1-p) cycles after the inputs.
  logic [EDGES-2:0]              fwd_has;
  logic [EDGES-2:0][VALUE_W-1:0] fwd_value;
  logic [EDGES-1:1]              bwd_has;
  logic [EDGES-1:1][VALUE_W-1:0] bwd_value;

  assign fwd_has[0]         = i_has[0];
  assign fwd_value[0]       = i_value[0];
  assign bwd_has[EDGES-1]   = i_has[EDGES-1];
  assign bwd_value[EDGES-1] = i_value[EDGES-1];

  // ===========================================================================
  // Links
  // ===========================================================================
  for (genvar p = 1; p <= LINKS; p++) begin : g_link
    localparam int unsigned FWD_WAIT = LINK_LATENCY * (p - 1);
    localparam int unsigned BWD_WAIT = LINK_LATENCY * (LINKS - p);

    logic               fwd_in_has;
    logic [VALUE_W-1:0] fwd_in_value;
    logic               bwd_in_has;
    logic [VALUE_W-1:0] bwd_in_value;
    logic               ext_fwd_has;
    logic [VALUE_W-1:0] ext_fwd_value;
    logic               ext_bwd_has;
    logic [VALUE_W-1:0] ext_bwd_value;

    // forward F_p = F_(p-1) [+] q_p
    tol_cnp_delay #(
        .WIDTH(NODE_W),
        .DEPTH(FWD_WAIT)
    ) u_fwd_wait (
        .i_clk (i_clk),
        .i_data({i_has[p], i_value[p]}),
        .o_data({fwd_in_has, fwd_in_value})
    );

    tol_cnp_boxplus #(
        .VALUE_W(VALUE_W),
        .LATENCY(LINK_LATENCY)
    ) u_fwd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_a_has(fwd_has[p-1]),
        .i_a    (fwd_value[p-1]),
        .i_b_has(fwd_in_has),
        .i_b    (fwd_in_value),
        .o_has  (fwd_has[p]),
        .o_value(fwd_value[p])
    );

    // backward B_p = q_p [+] B_(p+1)
    tol_cnp_delay #(
        .WIDTH(NODE_W),
        .DEPTH(BWD_WAIT)
    ) u_bwd_wait (
        .i_clk (i_clk),
        .i_data({i_has[p], i_value[p]}),
        .o_data({bwd_in_has, bwd_in_value})
    );

    tol_cnp_boxplus #(
        .VALUE_W(VALUE_W),
        .LATENCY(LINK_LATENCY)
    ) u_bwd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_a_has(bwd_in_has),
        .i_a    (bwd_in_value),
        .i_b_has(bwd_has[p+1]),
        .i_b    (bwd_value[p+1]),
        .o_has  (bwd_has[p]),
        .o_value(bwd_value[p])
    );

    // extrinsic F_(p-1) [+] B_(p+1)
    tol_cnp_delay #(
        .WIDTH(NODE_W),
        .DEPTH(BWD_WAIT)
    ) u_ext_fwd_wait (
        .i_clk (i_clk),
        .i_data({fwd_has[p-1], fwd_value[p-1]}),
        .o_data({ext_fwd_has, ext_fwd_value})
    );

    tol_cnp_delay #(
        .WIDTH(NODE_W),
        .DEPTH(FWD_WAIT)
    ) u_ext_bwd_wait (
        .i_clk (i_clk),
        .i_data({bwd_has[p+1], bwd_value[p+1]}),
        .o_data({ext_bwd_has, ext_bwd_value})
    );

    tol_cnp_boxplus #(
        .VALUE_W(VALUE_W),
        .LATENCY(LINK_LATENCY)
    ) u_ext (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_a_has(ext_fwd_has),
        .i_a    (ext_fwd_value),
        .i_b_has(ext_bwd_has),
        .i_b    (ext_bwd_value),
        .o_has  (o_has[p]),
        .o_value(o_value[p])
    );
  end

  // first and last positions see one chain only
  assign o_has[0]         = bwd_has[1];
  assign o_value[0]       = bwd_value[1];
  assign o_has[EDGES-1]   = fwd_has[EDGES-2];
  assign o_value[EDGES-1] = fwd_value[EDGES-2];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (EDGES < 3 || LATENCY != STRUCT_LATENCY) begin : g_bad_params
    $fatal(1, "tol_cnp_sp: EDGES %0d needs LATENCY %0d, got %0d", EDGES, STRUCT_LATENCY, LATENCY);
  end

endmodule
