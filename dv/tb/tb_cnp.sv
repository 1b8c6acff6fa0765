// =============================================================================
// tb_cnp.sv : tol_cnp testbench, program-driven
// =============================================================================

module tb_cnp;

  parameter int unsigned NCP = tol_pkg::NCP;

  localparam int unsigned NLANE = 2 * NCP;
  localparam int unsigned RES_EDGES = tol_pkg::RES_EDGES;

  // ===========================================================================
  // Program format
  // ===========================================================================
  // One line per cycle, in cycle order:
  //   C flush subset_last replay pop info det {valid q hd mag lane}[NLANE]
  // with info, det and lane in hex and q signed decimal, then one line E.
  // replay marks a write-phase cycle of the result at the FIFO head and pop
  // its last cycle. With +eager=1 the head is popped whenever it is valid
  // and the replay and pop columns are ignored.
  //
  // Event log, stamped with the cycle of the program line:
  //   S cycle row_valid row_unsat info cand[NCP-1] .. cand[0]
  //   W cycle res_valid pop msg[0][0] .. msg[NCP-1][RES_EDGES-1]
  //   P cycle msg[0][0] .. msg[NCP-1][RES_EDGES-1]
  //   X cycle                                     (end of the program)

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                           clk;
  logic                                           rst_n;
  tol_pkg::dec_cfg_t                              cfg;
  logic                                           flush;
  logic                [NLANE-1:0]                cnp_valid;
  tol_pkg::msg_t       [NLANE-1:0]                cnp_q;
  logic                [NLANE-1:0]                cnp_hd;
  logic                [NLANE-1:0][          7:0] cnp_mag;
  tol_pkg::lane_req_t  [NLANE-1:0]                cnp_lane;
  tol_pkg::slot_info_t                            cnp_info;
  logic                                           cnp_subset_last;
  logic                [  NCP-1:0]                cnp_det;
  logic                [  NCP-1:0]                res_valid;
  tol_pkg::msg_t       [  NCP-1:0][RES_EDGES-1:0] res_msg;
  logic                                           res_pop;
  logic                                           program_pop;
  logic                                           program_replay;
  logic                [  NCP-1:0]                row_valid;
  logic                [  NCP-1:0]                row_unsat;
  tol_pkg::cand_t      [  NCP-1:0]                row_cand;
  tol_pkg::slot_info_t                            row_info;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_cnp #(
      .NCP(NCP)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_cfg            (cfg),
      .i_cnp_valid      (cnp_valid),
      .i_cnp_q          (cnp_q),
      .i_cnp_hd         (cnp_hd),
      .i_cnp_mag        (cnp_mag),
      .i_cnp_lane       (cnp_lane),
      .i_cnp_info       (cnp_info),
      .i_cnp_subset_last(cnp_subset_last),
      .i_cnp_det        (cnp_det),
      .o_res_valid      (res_valid),
      .o_res_msg        (res_msg),
      .i_res_pop        (res_pop),
      .o_row_valid      (row_valid),
      .o_row_unsat      (row_unsat),
      .o_row_cand       (row_cand),
      .o_row_info       (row_info)
  );

  // ===========================================================================
  // Files and configuration
  // ===========================================================================
  string             program_name;
  string             events_name;
  int                program_file;
  int                events_file;
  int unsigned       max_cycles;
  int unsigned       sum_product;
  logic        [4:0] alpha;
  int unsigned       eager;

  initial begin
    if (!$value$plusargs(
            "program=%s", program_name
        ) || !$value$plusargs(
            "events=%s", events_name
        )) begin
      $fatal(1, "tb_cnp: +program= and +events= are required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000;
    if (!$value$plusargs("sp=%d", sum_product)) sum_product = 0;
    if (!$value$plusargs("alpha=%d", alpha)) alpha = 12;
    if (!$value$plusargs("eager=%d", eager)) eager = 0;
    program_file = $fopen(program_name, "r");
    events_file  = $fopen(events_name, "w");
    if (program_file == 0 || events_file == 0) begin
      $fatal(1, "tb_cnp: cannot open the program or the events file");
    end
  end

  always_comb begin
    cfg             = '0;
    cfg.sum_product = (sum_product != 0);
    cfg.alpha       = alpha;
  end

  assign res_pop = (eager != 0) ? res_valid[0] : program_pop;

  // ===========================================================================
  // Reset
  // ===========================================================================
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Program driver and event log
  // ===========================================================================
  // cycle is the program line whose inputs the DUT sees in the current cycle.
  int   cycle;
  logic program_done;

  task automatic drive_idle();
    flush           <= 1'b0;
    cnp_valid       <= '0;
    cnp_subset_last <= 1'b0;
    program_replay  <= 1'b0;
    program_pop     <= 1'b0;
  endtask

  task automatic log_results(input string tag, input logic with_flags);
    $fwrite(events_file, "%s %0d", tag, cycle);
    if (with_flags) begin
      $fwrite(events_file, " %h %0d", res_valid, res_pop);
    end
    for (int k = 0; k < NCP; k++) begin
      tol_pkg::msg_t [RES_EDGES-1:0] row;
      row = res_msg[k];
      for (int e = 0; e < RES_EDGES; e++) begin
        tol_pkg::msg_t value;
        value = row[e];
        $fwrite(events_file, " %0d", int'(value));
      end
    end
    $fwrite(events_file, "\n");
  endtask

  always @(posedge clk) begin
    if (rst_n && cycle >= 0 && !program_done) begin
      if (row_valid != '0) begin
        $fwrite(events_file, "S %0d %h %h %h", cycle, row_valid, row_unsat, row_info);
        for (int k = NCP - 1; k >= 0; k--) begin
          $fwrite(events_file, " %h", row_cand[k]);
        end
        $fwrite(events_file, "\n");
      end
      if (eager != 0 && res_pop) begin
        log_results("P", 1'b0);
      end
      if (eager == 0 && program_replay) begin
        log_results("W", 1'b1);
      end
    end

    if (!rst_n) begin
      drive_idle();
      cnp_info     <= '0;
      cnp_det      <= '0;
      cycle        <= -1;
      program_done <= 1'b0;
    end else if (!program_done) begin
      string op;
      int    fields;
      // scan targets are wider than the fields they fill
      /* verilator lint_off UNUSEDSIGNAL */
      int    value_flush;
      int    value_last;
      int    value_replay;
      int    value_pop;
      int    value_valid;
      int    value_q;
      int    value_hd;
      int    value_mag;
      logic [63:0] value_info;
      logic [63:0] value_det;
      logic [63:0] value_lane;
      /* verilator lint_on UNUSEDSIGNAL */

      fields = $fscanf(program_file, " %s", op);
      if (fields != 1 || op == "E") begin
        $fwrite(events_file, "X %0d\n", cycle);
        $fclose(events_file);
        program_done <= 1'b1;
        drive_idle();
      end else begin
        fields = $fscanf(
            program_file,
            " %d %d %d %d %h %h",
            value_flush,
            value_last,
            value_replay,
            value_pop,
            value_info,
            value_det
        );
        if (op != "C" || fields != 6) begin
          $fatal(1, "tb_cnp: bad program line after cycle %0d", cycle);
        end
        flush           <= (value_flush != 0);
        cnp_subset_last <= (value_last != 0);
        program_replay  <= (value_replay != 0);
        program_pop     <= (value_pop != 0);
        cnp_info        <= tol_pkg::slot_info_t'(value_info);
        cnp_det         <= NCP'(value_det);
        for (int l = 0; l < NLANE; l++) begin
          fields = $fscanf(program_file, " %d %d %d %d %h", value_valid, value_q, value_hd,
                           value_mag, value_lane);
          if (fields != 5) begin
            $fatal(1, "tb_cnp: bad lane %0d after cycle %0d", l, cycle);
          end
          cnp_valid[l] <= (value_valid != 0);
          cnp_q[l]     <= tol_pkg::msg_t'(value_q);
          cnp_hd[l]    <= (value_hd != 0);
          cnp_mag[l]   <= 8'(value_mag);
          cnp_lane[l]  <= tol_pkg::lane_req_t'(value_lane);
        end
        cycle <= cycle + 1;
      end
    end
  end

  // ===========================================================================
  // Checks and watchdog
  // ===========================================================================
  // A write phase needs the result at the head in every replay cycle.
  always @(posedge clk) begin
    if (rst_n && !program_done && eager == 0 && program_replay && res_valid != '1) begin
      $fatal(1, "tb_cnp: no result at the FIFO head in write-phase cycle %0d", cycle);
    end
    if (rst_n && !program_done && res_valid != '0 && res_valid != '1) begin
      $fatal(1, "tb_cnp: processors disagree on the FIFO state in cycle %0d", cycle);
    end
    if (rst_n && cycle > int'(max_cycles)) begin
      $fatal(1, "tb_cnp: watchdog at cycle %0d", cycle);
    end
  end

  always @(posedge clk) begin
    if (program_done) begin
      $display("tb_cnp: program done after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
