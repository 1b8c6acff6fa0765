// =============================================================================
// tol_msgmem_port.sv : load and readout beats to bank operations
// =============================================================================

module tol_msgmem_port #(
    parameter int unsigned NLANE = tol_pkg::NLANE,
    parameter int unsigned NBANK = NLANE,
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned W_MAX = tol_pkg::W_MAX,
    parameter int unsigned TYPE  = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    // only the geometry fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::dec_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // load beats
    input  logic                                 i_ld_valid,
    output logic                                 o_ld_ready,
    input  logic                                 i_ld_meas,
    input  logic          [tol_pkg::ROUND_W-1:0] i_ld_round,
    input  logic          [tol_pkg::QUBIT_W-1:0] i_ld_base,
    input  tol_pkg::llr_t [           NLANE-1:0] i_ld_prior,
    input  logic          [           NLANE-1:0] i_ld_det,
    input  logic          [           NLANE-1:0] i_ld_lane,

    // readout requests
    input  logic                                       i_rd_req_valid,
    output logic                                       o_rd_req_ready,
    input  logic                                       i_rd_req_meas,
    input  logic                [tol_pkg::ROUND_W-1:0] i_rd_req_round,
    input  logic                [tol_pkg::QUBIT_W-1:0] i_rd_req_base,
    input  tol_pkg::state_src_e                        i_rd_source,

    // post-processing words, one variable each
    input  logic                i_post_rd_valid,
    output logic                o_post_rd_ready,
    input  tol_pkg::osd_var_t   i_post_rd_var,
    input  logic                i_post_wr_valid,
    output logic                o_post_wr_ready,
    input  tol_pkg::osd_var_t   i_post_wr_var,
    input  tol_pkg::post_word_t i_post_wr_word,

    // check map, one cycle latency
    output logic                                              o_cmap_rd_en,
    output logic [tol_pkg::CHECK_W-1:0]                       o_cmap_rd_word,
    input  logic [           NLANE-1:0][tol_pkg::GROUP_W-1:0] i_cmap_group,
    input  logic [           NLANE-1:0][  tol_pkg::POS_W-1:0] i_cmap_pos,

    // operations to the bank arbiter
    output logic                                   o_op_valid,
    input  logic                                   i_op_ready,
    output tol_msgmem_pkg::op_kind_e               o_op_kind,
    output tol_pkg::lane_req_t         [NLANE-1:0] o_op_lane,
    output tol_msgmem_pkg::load_data_t [NLANE-1:0] o_op_data,
    output tol_pkg::state_src_e                    o_op_source,
    output tol_pkg::post_word_t                    o_op_word,

    // readout words back from the banks
    input logic                            i_ret_valid,
    input logic                [NLANE-1:0] i_ret_grant,
    // the copies, best bit and prior are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::post_word_t [NLANE-1:0] i_ret_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input tol_pkg::state_src_e             i_ret_source,
    input logic                            i_ret_first,
    input logic                            i_ret_last,

    output logic             o_rd_bits_valid,
    output logic [NLANE-1:0] o_rd_bits
);

  localparam int unsigned LANE_BITS = $clog2(NLANE);
  localparam int unsigned BANK_BITS = $clog2(NBANK);
  localparam int unsigned DATA_WORDS = N_MAX * W_MAX / NBANK;
  localparam int unsigned MEAS_PITCH = (W_MAX + 1) / 2;
  localparam int unsigned OP_DEPTH = 2;
  localparam int unsigned LIN_W = tol_pkg::LIN_W + 1;
  localparam int unsigned ADR_W = tol_pkg::BANKADR_W;

  if ((N_MAX * W_MAX) % NBANK != 0) begin : g_words_check
    $error("tol_msgmem_port: N_MAX * W_MAX must be a multiple of NBANK");
  end

  typedef struct packed {
    logic                          valid;
    logic [tol_pkg::BANK_W-1:0]    bank;
    logic [tol_pkg::BANKADR_W-1:0] addr;
    tol_pkg::llr_t                 prior;
    logic                          det;
  } port_lane_t;

  typedef struct packed {
    tol_msgmem_pkg::op_kind_e kind;
    tol_pkg::state_src_e      source;
    tol_pkg::post_word_t      word;
    port_lane_t [NLANE-1:0]   lane;
  } op_t;

  if (OP_DEPTH * $bits(op_t) > 4096) begin : g_fifo_check
    $error("tol_msgmem_port: operation FIFO above 4,096 bits of flops");
  end

  // ===========================================================================
  // Stage A: accept a beat, start the check map read
  // ===========================================================================
  // Readout requests go first. A beat is accepted only when the operation
  // FIFO has room for it and for the beat in stage B, so stage B never stalls
  // and the check map answer is always used in the cycle it arrives. An entry
  // popped in this cycle counts as free. Two entries then keep one beat per
  // cycle, and the FIFO stays below the 4,096-bit limit for flop arrays. The
  // beat fields are selected by the request valid alone, so that the room
  // test drives only the enables. Post-processing words come last, writes
  // before reads, and use one lane of a beat.
  logic                     [$clog2(OP_DEPTH+1)-1:0] fifo_level;
  logic                                              fifo_pop;
  logic                                              room;
  logic                                              take_read;
  logic                                              take_load;
  logic                                              post_free;
  logic                                              take_post_wr;
  logic                                              take_post_rd;
  logic                                              take;
  // the row position is not needed, the check map gives it
  /* verilator lint_off UNUSEDSIGNAL */
  tol_pkg::osd_var_t                                 post_var;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     [         LANE_BITS-1:0] post_lane;
  logic                     [         LANE_BITS-1:0] b_post_lane_r;
  tol_pkg::post_word_t                               b_word_r;
  logic                                              b_valid_r;
  tol_msgmem_pkg::op_kind_e                          b_kind_r;
  logic                                              b_meas_r;
  logic                     [  tol_pkg::ROUND_W-1:0] b_round_r;
  logic                     [  tol_pkg::QUBIT_W-1:0] b_base_r;
  logic                     [             LIN_W-1:0] b_linear_r;
  tol_pkg::llr_t            [             NLANE-1:0] b_prior_r;
  logic                     [             NLANE-1:0] b_det_r;
  logic                     [             NLANE-1:0] b_lane_r;
  tol_pkg::state_src_e                               b_source_r;
  logic                                              meas;
  logic                     [  tol_pkg::ROUND_W-1:0] round;
  logic                     [  tol_pkg::QUBIT_W-1:0] base;

  assign fifo_pop        = o_op_valid && i_op_ready;
  assign room            = (32'(fifo_level) + 32'(b_valid_r)) < (OP_DEPTH + 32'(fifo_pop));
  assign o_rd_req_ready  = room;
  assign o_ld_ready      = room && !i_rd_req_valid;
  assign take_read       = room && i_rd_req_valid;
  assign take_load       = room && i_ld_valid && !i_rd_req_valid;
  assign post_free       = room && !i_rd_req_valid && !i_ld_valid;
  assign take_post_wr    = post_free && i_post_wr_valid;
  assign take_post_rd    = post_free && !i_post_wr_valid && i_post_rd_valid;
  assign take            = take_read || take_load || take_post_wr || take_post_rd;
  assign o_post_wr_ready = post_free;
  assign o_post_rd_ready = post_free && !i_post_wr_valid;

  // a measurement variable is lane j mod NLANE of the beat of its check
  assign post_var        = i_post_wr_valid ? i_post_wr_var : i_post_rd_var;
  assign post_lane       = post_var.meas ? LANE_BITS'(post_var.index) : '0;

  always_comb begin
    if (i_rd_req_valid) begin
      meas  = i_rd_req_meas;
      round = i_rd_req_round;
      base  = i_rd_req_base;
    end else if (i_ld_valid) begin
      meas  = i_ld_meas;
      round = i_ld_round;
      base  = i_ld_base;
    end else begin
      meas  = post_var.meas;
      round = post_var.round;
      base  = post_var.meas ? (post_var.index & ~tol_pkg::QUBIT_W'(NLANE - 1)) : post_var.index;
    end
  end

  assign o_cmap_rd_en   = take && meas;
  assign o_cmap_rd_word = tol_pkg::CHECK_W'(base >> LANE_BITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      if (i_rd_req_valid) begin
        b_kind_r <= tol_msgmem_pkg::KIND_READ;
      end else if (i_ld_valid) begin
        b_kind_r <= tol_msgmem_pkg::KIND_LOAD;
      end else if (i_post_wr_valid) begin
        b_kind_r <= tol_msgmem_pkg::KIND_POST_WRITE;
      end else begin
        b_kind_r <= tol_msgmem_pkg::KIND_POST_READ;
      end
      b_meas_r   <= meas;
      b_round_r  <= round;
      b_base_r   <= base;
      b_linear_r <= LIN_W'(round) * LIN_W'(i_cfg.n) + LIN_W'(base);
      b_prior_r  <= i_ld_prior;
      b_det_r    <= i_ld_det;
      b_lane_r   <= i_ld_lane;
      b_source_r <= i_rd_source;
      b_post_lane_r <= post_lane;
      b_word_r   <= i_post_wr_word;
    end
  end

  // ===========================================================================
  // Stage B: bank and word of every lane
  // ===========================================================================
  // Data beat: lane l is qubit base + l at linear index t N + base + l.
  // Measurement beat: lane l is check base + l at group g, position k from
  // the check map, bank 2k + (t mod 2).
  logic [tol_pkg::CHECK_W:0] count;
  op_t                       op;

  assign count = b_meas_r ? ((TYPE == 0) ? i_cfg.m_x : i_cfg.m_z)
                          : (tol_pkg::CHECK_W + 1)'(i_cfg.n);

  always_comb begin
    op.kind   = b_kind_r;
    op.source = b_source_r;
    op.word   = b_word_r;
    for (int unsigned l = 0; l < NLANE; l++) begin
      logic [LIN_W-1:0] linear;
      logic [ADR_W-1:0] group_word;
      linear = b_linear_r + LIN_W'(l);
      group_word = ADR_W'(DATA_WORDS) + ADR_W'(i_cmap_group[l]) * ADR_W'(MEAS_PITCH)
          + ADR_W'(b_round_r >> 1);
      if (b_meas_r) begin
        op.lane[l].bank = tol_pkg::BANK_W'({i_cmap_pos[l], b_round_r[0]});
        op.lane[l].addr = group_word;
      end else begin
        op.lane[l].bank = tol_pkg::BANK_W'(linear[BANK_BITS-1:0]);
        op.lane[l].addr = ADR_W'(linear >> BANK_BITS);
      end
      if (b_kind_r == tol_msgmem_pkg::KIND_LOAD) begin
        op.lane[l].valid = b_lane_r[l];
      end else if ((b_kind_r == tol_msgmem_pkg::KIND_POST_READ)
          || (b_kind_r == tol_msgmem_pkg::KIND_POST_WRITE)) begin
        op.lane[l].valid = (b_post_lane_r == LANE_BITS'(l));
      end else begin
        op.lane[l].valid = (32'(b_base_r) + l) < 32'(count);
      end
      op.lane[l].prior = b_prior_r[l];
      op.lane[l].det   = b_det_r[l];
    end
  end

  // ===========================================================================
  // Operation FIFO
  // ===========================================================================
  logic fifo_ready;
  op_t  head;

  tol_fifo #(
      .DEPTH(OP_DEPTH),
      .WIDTH($bits(op_t))
  ) u_ops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(b_valid_r),
      .o_ready(fifo_ready),
      .i_data (op),
      .o_valid(o_op_valid),
      .i_ready(i_op_ready),
      .o_data (head),
      .o_level(fifo_level)
  );

  always_comb begin
    o_op_kind   = head.kind;
    o_op_source = head.source;
    o_op_word   = head.word;
    for (int unsigned l = 0; l < NLANE; l++) begin
      o_op_lane[l].valid    = head.lane[l].valid;
      o_op_lane[l].bank     = head.lane[l].bank;
      o_op_lane[l].addr     = head.lane[l].addr;
      o_op_lane[l].variable = '0;
      o_op_data[l].prior    = head.lane[l].prior;
      o_op_data[l].det      = head.lane[l].det;
    end
  end

  // ===========================================================================
  // Readout answers, one per request in order
  // ===========================================================================
  logic [NLANE-1:0] bits_r;
  logic [NLANE-1:0] bits;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      logic value;
      unique case (i_ret_source)
        tol_pkg::SRC_PRIOR: value = i_ret_word[l].prior[tol_pkg::LLR_W-1];
        tol_pkg::SRC_COPY0: value = i_ret_word[l].copy0[tol_pkg::LLR_W-1];
        tol_pkg::SRC_COPY1: value = i_ret_word[l].copy1[tol_pkg::LLR_W-1];
        tol_pkg::SRC_BEST:  value = i_ret_word[l].best;
      endcase
      bits[l] = (i_ret_first ? 1'b0 : bits_r[l]) || (i_ret_grant[l] && value);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_rd_bits_valid <= 1'b0;
    end else begin
      o_rd_bits_valid <= i_ret_valid && i_ret_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      bits_r <= bits;
    end
    o_rd_bits <= bits;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) b_valid_r |-> fifo_ready;
  endproperty
  property p_cmap_aligned;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_cmap_rd_en |-> ((32'(base) % NLANE) == 0);
  endproperty
  property p_post_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (take_post_wr || take_post_rd) |-> (32'(post_var.round) < W_MAX)
          && (post_var.meas || (32'(post_var.index) < N_MAX));
  endproperty
  a_post_range :
  assert property (p_post_range);
  a_no_overflow :
  assert property (p_no_overflow);
  a_cmap_aligned :
  assert property (p_cmap_aligned);
`endif

endmodule
