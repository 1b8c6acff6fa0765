// =============================================================================
// tol_cnp_row.sv : one check processor, row capture to new messages
// =============================================================================

module tol_cnp_row #(
    parameter int unsigned EDGES          = tol_pkg::RES_EDGES,
    parameter int unsigned SLOT_W         = 3,
    parameter int unsigned STATUS_LATENCY = 5,
    parameter int unsigned MSG_LATENCY    = 18
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic       i_sum_product,
    input logic [4:0] i_alpha,

    // lanes 2k and 2k+1 of the engine
    input logic           [       1:0] i_valid,
    input tol_pkg::msg_t  [       1:0] i_q,
    input logic           [       1:0] i_hd,
    input tol_pkg::cand_t [       1:0] i_cand,
    input logic           [SLOT_W-1:0] i_slot,
    input logic                        i_meas,
    input logic                        i_det,
    input logic                        i_done,

    // row status, STATUS_LATENCY after i_done
    output logic           o_row_any,
    output logic           o_row_unsat,
    output tol_pkg::cand_t o_row_cand,

    // new messages by edge position, MSG_LATENCY after i_done
    output tol_pkg::msg_t [EDGES-1:0] o_msg
);

  localparam int unsigned CAPTURE_LATENCY = 1;
  localparam int unsigned LEVELS = $clog2(EDGES);
  localparam int unsigned SP_LATENCY = 2 * (EDGES - 2);
  localparam int unsigned VALUE_W = tol_pkg::MSG_W + 2;
  localparam int unsigned INDEX_W = $clog2(EDGES);
  localparam int unsigned PRODUCT_W = $bits(i_alpha) + 8;
  localparam int unsigned LOW_WAIT = SP_LATENCY - 1 - LEVELS;
  localparam logic [7:0] MAG_NONE = 8'hFF;

  // ===========================================================================
  // Tree layout
  // ===========================================================================
  // One pipelined tree picks the candidate and the two smallest |q| of the
  // row. Level 0 are the edges, level LEVELS the root, one register a level.
  function automatic int unsigned level_count(input int unsigned level);
    return (EDGES + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned level_base(input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned below = 1; below < level; below++) begin
      base += level_count(below);
    end
    return base;
  endfunction

  localparam int unsigned NODES = level_base(LEVELS + 1);

  typedef struct packed {
    logic               ok;
    tol_pkg::cand_t     cand;
    logic [7:0]         low;
    logic [7:0]         second;
    logic [INDEX_W-1:0] index;
  } node_t;

  localparam node_t NODE_NONE = '{
      ok: 1'b0,
      cand: '0,
      low: MAG_NONE,
      second: MAG_NONE,
      index: '0
  };

  function automatic node_t merge(input node_t left, input node_t right);
    node_t result;
    logic  right_first;

    // smallest mag, then lowest variable
    right_first = right.ok && (!left.ok || ({right.cand.mag, right.cand.variable}
                                          < {left.cand.mag, left.cand.variable}));
    result.ok = left.ok || right.ok;
    result.cand = right_first ? right.cand : left.cand;

    // two smallest |q|, counting repeats
    if (right.low < left.low) begin
      result.low    = right.low;
      result.second = (left.low < right.second) ? left.low : right.second;
      result.index  = right.index;
    end else begin
      result.low    = left.low;
      result.second = (right.low < left.second) ? right.low : left.second;
      result.index  = left.index;
    end
    return result;
  endfunction

  // ===========================================================================
  // Row capture
  // ===========================================================================
  // Lane p of slot s lands at position 2s+p. The row held so far and this
  // cycle's lanes are merged, and on i_done the merged row is taken.
  logic           [EDGES-1:0] write;
  logic           [EDGES-1:0] held_valid_r;
  tol_pkg::msg_t  [EDGES-1:0] held_q_r;
  tol_pkg::cand_t [EDGES-1:0] held_cand_r;
  logic                       held_parity_r;
  logic                       held_det_r;
  logic           [EDGES-1:0] row_valid;
  tol_pkg::msg_t  [EDGES-1:0] row_q;
  tol_pkg::cand_t [EDGES-1:0] row_cand;
  logic                       row_parity;
  logic                       row_det;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      write[e]     = i_valid[e%2] && (32'(i_slot) == e / 2);
      row_valid[e] = held_valid_r[e] || write[e];
      row_q[e]     = write[e] ? i_q[e%2] : held_q_r[e];
      row_cand[e]  = write[e] ? i_cand[e%2] : held_cand_r[e];
    end
    row_parity = held_parity_r ^ (^(i_valid & i_hd));
    row_det    = held_det_r || (i_det && i_meas && (i_valid != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_done) begin
      held_valid_r  <= '0;
      held_parity_r <= 1'b0;
      held_det_r    <= 1'b0;
    end else begin
      held_valid_r  <= row_valid;
      held_parity_r <= row_parity;
      held_det_r    <= row_det;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      if (write[e]) begin
        held_q_r[e]    <= i_q[e%2];
        held_cand_r[e] <= i_cand[e%2];
      end
    end
  end

  // ===========================================================================
  // Row snapshot
  // ===========================================================================
  logic           [EDGES-1:0] snap_valid_r;
  tol_pkg::msg_t  [EDGES-1:0] snap_q_r;
  tol_pkg::cand_t [EDGES-1:0] snap_cand_r;
  logic                       snap_unsat_r;
  logic                       snap_det_r;

  always_ff @(posedge i_clk) begin
    if (i_done) begin
      snap_valid_r <= row_valid;
      snap_q_r     <= row_q;
      snap_cand_r  <= row_cand;
      snap_unsat_r <= row_parity ^ row_det;
      snap_det_r   <= row_det;
    end
  end

  // ===========================================================================
  // Candidate and smallest magnitudes
  // ===========================================================================
  node_t [EDGES-1:0] leaf;
  node_t [NODES-1:0] node_r;
  node_t             root;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      logic [7:0] magnitude;
      magnitude      = unsigned'(snap_q_r[e] < 0 ? 8'(-snap_q_r[e]) : 8'(snap_q_r[e]));
      leaf[e].ok     = snap_valid_r[e];
      leaf[e].cand   = snap_cand_r[e];
      leaf[e].low    = snap_valid_r[e] ? magnitude : MAG_NONE;
      leaf[e].second = MAG_NONE;
      leaf[e].index  = INDEX_W'(e);
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned BASE = level_base(level);
    localparam int unsigned BELOW_BASE = level_base(level - 1);
    localparam int unsigned BELOW = level_count(level - 1);

    for (genvar i = 0; i < level_count(level); i++) begin : g_node
      node_t left;
      node_t right;

      if (level == 1) begin : g_from_leaf
        assign left = leaf[2*i];
        if (2 * i + 1 < BELOW) begin : g_pair
          assign right = leaf[2*i+1];
        end else begin : g_single
          assign right = NODE_NONE;
        end
      end else begin : g_from_node
        assign left = node_r[BELOW_BASE+2*i];
        if (2 * i + 1 < BELOW) begin : g_pair
          assign right = node_r[BELOW_BASE+2*i+1];
        end else begin : g_single
          assign right = NODE_NONE;
        end
      end

      always_ff @(posedge i_clk) begin
        node_r[BASE+i] <= merge(left, right);
      end
    end
  end

  assign root = node_r[NODES-1];

  // ===========================================================================
  // Row status
  // ===========================================================================
  logic status_unsat;

  tol_cnp_delay #(
      .WIDTH(1),
      .DEPTH(LEVELS)
  ) u_status_wait (
      .i_clk (i_clk),
      .i_data(snap_unsat_r),
      .o_data(status_unsat)
  );

  assign o_row_any   = root.ok;
  assign o_row_unsat = status_unsat;
  assign o_row_cand  = root.cand;

  // ===========================================================================
  // Sum-product network
  // ===========================================================================
  logic [EDGES-1:0]              sp_in_has;
  logic [EDGES-1:0][VALUE_W-1:0] sp_in_value;
  logic [EDGES-1:0]              sp_has;
  logic [EDGES-1:0][VALUE_W-1:0] sp_value;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      sp_in_has[e]   = snap_valid_r[e];
      sp_in_value[e] = {snap_q_r[e], 2'b00};
    end
  end

  tol_cnp_sp #(
      .EDGES  (EDGES),
      .VALUE_W(VALUE_W),
      .LATENCY(SP_LATENCY)
  ) u_sp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_has  (sp_in_has),
      .i_value(sp_in_value),
      .o_has  (sp_has),
      .o_value(sp_value)
  );

  // ===========================================================================
  // Min-sum products
  // ===========================================================================
  // Only the two products of ALPHA are formed. The position of the smallest
  // |q| takes the second one.
  logic [    EDGES-1:0] snap_negative;
  logic                 snap_flip;
  logic [          7:0] low_min;
  logic [          7:0] low_second;
  logic [  INDEX_W-1:0] low_index;
  logic [PRODUCT_W-1:0] product_low_r;
  logic [PRODUCT_W-1:0] product_second_r;
  logic [  INDEX_W-1:0] product_index_r;
  logic                 product_multi_r;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      snap_negative[e] = snap_q_r[e] < 0;
    end
    snap_flip = snap_det_r ^ (^(snap_valid_r & snap_negative));
  end

  tol_cnp_delay #(
      .WIDTH(16 + INDEX_W),
      .DEPTH(LOW_WAIT)
  ) u_low_wait (
      .i_clk (i_clk),
      .i_data({root.low, root.second, root.index}),
      .o_data({low_min, low_second, low_index})
  );

  always_ff @(posedge i_clk) begin
    product_low_r    <= PRODUCT_W'(i_alpha) * PRODUCT_W'(low_min);
    product_second_r <= PRODUCT_W'(i_alpha) * PRODUCT_W'(low_second);
    product_index_r  <= low_index;
    product_multi_r  <= (low_second != MAG_NONE);
  end

  // ===========================================================================
  // Edge signs to the output stage
  // ===========================================================================
  logic [EDGES-1:0] out_valid;
  logic [EDGES-1:0] out_negative;
  logic             out_flip;
  logic             out_det;

  tol_cnp_delay #(
      .WIDTH(2 * EDGES + 2),
      .DEPTH(SP_LATENCY)
  ) u_sign_wait (
      .i_clk (i_clk),
      .i_data({snap_valid_r, snap_negative, snap_flip, snap_det_r}),
      .o_data({out_valid, out_negative, out_flip, out_det})
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================
  tol_pkg::msg_t [EDGES-1:0] msg_nxt;
  tol_pkg::msg_t [EDGES-1:0] msg_r;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      logic signed   [VALUE_W:0] rounded;
      tol_pkg::msg_t             sp_msg;
      logic          [      7:0] ms_magnitude;
      tol_pkg::msg_t             ms_msg;

      // sum-product: negate on the detector, round to Q6.2
      rounded = out_det ? (VALUE_W + 1)'(2) - (VALUE_W + 1)'(signed'(sp_value[e]))
                        : (VALUE_W + 1)'(signed'(sp_value[e])) + (VALUE_W + 1)'(2);
      sp_msg = '0;
      if (sp_has[e]) begin
        sp_msg = tol_pkg::sat_msg(int'(rounded) >>> 2);
      end

      // min-sum: scaled magnitude and sign of the other edges
      ms_magnitude = (product_index_r == INDEX_W'(e)) ? 8'(product_second_r >> 4)
                                                      : 8'(product_low_r >> 4);
      if (!product_multi_r) begin
        ms_msg = '0;
      end else if (out_flip ^ out_negative[e]) begin
        ms_msg = tol_pkg::msg_t'(-ms_magnitude);
      end else begin
        ms_msg = tol_pkg::msg_t'(ms_magnitude);
      end

      if (!out_valid[e]) begin
        msg_nxt[e] = '0;
      end else if (i_sum_product) begin
        msg_nxt[e] = sp_msg;
      end else begin
        msg_nxt[e] = ms_msg;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    msg_r <= msg_nxt;
  end

  assign o_msg = msg_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (STATUS_LATENCY != CAPTURE_LATENCY + LEVELS
      || MSG_LATENCY != CAPTURE_LATENCY + SP_LATENCY + 1
      || SP_LATENCY < LEVELS + 1) begin : g_bad_latency
    $fatal(
        1,
        "tol_cnp_row: built for STATUS_LATENCY %0d and MSG_LATENCY %0d",
        CAPTURE_LATENCY + LEVELS,
        CAPTURE_LATENCY + SP_LATENCY + 1
    );
  end

`ifndef SYNTHESIS
  property p_position_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (write & held_valid_r) == '0;
  endproperty
  property p_slot_in_row;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_valid != '0) |-> (32'(i_slot) < EDGES / 2);
  endproperty
  property p_no_q_min;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_valid[0] && i_q[0] == -128) && !(i_valid[1] && i_q[1] == -128);
  endproperty
  a_position_once :
  assert property (p_position_once);
  a_slot_in_row :
  assert property (p_slot_in_row);
  a_no_q_min :
  assert property (p_no_q_min);
`endif

endmodule
