// =============================================================================
// tol_window_fifo.sv : engine load beat FIFO of one type
// =============================================================================

module tol_window_fifo #(
    parameter  int unsigned NLANE   = tol_pkg::NLANE,
    localparam int unsigned LEVEL_W = tol_pkg::LOAD_LEVEL_W
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_run,
    input  logic                                                     i_valid,
    input  logic                                                     i_meas,
    input  logic          [tol_pkg::ROUND_W-1:0]                     i_round,
    input  logic          [tol_pkg::QUBIT_W-1:0]                     i_base,
    input  logic          [           NLANE-1:0][tol_pkg::LLR_W-1:0] i_prior,
    input  logic          [           NLANE-1:0]                     i_det,
    input  logic          [           NLANE-1:0]                     i_lane,
    output logic          [         LEVEL_W-1:0]                     o_level,
    output logic                                                     o_valid,
    input  logic                                                     i_ready,
    output logic                                                     o_meas,
    output logic          [tol_pkg::ROUND_W-1:0]                     o_round,
    output logic          [tol_pkg::QUBIT_W-1:0]                     o_base,
    output tol_pkg::llr_t [           NLANE-1:0]                     o_prior,
    output logic          [           NLANE-1:0]                     o_det,
    output logic          [           NLANE-1:0]                     o_lane
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned LLR_W = tol_pkg::LLR_W;
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned DEPTH = tol_pkg::LOAD_FIFO_DEPTH;

  typedef struct packed {
    logic                        meas;
    logic [ROUND_W-1:0]          round;
    logic [QUBIT_W-1:0]          base;
    logic [NLANE-1:0][LLR_W-1:0] prior;
    logic [NLANE-1:0]            det;
    logic [NLANE-1:0]            lane;
  } load_beat_t;

  localparam int unsigned BEAT_T_W = $bits(load_beat_t);

  // ===========================================================================
  // Beat queue
  // ===========================================================================
  // The store issues reads only against free entries, so a push always finds
  // space and the FIFO never holds the load stages back.
  logic                      ready;
  logic       [BEAT_T_W-1:0] head_data;
  load_beat_t                beat_in;
  load_beat_t                beat_head;

  always_comb begin
    beat_in.meas  = i_meas;
    beat_in.round = i_round;
    beat_in.base  = i_base;
    beat_in.prior = i_prior;
    beat_in.det   = i_det;
    beat_in.lane  = i_lane;
  end

  tol_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_T_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(!i_run),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (beat_in),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (head_data),
      .o_level(o_level)
  );

  assign beat_head = load_beat_t'(head_data);
  assign o_meas    = beat_head.meas;
  assign o_round   = beat_head.round;
  assign o_base    = beat_head.base;
  assign o_det     = beat_head.det;
  assign o_lane    = beat_head.lane;
  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      o_prior[lane] = tol_pkg::llr_t'(beat_head.prior[lane]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_push_space;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> ready;
  endproperty
  property p_level_range;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) 32'(o_level) <= DEPTH;
  endproperty
  property p_ld_hold;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) o_valid && !i_ready |=> o_valid && $stable(
        head_data
    );
  endproperty
  a_push_space :
  assert property (p_push_space);
  a_level_range :
  assert property (p_level_range);
  a_ld_hold :
  assert property (p_ld_hold);
`endif

endmodule
