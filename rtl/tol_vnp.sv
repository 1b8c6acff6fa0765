// =============================================================================
// tol_vnp.sv : variable lanes of the engine
// =============================================================================

module tol_vnp #(
    parameter int unsigned NCP         = tol_pkg::NCP,
    parameter int unsigned NLANE       = 2 * NCP,
    parameter int unsigned RES_EDGES   = tol_pkg::RES_EDGES,
    parameter int unsigned DELAY_DEPTH = tol_pkg::RW_LATENCY + 2 * tol_pkg::SLOTS_ROW_MAX
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    // only the schedule and damping fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::dec_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // read side, from tol_msgmem
    input logic                [NLANE-1:0] i_rd_valid,
    input tol_pkg::post_word_t [NLANE-1:0] i_rd_word,
    input tol_pkg::msg_t       [NLANE-1:0] i_rd_msg,
    input tol_pkg::lane_req_t  [NLANE-1:0] i_rd_lane,
    input tol_pkg::slot_info_t             i_rd_info,
    input logic                            i_rd_subset_last,

    // word whose best bit was set by the last restart fix
    input logic           i_keep_valid,
    // the magnitude and variable of the candidate are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::cand_t i_keep_cand,
    /* verilator lint_on UNUSEDSIGNAL */

    // to tol_cnp
    output logic                [NLANE-1:0]      o_cnp_valid,
    output tol_pkg::msg_t       [NLANE-1:0]      o_cnp_q,
    output logic                [NLANE-1:0]      o_cnp_hd,
    output logic                [NLANE-1:0][7:0] o_cnp_mag,
    output tol_pkg::lane_req_t  [NLANE-1:0]      o_cnp_lane,
    output tol_pkg::slot_info_t                  o_cnp_info,
    output logic                                 o_cnp_subset_last,
    output logic                [  NCP-1:0]      o_cnp_det,

    // result FIFO heads of tol_cnp
    input  logic          [NCP-1:0]                i_res_valid,
    input  tol_pkg::msg_t [NCP-1:0][RES_EDGES-1:0] i_res_msg,
    output logic                                   o_res_pop,

    // write replay, from tol_msgmem and tol_iterctl
    input logic                [NLANE-1:0] i_wr_replay,
    // only the slot, epoch and last-slot fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tol_pkg::slot_info_t             i_wr_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            i_wr_subset_last,
    input logic                            i_write_kill,

    // new words and messages
    output logic                [NLANE-1:0] o_wr_valid,
    output tol_pkg::post_word_t [NLANE-1:0] o_wr_word,
    output tol_pkg::msg_t       [NLANE-1:0] o_wr_msg,
    output logic                            o_wr_changed
);

  // ===========================================================================
  // Delay line entry
  // ===========================================================================
  // The entry keeps only what the new word needs. Copy E mod 2 is replaced by
  // the new posterior, so the old value of that copy is dropped.
  typedef struct packed {
    tol_pkg::llr_t prior;
    tol_pkg::llr_t other;  // copy (E-1) mod 2
    logic          det;
    logic          best;   // best bit of the new word
    tol_pkg::llr_t base;   // Q (layered) or the accumulator (flooding)
    tol_pkg::msg_t r_old;
    logic          hd;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned PTR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DELAY_DEPTH + 1);
  localparam int unsigned MAG_MAX = 255;

  function automatic tol_pkg::msg_t sat8(input logic signed [11:0] value);
    return tol_pkg::sat_msg(int'(value));
  endfunction

  function automatic tol_pkg::llr_t sat10(input logic signed [11:0] value);
    return tol_pkg::sat_llr(int'(value));
  endfunction

  // ===========================================================================
  // Read stage 0: posterior select and Q
  // ===========================================================================
  logic                [      1:0] rd_epoch;
  logic                [      1:0] rd_epoch_prev;
  logic                [NLANE-1:0] rd_valid_r;
  tol_pkg::llr_t       [NLANE-1:0] rd_l_r;
  tol_pkg::llr_t       [NLANE-1:0] rd_q_r;
  entry_t              [NLANE-1:0] rd_entry_r;
  tol_pkg::lane_req_t  [NLANE-1:0] rd_lane_r;
  logic                [NLANE-1:0] rd_det_r;
  tol_pkg::slot_info_t             rd_info_r;
  logic                            rd_subset_last_r;
  tol_pkg::llr_t       [NLANE-1:0] rd_l;
  tol_pkg::llr_t       [NLANE-1:0] rd_q;
  entry_t              [NLANE-1:0] rd_entry;

  assign rd_epoch      = i_rd_info.epoch;
  assign rd_epoch_prev = i_rd_info.epoch - 2'd1;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      tol_pkg::post_word_t word;
      tol_pkg::llr_t       copy_cur;
      tol_pkg::llr_t       copy_prev;
      tol_pkg::llr_t       acc;
      tol_pkg::msg_t       r_old;
      logic                at_cur;
      logic                at_prev;
      logic                best_sign;
      logic                best_copy;

      word      = i_rd_word[l];
      copy_cur  = rd_epoch[0] ? word.copy1 : word.copy0;
      copy_prev = rd_epoch[0] ? word.copy0 : word.copy1;
      at_cur    = (word.epoch == rd_epoch);
      at_prev   = (word.epoch == rd_epoch_prev);
      r_old     = i_rd_info.run_first ? tol_pkg::msg_t'(0) : i_rd_msg[l];

      // posterior and accumulator
      if (i_cfg.flooding) begin
        rd_l[l] = (!i_rd_info.run_first && (at_cur || at_prev)) ? copy_prev : word.prior;
      end else if (at_cur) begin
        rd_l[l] = copy_cur;
      end else if (at_prev) begin
        rd_l[l] = copy_prev;
      end else begin
        rd_l[l] = word.prior;
      end
      acc = at_cur ? copy_cur : word.prior;
      rd_q[l] = sat10(12'(signed'(rd_l[l])) - 12'(signed'(r_old)));

      // best state sign
      unique case (i_rd_info.best_src)
        tol_pkg::SRC_PRIOR: best_sign = word.prior[tol_pkg::LLR_W-1];
        tol_pkg::SRC_COPY0: best_sign = word.copy0[tol_pkg::LLR_W-1];
        tol_pkg::SRC_COPY1: best_sign = word.copy1[tol_pkg::LLR_W-1];
        tol_pkg::SRC_BEST:  best_sign = word.best;
      endcase

      best_copy = i_rd_info.copy_best && !(i_keep_valid && (i_rd_lane[l].bank == i_keep_cand.bank)
          && (i_rd_lane[l].addr == i_keep_cand.addr));

      rd_entry[l].prior = word.prior;
      rd_entry[l].other = copy_prev;
      rd_entry[l].det   = word.det;
      rd_entry[l].best  = (!at_cur && best_copy) ? best_sign : word.best;
      rd_entry[l].base  = i_cfg.flooding ? acc : rd_q[l];
      rd_entry[l].r_old = r_old;
      rd_entry[l].hd    = rd_l[l][tol_pkg::LLR_W-1];

      // A sweep sends the readout sign as the hard decision and stores it as
      // the best bit. The word's own copies and epoch are carried to the
      // write, the epoch in the unused R_old field, so that only the best
      // bit changes.
      if (i_rd_info.sweep) begin
        rd_entry[l].best  = best_sign;
        rd_entry[l].base  = copy_cur;
        rd_entry[l].r_old = tol_pkg::msg_t'(word.epoch);
        rd_entry[l].hd    = best_sign;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_valid_r       <= '0;
      rd_subset_last_r <= 1'b0;
    end else begin
      rd_valid_r       <= i_rd_valid;
      rd_subset_last_r <= i_rd_subset_last;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_l_r     <= rd_l;
    rd_q_r     <= rd_q;
    rd_entry_r <= rd_entry;
    rd_lane_r  <= i_rd_lane;
    rd_info_r  <= i_rd_info;
    for (int unsigned l = 0; l < NLANE; l++) begin
      rd_det_r[l] <= i_rd_word[l].det;
    end
  end

  // ===========================================================================
  // Read stage 1: q, hard decision and magnitude to tol_cnp
  // ===========================================================================
  logic [NLANE-1:0] cnp_valid_r;
  logic             cnp_subset_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cnp_valid_r       <= '0;
      cnp_subset_last_r <= 1'b0;
    end else begin
      cnp_valid_r       <= rd_valid_r;
      cnp_subset_last_r <= rd_subset_last_r;
    end
  end

  logic [NLANE-1:0][7:0] rd_mag;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      logic [tol_pkg::LLR_W-1:0] magnitude;
      magnitude = rd_l_r[l][tol_pkg::LLR_W-1] ? (~rd_l_r[l] + 1'b1) : rd_l_r[l];
      rd_mag[l] = (32'(magnitude) > MAG_MAX) ? 8'(MAG_MAX) : magnitude[7:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      o_cnp_q[l]  <= sat8(12'(signed'(rd_q_r[l])));
      o_cnp_hd[l] <= rd_entry_r[l].hd;
    end
    for (int unsigned k = 0; k < NCP; k++) begin
      o_cnp_det[k] <= rd_valid_r[2*k+1] && rd_info_r.meas && rd_det_r[2*k+1];
    end
    o_cnp_mag  <= rd_mag;
    o_cnp_lane <= rd_lane_r;
    o_cnp_info <= rd_info_r;
  end

  assign o_cnp_valid       = cnp_valid_r;
  assign o_cnp_subset_last = cnp_subset_last_r;

  // ===========================================================================
  // Delay line, one RAM word per slot
  // ===========================================================================
  // The lanes of a slot can arrive over several subsets, and the replay
  // brings them back in the same subsets. The lanes are gathered until the
  // slot's last subset, which writes the whole slot. The RAM is read every
  // cycle at the head the next cycle will show, and the replay of the slot's
  // last subset pops it.
  entry_t [NLANE-1:0] gather_r;
  entry_t [NLANE-1:0] slot_word;
  entry_t [NLANE-1:0] line_head;
  logic   [PTR_W-1:0] line_wr_ptr_r;
  logic   [PTR_W-1:0] line_rd_ptr_r;
  logic   [PTR_W-1:0] line_rd_ptr_nxt;
  logic               line_push;
  logic               line_pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == DELAY_DEPTH - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      slot_word[l] = rd_valid_r[l] ? rd_entry_r[l] : gather_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    gather_r <= slot_word;
  end

  assign line_push       = rd_subset_last_r;
  assign line_pop        = i_wr_subset_last;
  assign line_rd_ptr_nxt = line_pop ? next_ptr(line_rd_ptr_r) : line_rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_wr_ptr_r <= '0;
      line_rd_ptr_r <= '0;
    end else begin
      line_wr_ptr_r <= line_push ? next_ptr(line_wr_ptr_r) : line_wr_ptr_r;
      line_rd_ptr_r <= line_rd_ptr_nxt;
    end
  end

  tol_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(NLANE * ENTRY_W)
  ) u_line (
      .i_clk    (i_clk),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(line_rd_ptr_nxt),
      .o_rd_data(line_head),
      .i_wr_en  (line_push && i_rst_n),
      .i_wr_addr(line_wr_ptr_r),
      .i_wr_data(slot_word)
  );

  // ===========================================================================
  // Write stage 0: pop, pick R_new
  // ===========================================================================
  logic          [NLANE-1:0] wr_valid_r;
  entry_t        [NLANE-1:0] wr_entry_r;
  tol_pkg::msg_t [NLANE-1:0] wr_rnew_r;
  logic          [      1:0] wr_epoch_r;
  logic                      wr_sweep_r;
  tol_pkg::msg_t [NLANE-1:0] wr_rnew;

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      wr_rnew[l] = '0;
      for (int unsigned e = 0; e < RES_EDGES; e++) begin
        if (32'(i_wr_info.slot) * 2 + l % 2 == e) begin
          wr_rnew[l] = i_res_msg[l/2][e];
        end
      end
    end
  end

  // A killed replay still pops its delay line entries.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_valid_r <= '0;
    end else begin
      wr_valid_r <= i_write_kill ? '0 : i_wr_replay;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r <= line_head;
    wr_rnew_r  <= wr_rnew;
    wr_epoch_r <= i_wr_info.epoch;
    wr_sweep_r <= i_wr_info.sweep;
  end

  assign o_res_pop = i_wr_subset_last && i_wr_info.last_slot;

  // ===========================================================================
  // Write stage 1: damping, new posterior and word
  // ===========================================================================
  // R + ((8 - beta) (Rn - R) >>> 3) is computed as (beta R + (8 - beta) Rn)
  // >>> 3, which is the same integer because 8 R is a multiple of 8. This
  // keeps one add between the products and the shift. The weights are
  // registered here to take the port off the path through the products and
  // both saturations. BETA changes only at a swap, long before the next write.
  // A sweep zeroes both weights, so its new posterior is the old copy and
  // its damped messages are 0. Those messages are never read, because the
  // next iteration of the engine is the first of a run.
  logic          [      3:0] keep_r;
  logic          [      3:0] take_r;
  tol_pkg::msg_t [NLANE-1:0] wr_rd;
  tol_pkg::llr_t [NLANE-1:0] wr_lnew;
  logic          [NLANE-1:0] wr_changed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= '0;
      take_r <= 4'd8;
    end else begin
      keep_r <= i_wr_info.sweep ? 4'd0 : {1'b0, i_cfg.beta};
      take_r <= i_wr_info.sweep ? 4'd0 : 4'd8 - {1'b0, i_cfg.beta};
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      logic signed [11:0] mixed;
      mixed = 12'(signed'(wr_entry_r[l].r_old)) * signed'({1'b0, keep_r})
            + 12'(signed'(wr_rnew_r[l])) * signed'({1'b0, take_r});
      wr_rd[l] = sat8(mixed >>> 3);
      wr_lnew[l] = sat10(12'(signed'(wr_entry_r[l].base)) + 12'(signed'(wr_rd[l])));
      wr_changed[l] = wr_lnew[l][tol_pkg::LLR_W-1] != wr_entry_r[l].hd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_wr_valid   <= '0;
      o_wr_changed <= 1'b0;
    end else begin
      o_wr_valid   <= wr_valid_r;
      o_wr_changed <= !i_cfg.flooding && ((wr_valid_r & wr_changed) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      o_wr_word[l].det   <= wr_entry_r[l].det;
      o_wr_word[l].epoch <= wr_sweep_r ? wr_entry_r[l].r_old[tol_pkg::EPOCH_W-1:0] : wr_epoch_r;
      o_wr_word[l].best  <= wr_entry_r[l].best;
      o_wr_word[l].copy1 <= wr_epoch_r[0] ? wr_lnew[l] : wr_entry_r[l].other;
      o_wr_word[l].copy0 <= wr_epoch_r[0] ? wr_entry_r[l].other : wr_lnew[l];
      o_wr_word[l].prior <= wr_entry_r[l].prior;
    end
    o_wr_msg <= wr_rd;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // slots in the delay line, counted from the cycle the RAM can return them
  logic [LEVEL_W-1:0] line_level_r;
  logic               line_push_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_level_r     <= '0;
      line_push_late_r <= 1'b0;
    end else begin
      line_level_r     <= line_level_r + LEVEL_W'(line_push_late_r) - LEVEL_W'(line_pop);
      line_push_late_r <= line_push;
    end
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      line_push |-> (32'(line_level_r) + 32'(line_push_late_r) < DELAY_DEPTH);
  endproperty
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((i_wr_replay != '0) || line_pop) |-> (line_level_r != '0);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);

  for (genvar l = 0; l < NLANE; l++) begin : g_check
    property p_result_ready;
      @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_wr_replay[l] |-> i_res_valid[l/2];
    endproperty
    a_result_ready :
    assert property (p_result_ready);
  end

  property p_edge_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_wr_replay != '0) |-> (32'(i_wr_info.slot) * 2 + 1 < RES_EDGES);
  endproperty
  a_edge_in_range :
  assert property (p_edge_in_range);

  // a flush drops every lane in flight on both sides
  property p_flush_drops_reads;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> (o_cnp_valid == '0) ##1 (o_cnp_valid == '0);
  endproperty
  property p_flush_drops_writes;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> (o_wr_valid == '0) ##1 (o_wr_valid == '0);
  endproperty
  property p_weights_settled;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((wr_valid_r != '0) && !wr_sweep_r) |-> (keep_r == {1'b0, i_cfg.beta})
          && (32'(keep_r) + 32'(take_r) == 8);
  endproperty
  a_weights_settled :
  assert property (p_weights_settled);

  // a sweep writes back its copies unchanged
  property p_sweep_keeps_copies;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((wr_valid_r != '0) && wr_sweep_r) |-> (wr_rd == '0);
  endproperty
  a_sweep_keeps_copies :
  assert property (p_sweep_keeps_copies);

  a_flush_drops_reads :
  assert property (p_flush_drops_reads);
  a_flush_drops_writes :
  assert property (p_flush_drops_writes);
`endif

endmodule
