// =============================================================================
// tol_graph_hazard.sv : layer dependency and read-end padding of the sequencer
// =============================================================================

module tol_graph_hazard #(
    parameter int unsigned G_MAX   = tol_pkg::G_MAX,
    parameter int unsigned HISTORY = 32,
    parameter int unsigned LEN_W   = 10
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic                        i_flush,
    input  logic                        i_slot_ready,
    input  logic                        i_out_valid,
    input  logic                        i_out_first,
    input  logic                        i_out_last,
    input  logic [tol_pkg::GROUP_W-1:0] i_out_group,
    input  logic [tol_pkg::ROUND_W-1:0] i_out_round,
    input  logic                        i_load_first,
    input  logic                        i_st_first,
    input  logic                        i_st_last,
    input  logic [tol_pkg::GROUP_W-1:0] i_st_group,
    input  logic [tol_pkg::ROUND_W-1:0] i_st_round,
    input  logic [           LEN_W-1:0] i_st_predicted,
    input  logic                        i_st_waits,
    input  logic [tol_pkg::GROUP_W-1:0] i_predict_group,
    output logic [           LEN_W-1:0] o_predicted,
    output logic                        o_layer_ok,
    output logic                        o_issuing,
    output logic                        o_in_flight,
    output logic [                31:0] o_dep_stalls
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned GROUP_W = tol_pkg::GROUP_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned REMAIN_W = 10;
  localparam int unsigned HIST_W = $clog2(HISTORY);
  localparam int unsigned GIDX_W = (G_MAX > 1) ? $clog2(G_MAX) : 1;
  localparam int unsigned RW_LATENCY = tol_pkg::RW_LATENCY;

  logic out_accept;
  logic il_valid_r;
  logic [LEN_W-1:0] predict_r[G_MAX];

  assign out_accept = i_out_valid && i_slot_ready;

  // ===========================================================================
  // Hazards
  // ===========================================================================
  // A layer's read phase runs from its first slot's acceptance to its last,
  // which is the one-cycle measurement slot. Its writes end RW_LATENCY plus
  // its read length after the read end. The first slot of a layer is held
  // until every dependent layer's writes have ended. Read ends are padded so
  // that write phases never overlap: the first slot waits as long as the
  // length last measured for the group predicts, and the measurement slot
  // waits for whatever is left when bank conflicts made the layer shorter.
  function automatic logic depends(
      input logic [GROUP_W-1:0] group_a, input logic [ROUND_W-1:0] round_a,
      input logic [GROUP_W-1:0] group_b, input logic [ROUND_W-1:0] round_b);
    return (round_a == round_b)
        || ((group_a == group_b) && ((round_a == round_b + 1'b1) || (round_a + 1'b1 == round_b)));
  endfunction

  logic [ GROUP_W-1:0] il_group_r;
  logic [ ROUND_W-1:0] il_round_r;
  logic [   LEN_W-1:0] il_count_r;
  logic [   LEN_W-1:0] pad_len_r;
  logic [   LEN_W-1:0] pad_since_r;
  logic [ GROUP_W-1:0] hist_group_r [HISTORY];
  logic [ ROUND_W-1:0] hist_round_r [HISTORY];
  logic [REMAIN_W-1:0] hist_remain_r[HISTORY];
  logic [  HIST_W-1:0] hist_ptr_r;
  logic                layer_end;
  logic [   LEN_W-1:0] layer_len;
  logic                dep_block;
  logic                pad_ok;
  logic                pad_first_ok;
  logic                pad_last_ok;
  logic [   LEN_W-1:0] held_r;
  logic                any_remain;
  logic [        31:0] stalls_r;

  assign layer_end = out_accept && i_out_last;
  assign layer_len = il_count_r + 1'b1;

  always_comb begin
    dep_block  = il_valid_r && depends(il_group_r, il_round_r, i_st_group, i_st_round);
    any_remain = 1'b0;
    for (int unsigned e = 0; e < HISTORY; e++) begin
      if ((hist_remain_r[e] > REMAIN_W'(1'b1)) && depends(
              hist_group_r[e], hist_round_r[e], i_st_group, i_st_round
          )) begin
        dep_block = 1'b1;
      end
      if (hist_remain_r[e] != '0) begin
        any_remain = 1'b1;
      end
    end
    if (layer_end) begin
      pad_first_ok = 32'(layer_len) <= 32'(i_st_predicted);
    end else begin
      pad_first_ok = (32'(pad_since_r) + 32'(i_st_predicted)) >= 32'(pad_len_r);
    end
    pad_last_ok = (32'(pad_since_r) + 1) >= 32'(pad_len_r);
    pad_ok      = i_st_first ? pad_first_ok : (!i_st_last || pad_last_ok);
  end

  assign o_layer_ok = pad_ok && !(i_st_first && dep_block);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      il_valid_r  <= 1'b0;
      pad_len_r   <= '0;
      pad_since_r <= '0;
    end else begin
      if (i_load_first) begin
        il_valid_r <= 1'b1;
      end else if (layer_end) begin
        il_valid_r <= 1'b0;
      end
      if (layer_end) begin
        pad_len_r   <= layer_len;
        pad_since_r <= LEN_W'(1);
      end else if (pad_since_r != '1) begin
        pad_since_r <= pad_since_r + 1'b1;
      end
    end
  end

  // Read length of each group without the cycles this layer lost to its
  // own padding or to a late slot, counted while the message memory was
  // ready and no slot was offered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      held_r <= '0;
      for (int unsigned g = 0; g < G_MAX; g++) begin
        predict_r[g] <= '0;
      end
    end else begin
      if (layer_end) begin
        held_r <= '0;
        if (32'(i_out_group) < G_MAX) begin
          predict_r[i_out_group[GIDX_W-1:0]] <= layer_len - held_r;
        end
      end else if (il_valid_r && !i_out_valid && i_slot_ready && (held_r != '1)) begin
        held_r <= held_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_first) begin
      il_group_r <= i_st_group;
      il_round_r <= i_st_round;
    end
    if (out_accept && i_out_first) begin
      il_count_r <= LEN_W'(1);
    end else if (il_count_r != '1) begin
      il_count_r <= il_count_r + 1'b1;
    end
  end

  // writes still in flight, kept across windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_ptr_r <= '0;
      for (int unsigned e = 0; e < HISTORY; e++) begin
        hist_remain_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < HISTORY; e++) begin
        if (hist_remain_r[e] != '0) begin
          hist_remain_r[e] <= hist_remain_r[e] - 1'b1;
        end
      end
      if (layer_end) begin
        hist_remain_r[hist_ptr_r] <= REMAIN_W'(RW_LATENCY) + layer_len;
        hist_ptr_r                <= (32'(hist_ptr_r) == HISTORY - 1) ? '0 : hist_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (layer_end) begin
      hist_group_r[hist_ptr_r] <= i_out_group;
      hist_round_r[hist_ptr_r] <= i_out_round;
    end
  end

  // dependency stall cycles of the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stalls_r <= '0;
    end else if (i_st_waits && pad_first_ok && dep_block && (stalls_r != '1)) begin
      stalls_r <= stalls_r + 1'b1;
    end
  end

  assign o_dep_stalls = stalls_r;
  assign o_issuing = il_valid_r;
  assign o_in_flight = any_remain;
  assign o_predicted = (32'(i_predict_group) < G_MAX) ? predict_r[i_predict_group[GIDX_W-1:0]] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_history_free;
    @(posedge i_clk) disable iff (!i_rst_n) layer_end |-> (hist_remain_r[hist_ptr_r] == '0);
  endproperty
  a_history_free :
  assert property (p_history_free);
`endif

endmodule
