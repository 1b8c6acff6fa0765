// =============================================================================
// tol_graph_walk.sv : layer sequence walker of the sequencer
// =============================================================================

module tol_graph_walk #(
    parameter int unsigned LAYER_WORDS  = (tol_pkg::G_MAX * tol_pkg::W_MAX + 3) / 4,
    parameter int unsigned LAYER_WORD_W = (LAYER_WORDS > 1) ? $clog2(LAYER_WORDS) : 1,
    parameter int unsigned ENTRY_IDX_W  = $clog2(4 * LAYER_WORDS + 1)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_flush,
    input  logic                                              i_ready,
    input  logic [     ENTRY_IDX_W-1:0]                       i_entries,
    input  logic [tol_pkg::ROUND_W-1:0]                       i_length,
    input  logic [tol_pkg::QUBIT_W-1:0]                       i_n,
    input  logic [  tol_pkg::CHECK_W:0]                       i_m,
    output logic                                              o_layer_rd_en,
    output logic [    LAYER_WORD_W-1:0]                       o_layer_rd_word,
    input  logic [                 3:0][tol_pkg::ROUND_W-1:0] i_layer_round,
    input  logic [                 3:0][tol_pkg::GROUP_W-1:0] i_layer_group,
    output logic                                              o_valid,
    input  logic                                              i_pop,
    output logic                                              o_first,
    output logic                                              o_last,
    output logic [tol_pkg::GROUP_W-1:0]                       o_group,
    output logic [tol_pkg::ROUND_W-1:0]                       o_round,
    output logic [  tol_pkg::LIN_W-1:0]                       o_round_n,
    output logic [  tol_pkg::LIN_W-1:0]                       o_round_m
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned LIN_W = tol_pkg::LIN_W;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic               first;    // first layer of an iteration
    logic               last;     // last layer of an iteration
    logic [GROUP_W-1:0] group;
    logic [ROUND_W-1:0] round;
    logic [LIN_W-1:0]   round_n;
    logic [LIN_W-1:0]   round_m;
  } layer_t;

  localparam int unsigned LAYER_T_W = $bits(layer_t);

  // ===========================================================================
  // Walker
  // ===========================================================================
  // One sequence entry per cycle. Entries with a round at or beyond the
  // window length are dropped. A valid layer waits in the hold register
  // until the next valid one or the end of the sequence is seen, which
  // tells whether it is the last layer of the iteration.
  logic   [ ENTRY_IDX_W-1:0] walk_idx_r;
  logic                      walk_wrap_r;
  logic                      walk_read;
  logic                      w1_present_r;
  logic                      w1_end_r;
  logic   [             1:0] w1_sub_r;
  logic                      w2_present_r;
  logic                      w2_valid_r;
  logic                      w2_end_r;
  layer_t                    w2_layer_r;
  layer_t                    w1_layer;
  logic                      w1_valid;
  logic                      hold_valid_r;
  layer_t                    hold_r;
  logic                      end_pending_r;
  logic                      next_first_r;
  logic                      push;
  layer_t                    push_layer;
  logic                      fifo_ready;
  logic                      fifo_valid;
  logic                      fifo_pop;
  layer_t                    fifo_head;
  logic   [FIFO_LEVEL_W-1:0] fifo_level;
  logic   [             4:0] credit;

  // The last entry of the sequence can push twice, the layer held before it
  // and itself, so one place more is kept free.
  assign credit = 5'(fifo_level) + 5'(w1_present_r) + 5'(w2_present_r) + 5'(end_pending_r);
  assign walk_read = i_ready && !walk_wrap_r && (32'(credit) + 1 < FIFO_DEPTH) && (i_entries != '0);

  assign o_layer_rd_en = walk_read;
  assign o_layer_rd_word = LAYER_WORD_W'(walk_idx_r >> 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_idx_r   <= '0;
      walk_wrap_r  <= 1'b0;
      w1_present_r <= 1'b0;
    end else begin
      walk_wrap_r  <= 1'b0;
      w1_present_r <= walk_read;
      if (walk_read) begin
        if (walk_idx_r == i_entries - 1'b1) begin
          walk_idx_r  <= '0;
          walk_wrap_r <= 1'b1;
        end else begin
          walk_idx_r <= walk_idx_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      w1_sub_r <= walk_idx_r[1:0];
      w1_end_r <= (walk_idx_r == i_entries - 1'b1);
    end
  end

  always_comb begin
    w1_layer         = '0;
    w1_layer.group   = i_layer_group[w1_sub_r];
    w1_layer.round   = i_layer_round[w1_sub_r];
    w1_layer.round_n = LIN_W'(32'(w1_layer.round) * 32'(i_n));
    w1_layer.round_m = LIN_W'(32'(w1_layer.round) * 32'(i_m));
    w1_valid         = w1_layer.round < i_length;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      w2_present_r <= 1'b0;
      w2_valid_r   <= 1'b0;
      w2_end_r     <= 1'b0;
    end else begin
      w2_present_r <= w1_present_r;
      w2_valid_r   <= w1_present_r && w1_valid;
      w2_end_r     <= w1_present_r && w1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w2_layer_r <= w1_layer;
  end

  always_comb begin
    push       = 1'b0;
    push_layer = hold_r;
    if (end_pending_r) begin
      push            = hold_valid_r;
      push_layer.last = 1'b1;
    end else if (w2_valid_r && hold_valid_r) begin
      push            = 1'b1;
      push_layer.last = 1'b0;
    end
    push_layer.first = next_first_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r  <= 1'b0;
      end_pending_r <= 1'b0;
      next_first_r  <= 1'b1;
    end else begin
      end_pending_r <= w2_end_r;
      if (end_pending_r) begin
        hold_valid_r <= 1'b0;
      end else if (w2_valid_r) begin
        hold_valid_r <= 1'b1;
      end
      if (push) begin
        next_first_r <= push_layer.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w2_valid_r && !end_pending_r) begin
      hold_r <= w2_layer_r;
    end
  end

  tol_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(LAYER_T_W)
  ) u_layers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_layer),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      .o_level(fifo_level)
  );

  assign o_valid   = fifo_valid;
  assign fifo_pop  = i_pop;
  assign o_first   = fifo_head.first;
  assign o_last    = fifo_head.last;
  assign o_group   = fifo_head.group;
  assign o_round   = fifo_head.round;
  assign o_round_n = fifo_head.round_n;
  assign o_round_m = fifo_head.round_m;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) push |-> fifo_ready;
  endproperty
  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> fifo_valid;
  endproperty
  a_push_room :
  assert property (p_push_room);
  a_pop_valid :
  assert property (p_pop_valid);
`endif

endmodule
