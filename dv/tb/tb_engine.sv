// =============================================================================
// tb_engine.sv : tol_bp_engine testbench, program-driven
// =============================================================================

module tb_engine;

  parameter int unsigned TYPE = 0;
  parameter int unsigned NCP = tol_pkg::NCP;

  localparam int unsigned NLANE = 2 * NCP;

  // ===========================================================================
  // Program codes
  // ===========================================================================
  // program file, one operation a line, numbers decimal unless noted:
  //   C n m g w sp flooding alpha beta cap restarts osc iter tail step zero
  //   T sel index copy data(hex) strobe(hex)      table write
  //   Q sel index copy                            table read
  //   A copy                                      active copy
  //   L meas round base lanes(hex) dets(hex) prior[NLANE]
  //   S length deadline queue backlog             start, relative cycles
  //   R meas round base                           readout request
  //   X                                           release
  //   W cycles                                    idle
  //   K event count delay hold                    arm a flush of the next window
  //   Y                                           wait for the flush to end
  //   E                                           end
  // log file, one result a line:
  //   Q sel index copy data(hex)
  //   L write_len                                 write phase P, before D
  //   D start done iterations restarts converged limited stalls iter_len
  //   O satisfied corrected failed reason          after D, with +osd=1 only
  //   B meas round base bits(hex)
  //   F event count first last                    i_run low from first to last
  //   P kind cycle                                R restart, N restart refused,
  //                                               B iteration begins,
  //                                               A last slot accepted, I issued,
  //                                               W last write, X fix done,
  //                                               C begin refused,
  //                                               O post-processing starts,
  //                                               Z sweep write, S sweep done,
  //                                               G posterior read taken,
  //                                               H posterior read returned,
  //                                               V best-bit write taken,
  //                                               Y best-bit write issued,
  //                                               E OSD done
  // flush events, counted from the K line:
  //   0 load beat accepted      1 slot issued        2 replay cycle
  //   3 decimation result       4 restart fix        5 new run
  //   6 iteration begins

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                        clk;
  logic                                        rst_n;
  logic                                        run;
  logic              [   tol_pkg::CYCLE_W-1:0] cycle;
  tol_pkg::dec_cfg_t                           cfg;
  logic                                        active_copy;
  logic                                        tab_valid;
  tol_pkg::tab_req_t                           tab;
  logic                                        tab_ready;
  logic                                        tab_rvalid;
  logic              [tol_pkg::AXI_DATA_W-1:0] tab_rdata;
  logic                                        shadow_ok;
  logic              [                    9:0] shadow_slots;
  logic                                        ld_valid;
  logic                                        ld_ready;
  logic                                        ld_meas;
  logic              [   tol_pkg::ROUND_W-1:0] ld_round;
  logic              [   tol_pkg::QUBIT_W-1:0] ld_base;
  tol_pkg::llr_t     [              NLANE-1:0] ld_prior;
  logic              [              NLANE-1:0] ld_det;
  logic              [              NLANE-1:0] ld_lane;
  logic                                        idle;
  logic                                        start;
  logic              [   tol_pkg::ROUND_W-1:0] length;
  logic              [   tol_pkg::CYCLE_W-1:0] deadline;
  logic              [   tol_pkg::CYCLE_W-1:0] queue_limit;
  logic              [                    4:0] backlog;
  logic                                        done;
  logic                                        converged;
  logic                                        limited;
  logic              [    tol_pkg::ITER_W-1:0] iterations;
  logic              [ tol_pkg::RESTART_W-1:0] restarts;
  logic                                        rd_valid;
  logic                                        rd_ready;
  logic                                        rd_meas;
  logic              [   tol_pkg::ROUND_W-1:0] rd_round;
  logic              [   tol_pkg::QUBIT_W-1:0] rd_base;
  logic                                        bits_valid;
  logic              [              NLANE-1:0] bits;
  logic                                        release_engine;
  logic              [                   15:0] iter_len;
  tol_pkg::osd_result_t                        osd_result;
  logic                                        osd_enable;
  logic              [   tol_pkg::ROUND_W-1:0] commit;

  // Inputs change at the falling edge and a handshake is sampled one time
  // unit before the rising edge, so the testbench never races the design.
  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  task automatic settle();
    #1;
  endtask

  tol_bp_engine #(
      .TYPE(TYPE),
      .NCP (NCP)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run),
      .i_cycle         (cycle),
      .i_cfg           (cfg),
      .i_active_copy   (active_copy),
      .i_tab_valid     (tab_valid),
      .i_tab           (tab),
      .o_tab_ready     (tab_ready),
      .o_tab_rvalid    (tab_rvalid),
      .o_tab_rdata     (tab_rdata),
      .i_shadow_g      (cfg.g_x),
      .o_shadow_ok     (shadow_ok),
      .o_shadow_slots  (shadow_slots),
      .i_ld_valid      (ld_valid),
      .o_ld_ready      (ld_ready),
      .i_ld_meas       (ld_meas),
      .i_ld_round      (ld_round),
      .i_ld_base       (ld_base),
      .i_ld_prior      (ld_prior),
      .i_ld_det        (ld_det),
      .i_ld_lane       (ld_lane),
      .o_idle          (idle),
      .i_start         (start),
      .i_length        (length),
      .i_deadline      (deadline),
      .i_queue_limit   (queue_limit),
      .i_backlog       (backlog),
      .o_done          (done),
      .o_converged     (converged),
      .o_budget_limited(limited),
      .o_iterations    (iterations),
      .o_restarts      (restarts),
      .i_rd_valid      (rd_valid),
      .o_rd_ready      (rd_ready),
      .i_rd_meas       (rd_meas),
      .i_rd_round      (rd_round),
      .i_rd_base       (rd_base),
      .o_rd_valid      (bits_valid),
      .o_rd_bits       (bits),
      .i_release       (release_engine),
      .o_iter_len      (iter_len),
      .i_commit        (commit),
      .o_osd           (osd_result)
  );

  // ===========================================================================
  // Files and counters
  // ===========================================================================
  string       program_name;
  string       log_name;
  int          program_file;
  int          log_file;
  int unsigned max_cycles;
  int unsigned reads_sent;
  int unsigned reads_back;
  int unsigned tab_reads_back;

  initial begin
    if (!$value$plusargs("program=%s", program_name)) begin
      $fatal(1, "tb_engine: +program= is required");
    end
    if (!$value$plusargs("log=%s", log_name)) begin
      $fatal(1, "tb_engine: +log= is required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 20_000_000;
    end
    osd_enable = $test$plusargs("osd=1");
    program_file = $fopen(program_name, "r");
    log_file     = $fopen(log_name, "w");
    if (program_file == 0 || log_file == 0) begin
      $fatal(1, "tb_engine: cannot open %s or %s", program_name, log_name);
    end
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (rst_n && cycle > max_cycles) begin
      $fatal(1, "tb_engine: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_back     <= 0;
      tab_reads_back <= 0;
    end else begin
      if (bits_valid) begin
        $fwrite(log_file, "B %h\n", bits);
        reads_back <= reads_back + 1;
      end
      if (tab_rvalid) begin
        $fwrite(log_file, "V %016h\n", tab_rdata);
        tab_reads_back <= tab_reads_back + 1;
      end
    end
  end

  // restart timeline
  always @(posedge clk) begin
    if (rst_n && run) begin
      if (u_dut.u_iterctl.decide && u_dut.u_iterctl.dec_restart) begin
        $fwrite(log_file, "P R %0d\n", cycle);
      end
      if (u_dut.u_iterctl.decide && u_dut.u_iterctl.dec_refused) begin
        $fwrite(log_file, "P N %0d\n", cycle);
      end
      if (u_dut.iter_begin) begin
        $fwrite(log_file, "P B %0d\n", cycle);
      end
      if (u_dut.iter_issued) begin
        $fwrite(log_file, "P I %0d\n", cycle);
      end
      if (u_dut.u_graph.u_seq.iter_end_accept) begin
        $fwrite(log_file, "P A %0d\n", cycle);
      end
      if (u_dut.u_iterctl.change_done) begin
        $fwrite(log_file, "P W %0d\n", cycle);
      end
      if (u_dut.fix_done) begin
        $fwrite(log_file, "P X %0d\n", cycle);
      end
      if (u_dut.u_iterctl.budget_cancel) begin
        $fwrite(log_file, "P C %0d\n", cycle);
      end
      if (u_dut.u_iterctl.osd_go) begin
        $fwrite(log_file, "P O %0d\n", cycle);
      end
      if ((u_dut.wr_replay != '0) && u_dut.wr_info.sweep) begin
        $fwrite(log_file, "P Z %0d\n", cycle);
      end
      if (u_dut.sweep_done) begin
        $fwrite(log_file, "P S %0d\n", cycle);
      end
      if (u_dut.post_rd_valid && u_dut.post_rd_ready) begin
        $fwrite(log_file, "P G %0d\n", cycle);
      end
      if (u_dut.post_ret_valid) begin
        $fwrite(log_file, "P H %0d\n", cycle);
      end
      if (u_dut.post_wr_valid && u_dut.post_wr_ready) begin
        $fwrite(log_file, "P V %0d\n", cycle);
      end
      if (u_dut.u_msgmem.post_write) begin
        $fwrite(log_file, "P Y %0d\n", cycle);
      end
      if (u_dut.osd_done) begin
        $fwrite(log_file, "P E %0d\n", cycle);
      end
    end
  end

  // ===========================================================================
  // Flush control
  // ===========================================================================
  // An armed flush drops i_run in the cycle after the delay-th cycle that
  // follows the count-th event, and raises it again hold cycles later. The
  // window it hits is abandoned, so the driver skips its remaining loads and
  // start and logs no record for it.
  logic        flush_armed;
  logic        flush_fired;
  logic        flush_over;
  int unsigned flush_event;
  int unsigned flush_count;
  int unsigned flush_delay;
  int unsigned flush_hold;

  function automatic logic flush_event_seen(input int unsigned kind);
    case (kind)
      0:       return ld_valid && ld_ready;
      1:       return u_dut.slot_valid && u_dut.slot_ready;
      2:       return u_dut.wr_replay != '0;
      3:       return u_dut.cand_done;
      4:       return u_dut.fix_valid;
      5:       return u_dut.iter_flush;
      6:       return u_dut.iter_begin;
      default: return 1'b0;
    endcase
  endfunction

  initial begin : flusher
    int unsigned seen;
    int unsigned first;
    flush_armed = 1'b0;
    flush_fired = 1'b0;
    flush_over  = 1'b0;
    forever begin
      wait (flush_armed && !flush_over);
      seen = 0;
      while (seen < flush_count) begin
        @(negedge clk);
        settle();
        if (flush_event_seen(flush_event)) begin
          seen = seen + 1;
        end
      end
      repeat (flush_delay + 1) @(negedge clk);
      run         = 1'b0;
      flush_fired = 1'b1;
      first       = cycle;
      repeat (flush_hold) @(negedge clk);
      run = 1'b1;
      $fwrite(log_file, "F %0d %0d %0d %0d\n", flush_event, flush_count, first, cycle - 1);
      flush_over = 1'b1;
    end
  end

  task automatic do_flush_arm();
    void'($fscanf(program_file, "%d %d %d %d", flush_event, flush_count, flush_delay,
                  flush_hold));
    if (flush_armed) begin
      $fatal(1, "tb_engine: flush armed twice");
    end
    if (flush_count == 0 || flush_hold == 0) begin
      $fatal(1, "tb_engine: flush count and hold must be at least 1");
    end
    flush_fired = 1'b0;
    flush_over  = 1'b0;
    flush_armed = 1'b1;
  endtask

  task automatic do_flush_wait();
    if (!flush_armed) begin
      $fatal(1, "tb_engine: Y without K");
    end
    while (!flush_over) begin
      @(negedge clk);
    end
    flush_armed = 1'b0;
    flush_fired = 1'b0;
    flush_over  = 1'b0;
  endtask

  // ===========================================================================
  // Program driver
  // ===========================================================================
  task automatic do_config();
    int v[15];
    void'($fscanf(
        program_file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12],
        v[13],
        v[14]
    ));
    cfg              = '0;
    cfg.n            = tol_pkg::QUBIT_W'(v[0]);
    cfg.m_x          = (tol_pkg::CHECK_W + 1)'(v[1]);
    cfg.m_z          = (tol_pkg::CHECK_W + 1)'(v[1]);
    cfg.g_x          = tol_pkg::GROUP_W'(v[2]);
    cfg.g_z          = tol_pkg::GROUP_W'(v[2]);
    cfg.w            = tol_pkg::ROUND_W'(v[3]);
    cfg.c            = tol_pkg::ROUND_W'(v[3] / 2);
    cfg.sum_product  = v[4] != 0;
    cfg.flooding     = v[5] != 0;
    cfg.alpha        = 5'(v[6]);
    cfg.beta         = 3'(v[7]);
    cfg.iter_cap     = tol_pkg::ITER_W'(v[8]);
    cfg.restarts     = tol_pkg::RESTART_W'(v[9]);
    cfg.osc_window   = 4'(v[10]);
    cfg.iter_cycles  = 16'(v[11]);
    cfg.tail_cost    = 16'(v[12]);
    cfg.backlog_step = 16'(v[13]);
    cfg.zero_cost    = 16'(v[14]);
    cfg.osd          = osd_enable;
  endtask

  task automatic do_table(input logic write);
    int          sel;
    int          index;
    int          copy;
    logic [63:0] data;
    logic [ 7:0] strobe;
    data   = '0;
    strobe = '0;
    if (write) begin
      void'($fscanf(program_file, "%d %d %d %h %h", sel, index, copy, data, strobe));
    end else begin
      void'($fscanf(program_file, "%d %d %d", sel, index, copy));
    end
    tab_valid = 1'b1;
    tab.write = write;
    tab.copy  = copy[0];
    tab.typ   = TYPE[0];
    tab.sel   = tol_pkg::tab_sel_e'(sel);
    tab.index = tol_pkg::TAB_INDEX_W'(index);
    tab.wdata = data;
    tab.wstrb = strobe;
    settle();
    while (!tab_ready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    tab_valid = 1'b0;
    if (!write) begin
      $fwrite(log_file, "Q %0d %0d %0d\n", sel, index, copy);
      while (tab_reads_back == 0) begin
        @(negedge clk);
      end
      tab_reads_back = 0;
    end
  endtask

  task automatic do_load();
    int meas;
    int round;
    int base;
    logic [NLANE-1:0] lanes;
    logic [NLANE-1:0] dets;
    int prior;
    void'($fscanf(program_file, "%d %d %d %h %h", meas, round, base, lanes, dets));
    for (int l = 0; l < NLANE; l++) begin
      void'($fscanf(program_file, "%d", prior));
      ld_prior[l] = tol_pkg::llr_t'(prior);
    end
    if (flush_fired) begin
      return;
    end
    ld_valid = 1'b1;
    ld_meas  = meas[0];
    ld_round = tol_pkg::ROUND_W'(round);
    ld_base  = tol_pkg::QUBIT_W'(base);
    ld_lane  = lanes;
    ld_det   = dets;
    settle();
    while (!ld_ready && !flush_fired) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    ld_valid = 1'b0;
  endtask

  task automatic do_start();
    int rounds;
    int rel_deadline;
    int rel_queue;
    int rounds_behind;
    int unsigned start_cycle;
    void'($fscanf(program_file, "%d %d %d %d", rounds, rel_deadline, rel_queue, rounds_behind));
    if (flush_fired) begin
      return;
    end
    while (!idle && !flush_fired) begin
      @(negedge clk);
    end
    if (flush_fired) begin
      return;
    end
    start_cycle = cycle;
    start       = 1'b1;
    length      = tol_pkg::ROUND_W'(rounds);
    commit      = (tol_pkg::ROUND_W'(rounds) < cfg.w) ? tol_pkg::ROUND_W'(rounds) : cfg.c;
    deadline    = cycle + 32'(rel_deadline);
    queue_limit = cycle + 32'(rel_queue);
    backlog     = 5'(rounds_behind);
    @(negedge clk);
    start = 1'b0;
    while (!done && !flush_fired) begin
      @(negedge clk);
    end
    if (flush_armed) begin
      if (!flush_fired) begin
        $fatal(1, "tb_engine: window done at cycle %0d before its flush", cycle);
      end
      return;
    end
    $fwrite(log_file, "L %0d\n", u_dut.u_iterctl.write_len_r);
    $fwrite(log_file, "D %0d %0d %0d %0d %0d %0d %0d %0d\n", start_cycle, cycle, iterations,
            restarts, converged, limited, u_dut.dep_stalls, iter_len);
    if (osd_enable) begin
      $fwrite(log_file, "O %0d %0d %0d %0d\n", osd_result.satisfied, osd_result.corrected,
              osd_result.failed, osd_result.reason);
    end
  endtask

  task automatic do_read();
    int meas;
    int round;
    int base;
    void'($fscanf(program_file, "%d %d %d", meas, round, base));
    rd_valid   = 1'b1;
    rd_meas    = meas[0];
    rd_round   = tol_pkg::ROUND_W'(round);
    rd_base    = tol_pkg::QUBIT_W'(base);
    reads_sent = reads_sent + 1;
    settle();
    while (!rd_ready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  task automatic do_release();
    while (reads_back != reads_sent) begin
      @(negedge clk);
    end
    release_engine = 1'b1;
    @(negedge clk);
    release_engine = 1'b0;
  endtask

  initial begin : driver
    string op;
    int    count;
    int    value;

    rst_n          = 1'b0;
    run            = 1'b0;
    cfg            = '0;
    active_copy    = 1'b0;
    tab_valid      = 1'b0;
    tab            = '0;
    ld_valid       = 1'b0;
    ld_meas        = 1'b0;
    ld_round       = '0;
    ld_base        = '0;
    ld_prior       = '0;
    ld_det         = '0;
    ld_lane        = '0;
    start          = 1'b0;
    length         = '0;
    commit         = '0;
    deadline       = '0;
    queue_limit    = '0;
    backlog        = '0;
    rd_valid       = 1'b0;
    rd_meas        = 1'b0;
    rd_round       = '0;
    rd_base        = '0;
    release_engine = 1'b0;
    reads_sent     = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    forever begin
      count = $fscanf(program_file, "%s", op);
      if (count != 1) begin
        $fatal(1, "tb_engine: program ended without E");
      end
      case (op)
        "C":     do_config();
        "T":     do_table(1'b1);
        "Q":     do_table(1'b0);
        "A": begin
          void'($fscanf(program_file, "%d", value));
          active_copy = value[0];
          run         = 1'b1;
          @(negedge clk);
        end
        "L":     do_load();
        "S":     do_start();
        "R":     do_read();
        "X":     do_release();
        "W": begin
          void'($fscanf(program_file, "%d", value));
          repeat (value) @(negedge clk);
        end
        "K":     do_flush_arm();
        "Y":     do_flush_wait();
        "E": begin
          while (reads_back != reads_sent) begin
            @(negedge clk);
          end
          $fwrite(log_file, "END %0d\n", cycle);
          $fclose(log_file);
          $finish;
        end
        default: $fatal(1, "tb_engine: unknown operation %s", op);
      endcase
    end
  end

endmodule
