// =============================================================================
// tol_window_readout.sv : engine readout and commit word packing
// =============================================================================

module tol_window_readout #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE,
    parameter bit TYPE = 1'b0,
    localparam int unsigned CARRY_W = tol_pkg::carry_w(M_MAX, NLANE)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    input  logic                                         i_start,
    input  logic                  [tol_pkg::ROUND_W-1:0] i_commit,
    input  logic                  [tol_pkg::QUBIT_W-1:0] i_n,
    input  logic                  [  tol_pkg::CHECK_W:0] i_m,
    output logic                                         o_busy,
    output logic                                         o_rd_valid,
    input  logic                                         i_rd_ready,
    output logic                                         o_rd_meas,
    output logic                  [tol_pkg::ROUND_W-1:0] o_rd_round,
    output logic                  [tol_pkg::QUBIT_W-1:0] o_rd_base,
    input  logic                                         i_rd_valid,
    input  logic                  [           NLANE-1:0] i_rd_bits,
    output logic                                         o_word_valid,
    output tol_pkg::commit_word_t                        o_word,
    output logic                                         o_carry_valid,
    output logic                  [         CARRY_W-1:0] o_carry_index,
    output logic                  [           NLANE-1:0] o_carry_bits
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned QUBIT_W = tol_pkg::QUBIT_W;
  localparam int unsigned ROUND_W = tol_pkg::ROUND_W;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned LANE_SHIFT = $clog2(NLANE);
  localparam int unsigned CHUNKS = WORD_BITS / NLANE;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((NLANE & (NLANE - 1)) != 0 || NLANE > WORD_BITS || NLANE < 1) begin : g_bad_lanes
    $fatal(1, "tol_window_readout: NLANE %0d must be a power of two up to 64", NLANE);
  end

  // ===========================================================================
  // Walk over the committed rounds
  // ===========================================================================
  // Requests and answers run through the same walk: data rounds 0 .. C-1,
  // then the ancillas of round C-1. Answers arrive in request order, so the
  // answer side needs no tag.
  typedef struct packed {
    logic               active;
    logic               meas;
    logic [ROUND_W-1:0] round;
    logic [QUBIT_W-1:0] base;
  } walk_t;

  function automatic walk_t walk_start(input logic [ROUND_W-1:0] commit,
                                       input logic [QUBIT_W-1:0] qubits);
    walk_t walk;
    walk.active = (commit != '0) && (qubits != '0);
    walk.meas   = 1'b0;
    walk.round  = '0;
    walk.base   = '0;
    return walk;
  endfunction

  function automatic walk_t walk_step(input walk_t walk, input logic [ROUND_W-1:0] commit,
                                      input logic [QUBIT_W-1:0] qubits,
                                      input logic [QUBIT_W-1:0] checks);
    walk_t             next;
    logic  [QUBIT_W:0] base_next;
    base_next = {1'b0, walk.base} + (QUBIT_W + 1)'(NLANE);
    next      = walk;
    if (!walk.meas && (base_next < {1'b0, qubits})) begin
      next.base = base_next[QUBIT_W-1:0];
    end else if (!walk.meas && (walk.round != commit - 1'b1)) begin
      next.round = walk.round + 1'b1;
      next.base  = '0;
    end else if (!walk.meas) begin
      next.meas   = 1'b1;
      next.base   = '0;
      next.active = (checks != '0);
    end else if (base_next < {1'b0, checks}) begin
      next.base = base_next[QUBIT_W-1:0];
    end else begin
      next.active = 1'b0;
    end
    return next;
  endfunction

  logic  [ROUND_W-1:0] commit_r;
  logic  [QUBIT_W-1:0] m_count;
  walk_t               request_r;
  walk_t               answer_r;
  walk_t               request_nxt;
  walk_t               answer_nxt;
  logic                request_fire;

  assign m_count      = i_m;
  assign request_fire = o_rd_valid && i_rd_ready;

  always_comb begin
    request_nxt = request_r;
    answer_nxt  = answer_r;
    if (i_start) begin
      request_nxt = walk_start(i_commit, i_n);
      answer_nxt  = walk_start(i_commit, i_n);
    end else begin
      if (request_fire) begin
        request_nxt = walk_step(request_r, commit_r, i_n, m_count);
      end
      if (i_rd_valid) begin
        answer_nxt = walk_step(answer_r, commit_r, i_n, m_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      request_r <= '0;
      answer_r  <= '0;
    end else begin
      request_r <= request_nxt;
      answer_r  <= answer_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      commit_r <= i_commit;
    end
  end

  assign o_rd_valid = request_r.active;
  assign o_rd_meas  = request_r.meas;
  assign o_rd_round = request_r.round;
  assign o_rd_base  = request_r.base;

  // ===========================================================================
  // Answer masking
  // ===========================================================================
  logic [QUBIT_W-1:0] answer_count;
  logic [QUBIT_W-1:0] answer_left;
  logic [  NLANE-1:0] answer_lanes;
  logic [  NLANE-1:0] answer_bits;
  logic               answer_last;
  logic [CHUNK_W-1:0] answer_chunk;

  assign answer_count = answer_r.meas ? m_count : i_n;
  assign answer_left  = answer_count - answer_r.base;
  assign answer_last  = 32'(answer_left) <= NLANE;

  always_comb begin
    for (int unsigned lane = 0; lane < NLANE; lane++) begin
      answer_lanes[lane] = 32'(answer_left) > lane;
    end
  end

  assign answer_bits = i_rd_bits & answer_lanes;

  if (CHUNKS > 1) begin : g_chunk
    assign answer_chunk = answer_r.base[LANE_SHIFT+:CHUNK_W];
  end else begin : g_whole
    assign answer_chunk = '0;
  end

  // ===========================================================================
  // Word packing
  // ===========================================================================
  // Answers fill a 64-bit word chunk by chunk. The word leaves when it is full
  // or when the answer is the last one of its round.
  logic                  [WORD_BITS-1:0] pack_r;
  logic                  [WORD_BITS-1:0] pack_next;
  logic                                  word_full;
  logic                                  word_valid_r;
  tol_pkg::commit_word_t                 word_r;

  always_comb begin
    pack_next = pack_r;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      if (answer_chunk == CHUNK_W'(chunk)) begin
        pack_next[chunk*NLANE+:NLANE] = answer_bits;
      end
    end
  end

  assign word_full = (32'(answer_chunk) == CHUNKS - 1) || answer_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_start) begin
      pack_r <= '0;
    end else if (i_rd_valid) begin
      pack_r <= word_full ? '0 : pack_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_rd_valid && word_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid && word_full) begin
      word_r.typ   <= TYPE;
      word_r.meas  <= answer_r.meas;
      word_r.round <= answer_r.round;
      word_r.index <= 5'(answer_r.base >> 6);
      word_r.bits  <= pack_next;
    end
  end

  assign o_word_valid  = word_valid_r;
  assign o_word        = word_r;

  // ===========================================================================
  // Carry-in for the next window
  // ===========================================================================
  assign o_carry_valid = i_rd_valid && answer_r.meas;
  assign o_carry_index = CARRY_W'(answer_r.base >> LANE_SHIFT);
  assign o_carry_bits  = answer_bits;

  assign o_busy        = request_r.active || answer_r.active || word_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
        {o_rd_meas, o_rd_round, o_rd_base}
    );
  endproperty
  property p_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_rd_valid |-> answer_r.active;
  endproperty
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) i_start |-> !o_busy;
  endproperty
  property p_answers_trail;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run) answer_r.active || !request_r.active;
  endproperty
  property p_geometry;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_start |-> (32'(i_n) <= N_MAX) && (32'(i_m) <= M_MAX);
  endproperty
  a_rd_hold :
  assert property (p_rd_hold);
  a_geometry :
  assert property (p_geometry);
  a_answer_expected :
  assert property (p_answer_expected);
  a_start_idle :
  assert property (p_start_idle);
  a_answers_trail :
  assert property (p_answers_trail);
`endif

endmodule
