// =============================================================================
// tol_iterctl_measure.sv : row counts, decision changes and iteration lengths
// =============================================================================

module tol_iterctl_measure #(
    parameter int unsigned NCP          = tol_pkg::NCP,
    parameter int unsigned CHANGE_DELAY = 2
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    input  logic                                       i_start,
    // only the iteration cost is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::dec_cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_active_copy,
    input  logic                [tol_pkg::CYCLE_W-1:0] i_cycle,
    input  logic                                       i_new_run,
    input  logic                [ tol_pkg::ITER_W-1:0] i_last_begun,
    input  logic                                       i_iter_issued,
    input  logic                [                15:0] i_iter_cycles,
    input  logic                [             NCP-1:0] i_row_valid,
    input  logic                [             NCP-1:0] i_row_unsat,
    // only the iteration and sweep fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::slot_info_t                        i_row_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_wr_any,
    input  tol_pkg::slot_info_t                        i_wr_info,
    input  logic                                       i_wr_subset_last,
    output logic                                       o_count_done,
    output logic                [ tol_pkg::ITER_W-1:0] o_rows_iter,
    output logic                [                15:0] o_row_sum,
    output logic                                       o_change_any,
    output logic                                       o_change_done,
    output tol_pkg::slot_info_t                        o_change_info,
    output logic                [                15:0] o_iter_len,
    output logic                [                15:0] o_write_len
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ITER_W = tol_pkg::ITER_W;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PART = (NCP >= 8) ? 8 : NCP;
  localparam int unsigned PARTS = NCP / PART;
  localparam int unsigned PART_W = $clog2(PART + 1);

  // controller state under the names that tol_iterctl gives it
  logic              flush;
  logic              new_run;
  logic [ITER_W-1:0] last_begun_r;

  assign flush        = i_flush;
  assign new_run      = i_new_run;
  assign last_begun_r = i_last_begun;

  // ===========================================================================
  // Unsatisfied row count per iteration
  // ===========================================================================
  logic [  PARTS-1:0][PART_W-1:0] part_r;
  logic                           rows_any_r;
  logic                           rows_last_r;
  logic [ ITER_W-1:0]             rows_iter_r;
  logic [COUNT_W-1:0]             row_acc_r;
  logic [COUNT_W-1:0]             row_sum;
  logic                           count_done;

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PARTS; p++) begin
      logic [PART_W-1:0] ones;
      ones = '0;
      for (int unsigned k = p * PART; k < (p + 1) * PART; k++) begin
        if (i_row_valid[k] && i_row_unsat[k]) begin
          ones = ones + 1'b1;
        end
      end
      part_r[p] <= ones;
    end
    rows_iter_r <= i_row_info.iter;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rows_any_r  <= 1'b0;
      rows_last_r <= 1'b0;
    end else begin
      rows_any_r  <= (i_row_valid != '0) && !i_row_info.sweep;
      rows_last_r <= (i_row_valid != '0) && !i_row_info.sweep && i_row_info.iter_last;
    end
  end

  always_comb begin
    row_sum = row_acc_r;
    for (int unsigned p = 0; p < PARTS; p++) begin
      row_sum = row_sum + COUNT_W'(part_r[p]);
    end
  end

  assign count_done = rows_any_r && rows_last_r;

  // An iteration cut short by a restart never reaches its last layer, so the
  // count is also cleared when the next run starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || new_run) begin
      row_acc_r <= '0;
    end else if (rows_any_r) begin
      row_acc_r <= rows_last_r ? '0 : row_sum;
    end
  end

  // ===========================================================================
  // Hard decision changes per iteration
  // ===========================================================================
  // The replay cycle of msgmem is delayed to line up with the changed flag
  // of tol_vnp. The last replay of the last slot of the iteration's last
  // layer closes the iteration.
  logic                [CHANGE_DELAY-1:0] wr_any_r;
  logic                [CHANGE_DELAY-1:0] wr_last_r;
  tol_pkg::slot_info_t                    wr_info_r   [CHANGE_DELAY];
  logic                                   change_any;
  logic                                   change_done;
  tol_pkg::slot_info_t                    change_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_any_r  <= '0;
      wr_last_r <= '0;
    end else begin
      wr_any_r[0] <= i_wr_any && !i_wr_info.sweep;
      wr_last_r[0] <= i_wr_any && !i_wr_info.sweep && i_wr_subset_last && i_wr_info.last_slot
          && i_wr_info.iter_last;
      for (int unsigned d = 1; d < CHANGE_DELAY; d++) begin
        wr_any_r[d]  <= wr_any_r[d-1];
        wr_last_r[d] <= wr_last_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_info_r[0] <= i_wr_info;
    for (int unsigned d = 1; d < CHANGE_DELAY; d++) begin
      wr_info_r[d] <= wr_info_r[d-1];
    end
  end

  assign change_any  = wr_any_r[CHANGE_DELAY-1];
  assign change_done = wr_last_r[CHANGE_DELAY-1];
  assign change_info = wr_info_r[CHANGE_DELAY-1];

  // ===========================================================================
  // Iteration length
  // ===========================================================================
  logic [15:0] measured_r;
  logic [15:0] iter_len_r;
  logic [15:0] write_len_r;
  logic        copy_r;

  // longest iteration since the last swap, which flips the active copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measured_r <= '0;
      copy_r     <= 1'b0;
      iter_len_r <= '0;
    end else begin
      copy_r <= i_active_copy;
      if (copy_r != i_active_copy) begin
        measured_r <= '0;
      end else if (i_iter_issued && (i_iter_cycles > measured_r)) begin
        measured_r <= i_iter_cycles;
      end
      iter_len_r <= (measured_r > i_cfg.iter_cycles) ? measured_r : i_cfg.iter_cycles;
    end
  end

  // ===========================================================================
  // Write phase
  // ===========================================================================
  // Cycles from the acceptance of an iteration's last slot to its last
  // write, longest since the last swap. Iterations issue in order within a
  // run, so a count of issues names the iteration. Until one is measured,
  // the last layer is taken to be as long as the whole iteration.
  localparam int unsigned WRITE_UNMEASURED = tol_pkg::RW_LATENCY + CHANGE_DELAY + 2;

  logic [          ITER_W-1:0]                       issue_iter_r;
  logic [                 1:0]                       issue_valid_r;
  logic [                 1:0][          ITER_W-1:0] issue_tag_r;
  logic [                 1:0][tol_pkg::CYCLE_W-1:0] issue_cycle_r;
  logic                                              span_valid_r;
  logic [tol_pkg::CYCLE_W-1:0]                       span_r;
  logic [                15:0]                       write_measured_r;
  logic                                              write_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      issue_iter_r  <= '0;
      issue_valid_r <= '0;
    end else if (new_run) begin
      issue_iter_r  <= last_begun_r + ITER_W'(2'd2);
      issue_valid_r <= '0;
    end else if (i_iter_issued) begin
      issue_iter_r                   <= issue_iter_r + 1'b1;
      issue_valid_r[issue_iter_r[0]] <= 1'b1;
    end
  end

  // The issued flag follows the acceptance of the last slot by one cycle,
  // so the span starts one cycle before it. An iteration admitted at
  // D - TAIL - I then lands its last write by D - TAIL + P.
  always_ff @(posedge i_clk) begin
    if (i_iter_issued) begin
      issue_tag_r[issue_iter_r[0]]   <= issue_iter_r;
      issue_cycle_r[issue_iter_r[0]] <= i_cycle - 1'b1;
    end
  end

  assign write_hit = change_done && issue_valid_r[change_info.iter[0]]
      && (issue_tag_r[change_info.iter[0]] == change_info.iter);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= 1'b0;
    end else begin
      span_valid_r <= write_hit;
    end
    span_r <= i_cycle - issue_cycle_r[change_info.iter[0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_measured_r <= '0;
      write_len_r      <= '0;
    end else begin
      if (copy_r != i_active_copy) begin
        write_measured_r <= '0;
      end else if (span_valid_r && (span_r > tol_pkg::CYCLE_W'(write_measured_r))) begin
        write_measured_r <= (span_r[tol_pkg::CYCLE_W-1:16] != '0) ? '1 : span_r[15:0];
      end
      write_len_r <= (write_measured_r != '0) ? write_measured_r
          : iter_len_r + 16'(WRITE_UNMEASURED);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_count_done  = count_done;
  assign o_rows_iter   = rows_iter_r;
  assign o_row_sum     = row_sum;
  assign o_change_any  = change_any;
  assign o_change_done = change_done;
  assign o_change_info = change_info;
  assign o_iter_len    = iter_len_r;
  assign o_write_len   = write_len_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // a running count holds rows of the iteration now counted and no other
  logic [ITER_W-1:0] sva_acc_iter_r;

  always_ff @(posedge i_clk) begin
    if (rows_any_r) begin
      sva_acc_iter_r <= rows_iter_r;
    end
  end

  property p_count_one_iteration;
    @(posedge i_clk) disable iff (!i_rst_n || flush)
      (rows_any_r && (row_acc_r != '0)) |-> (rows_iter_r == sva_acc_iter_r);
  endproperty
  a_count_one_iteration :
  assert property (p_count_one_iteration);
`endif

endmodule
