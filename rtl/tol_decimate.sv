// =============================================================================
// tol_decimate.sv : least reliable variable of each iteration
// =============================================================================

module tol_decimate #(
    parameter int unsigned NCP = tol_pkg::NCP
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    input  logic                [            NCP-1:0] i_row_valid,
    input  logic                [            NCP-1:0] i_row_unsat,
    input  tol_pkg::cand_t      [            NCP-1:0] i_row_cand,
    // only the iteration and sweep fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::slot_info_t                       i_row_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      o_done,
    output logic                [tol_pkg::ITER_W-1:0] o_iter,
    output logic                                      o_found,
    output tol_pkg::cand_t                            o_cand
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // The minimum over the check processors is taken in three stages of at
  // most two compare levels each.
  localparam int unsigned ITER_W = tol_pkg::ITER_W;
  localparam int unsigned STAGE1 = (NCP >= 4) ? NCP / 4 : 1;
  localparam int unsigned STAGE2 = (STAGE1 >= 4) ? STAGE1 / 4 : 1;

  typedef struct packed {
    logic           valid;
    tol_pkg::cand_t cand;
  } entry_t;

  // smaller magnitude, then lower variable index
  function automatic entry_t pick(input entry_t a, input entry_t b);
    if (!b.valid) begin
      return a;
    end else if (!a.valid) begin
      return b;
    end else if ({b.cand.mag, b.cand.variable} < {a.cand.mag, a.cand.variable}) begin
      return b;
    end
    return a;
  endfunction

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((NCP & (NCP - 1)) != 0 || NCP > 64) begin : g_bad_ncp
    $fatal(1, "tol_decimate: NCP %0d must be a power of two up to 64", NCP);
  end

  // ===========================================================================
  // Stage 1: rows to quarters
  // ===========================================================================
  entry_t [STAGE1-1:0] s1_r;
  logic                row_any;
  logic                s1_valid_r;
  logic                s1_last_r;
  logic   [ITER_W-1:0] s1_iter_r;
  entry_t [STAGE1-1:0] s1;

  // rows of a sweep are not part of any iteration
  assign row_any = (i_row_valid != '0) && !i_row_info.sweep;

  always_comb begin
    for (int unsigned i = 0; i < STAGE1; i++) begin
      s1[i] = '0;
      for (int unsigned k = i * (NCP / STAGE1); k < (i + 1) * (NCP / STAGE1); k++) begin
        entry_t row;
        row.valid = i_row_valid[k] && i_row_unsat[k];
        row.cand  = i_row_cand[k];
        s1[i]     = pick(s1[i], row);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= row_any;
      s1_last_r  <= row_any && i_row_info.iter_last;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r      <= s1;
    s1_iter_r <= i_row_info.iter;
  end

  // ===========================================================================
  // Stage 2
  // ===========================================================================
  entry_t [STAGE2-1:0] s2_r;
  logic                s2_valid_r;
  logic                s2_last_r;
  logic   [ITER_W-1:0] s2_iter_r;
  entry_t [STAGE2-1:0] s2;

  always_comb begin
    for (int unsigned i = 0; i < STAGE2; i++) begin
      s2[i] = '0;
      for (int unsigned k = i * (STAGE1 / STAGE2); k < (i + 1) * (STAGE1 / STAGE2); k++) begin
        s2[i] = pick(s2[i], s1_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= 1'b0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r      <= s2;
    s2_iter_r <= s1_iter_r;
  end

  // ===========================================================================
  // Stage 3: running minimum of the iteration
  // ===========================================================================
  entry_t              s3;
  entry_t              best;
  entry_t              acc_r;
  logic                done_r;
  logic   [ITER_W-1:0] iter_r;
  entry_t              result_r;

  always_comb begin
    s3 = '0;
    for (int unsigned k = 0; k < STAGE2; k++) begin
      s3 = pick(s3, s2_r[k]);
    end
    best = pick(acc_r, s3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_r  <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= s2_valid_r && s2_last_r;
      if (s2_valid_r) begin
        acc_r <= s2_last_r ? '0 : best;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_last_r) begin
      result_r <= best;
      iter_r   <= s2_iter_r;
    end
  end

  assign o_done  = done_r;
  assign o_iter  = iter_r;
  assign o_found = result_r.valid;
  assign o_cand  = result_r.cand;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // every row of an iteration's last layer arrives in one cycle
  property p_last_rows_together;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((i_row_valid != '0) && i_row_info.iter_last) |=>
          !((i_row_valid != '0) && i_row_info.iter_last && (i_row_info.iter == $past(
        i_row_info.iter
    )));
  endproperty
  // a candidate exists exactly when some row of the iteration was unsatisfied
  logic seen_r;
  logic seen;
  logic flushed_r;

  assign seen = seen_r || (row_any && ((i_row_valid & i_row_unsat) != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seen_r    <= 1'b0;
      flushed_r <= 1'b1;
    end else begin
      flushed_r <= 1'b0;
      if (row_any && i_row_info.iter_last) begin
        seen_r <= 1'b0;
      end else begin
        seen_r <= seen;
      end
    end
  end

  property p_found_matches;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || flushed_r)
      (row_any && i_row_info.iter_last) |-> ##3 (o_done && (o_found == $past(
        seen, 3
    )));
  endproperty
  // no candidate and no result outlive a flush or a window start
  property p_flush_clears;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !acc_r.valid && !o_done;
  endproperty
  a_last_rows_together :
  assert property (p_last_rows_together);
  a_found_matches :
  assert property (p_found_matches);
  a_flush_clears :
  assert property (p_flush_clears);
`endif

endmodule
