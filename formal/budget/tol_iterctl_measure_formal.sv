// =============================================================================
// tol_iterctl_measure_formal.sv : proof harness of the write phase measure
// =============================================================================

module tol_iterctl_measure_formal #(
    parameter int unsigned NCP = 2
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_start,
    input logic                                      i_flush,
    input logic                                      i_active_copy,
    input tol_pkg::dec_cfg_t                         i_cfg,
    input logic                                      i_new_run,
    input logic                [tol_pkg::ITER_W-1:0] i_last_begun,
    input logic                                      i_accept,
    input logic                [               15:0] i_iter_cycles,
    input logic                [            NCP-1:0] i_row_valid,
    input logic                [            NCP-1:0] i_row_unsat,
    input tol_pkg::slot_info_t                       i_row_info,
    input logic                                      i_wr_any,
    input tol_pkg::slot_info_t                       i_wr_info,
    input logic                                      i_wr_subset_last
);

  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned ITER_W = tol_pkg::ITER_W;
  localparam int unsigned CHANGE_DELAY = 2;
  localparam int unsigned LAND = CHANGE_DELAY + 3;

  // ===========================================================================
  // Cycle counter, reset and the issued flag
  // ===========================================================================
  // The counter starts anywhere and counts every cycle. The sequencer raises
  // the issued flag in the cycle after it accepts an iteration's last slot.
  logic               init_r = 1'b1;
  logic [CYCLE_W-1:0] cycle_r;
  logic               issued_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    cycle_r <= cycle_r + 1'b1;
    if (!i_rst_n || i_flush) begin
      issued_r <= 1'b0;
    end else begin
      issued_r <= i_accept;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                             count_done;
  logic                [ITER_W-1:0] rows_iter;
  logic                [      15:0] row_sum;
  logic                             change_any;
  logic                             change_done;
  tol_pkg::slot_info_t              change_info;
  logic                [      15:0] iter_len;
  logic                [      15:0] write_len;

  tol_iterctl_measure #(
      .NCP         (NCP),
      .CHANGE_DELAY(CHANGE_DELAY)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_start         (i_start),
      .i_cfg           (i_cfg),
      .i_active_copy   (i_active_copy),
      .i_cycle         (cycle_r),
      .i_new_run       (i_new_run),
      .i_last_begun    (i_last_begun),
      .i_iter_issued   (issued_r),
      .i_iter_cycles   (i_iter_cycles),
      .i_row_valid     (i_row_valid),
      .i_row_unsat     (i_row_unsat),
      .i_row_info      (i_row_info),
      .i_wr_any        (i_wr_any),
      .i_wr_info       (i_wr_info),
      .i_wr_subset_last(i_wr_subset_last),
      .o_count_done    (count_done),
      .o_rows_iter     (rows_iter),
      .o_row_sum       (row_sum),
      .o_change_any    (change_any),
      .o_change_done   (change_done),
      .o_change_info   (change_info),
      .o_iter_len      (iter_len),
      .o_write_len     (write_len)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // Iterations are named as tol_iterctl names them: in order from 0 after a
  // start, and from the last begun plus 2 after a new run. The reference
  // keeps the acceptance cycle of the last two issues and, at the last write
  // of an iteration it holds, the span from that acceptance. Every such span
  // since the last swap must be covered by the design's write phase from
  // LAND cycles after the write on.
  logic [      ITER_W-1:0]              ref_iter_r;
  logic [             1:0]              ref_valid_r;
  logic [             1:0][ ITER_W-1:0] ref_tag_r;
  logic [             1:0][CYCLE_W-1:0] ref_accept_r;
  logic [     CYCLE_W-1:0]              accept_cycle_r;
  logic [     CYCLE_W-1:0]              span;
  logic                                 last_write;
  logic                                 hit;
  logic [      ITER_W-1:0]              write_iter;
  logic [            15:0]              span_max_r;
  logic [        LAND-1:0][       15:0] span_max_ago_r;
  logic [          LAND:0]              copy_ago_r;
  logic                                 copy_steady;

  // last write of an iteration's last layer, as the design delays it
  logic [CHANGE_DELAY-1:0]              write_last_r;
  logic [CHANGE_DELAY-1:0][ ITER_W-1:0] write_iter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_last_r <= '0;
    end else begin
      write_last_r <= {
        write_last_r[CHANGE_DELAY-2:0],
        i_wr_any && !i_wr_info.sweep
          && i_wr_subset_last && i_wr_info.last_slot && i_wr_info.iter_last
      };
    end
    write_iter_r <= {write_iter_r[CHANGE_DELAY-2:0], i_wr_info.iter};
  end

  assign last_write = write_last_r[CHANGE_DELAY-1];
  assign write_iter = write_iter_r[CHANGE_DELAY-1];
  assign hit = last_write && ref_valid_r[write_iter[0]] && (ref_tag_r[write_iter[0]] == write_iter);
  assign span = cycle_r - ref_accept_r[write_iter[0]];

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      accept_cycle_r <= cycle_r;
    end
    if (!i_rst_n || i_start) begin
      ref_iter_r  <= '0;
      ref_valid_r <= '0;
    end else if (i_new_run) begin
      ref_iter_r  <= i_last_begun + ITER_W'(2'd2);
      ref_valid_r <= '0;
    end else if (issued_r) begin
      ref_iter_r                 <= ref_iter_r + 1'b1;
      ref_valid_r[ref_iter_r[0]] <= 1'b1;
    end
    if (issued_r) begin
      ref_tag_r[ref_iter_r[0]]    <= ref_iter_r;
      ref_accept_r[ref_iter_r[0]] <= accept_cycle_r;
    end
  end

  // longest span since the last swap, saturated to 16 bits
  always_ff @(posedge i_clk) begin
    copy_ago_r <= {copy_ago_r[LAND-1:0], i_active_copy};
    if (!i_rst_n || (copy_ago_r[0] != i_active_copy)) begin
      span_max_r <= '0;
    end else if (hit && (span > CYCLE_W'(span_max_r))) begin
      span_max_r <= (span[CYCLE_W-1:16] != '0) ? '1 : span[15:0];
    end
    span_max_ago_r <= {span_max_ago_r[LAND-2:0], span_max_r};
  end

  assign copy_steady = (copy_ago_r == {(LAND + 1) {i_active_copy}});

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [LAND:0] reset_ago_r;

  always_ff @(posedge i_clk) begin
    reset_ago_r <= {reset_ago_r[LAND-1:0], i_rst_n};
  end

  always_comb begin
    if (!init_r && i_rst_n && (reset_ago_r == '1) && copy_steady) begin
      // every measured span is covered by the write phase, so an iteration
      // that accepts its last slot in cycle e writes last by e + P
      a_write_phase : assert (write_len >= span_max_ago_r[LAND-1]);
    end
  end

  // Strengthening for the induction: the design holds the reference's
  // iteration names and acceptance cycles, and its running maximum covers
  // the reference's two cycles later.
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_issue_iter : assert (u_dut.issue_iter_r == ref_iter_r);
      a_issue_valid : assert (u_dut.issue_valid_r == ref_valid_r);
      if (ref_valid_r[0]) begin
        a_issue_tag0 : assert (u_dut.issue_tag_r[0] == ref_tag_r[0]);
        a_issue_cycle0 : assert (u_dut.issue_cycle_r[0] == ref_accept_r[0]);
      end
      if (ref_valid_r[1]) begin
        a_issue_tag1 : assert (u_dut.issue_tag_r[1] == ref_tag_r[1]);
        a_issue_cycle1 : assert (u_dut.issue_cycle_r[1] == ref_accept_r[1]);
      end
      if ((reset_ago_r == '1) && copy_steady) begin
        a_measured : assert (u_dut.write_measured_r >= span_max_ago_r[1]);
      end
    end
  end

endmodule
