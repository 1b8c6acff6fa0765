// =============================================================================
// tb_window.sv : tol_window testbench, file-driven with engine models
// =============================================================================

module tb_window #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned W_MAX = tol_pkg::W_MAX,
    parameter int unsigned NLANE = tol_pkg::NLANE
);

  // ===========================================================================
  // Stimulus codes
  // ===========================================================================
  // One operation a line, 15 numbers:
  //   0 kind typ slot beat tag stamp llr0 .. llr7  item, one cycle
  //   1 count ..                                idle cycles
  //   2 count ..                                wait until o_busy has been low
  //                                             for count cycles
  //   3 level ..                                set i_run
  //   4 ..                                      request a swap, wait for done
  //   5 ..                                      end
  //   6 event count ..                          wait until event has been seen
  //                                             count times in this stream
  // Events: 0 load beat (either type), 1 start, 2 header, 3 readout word,
  // 4 release, 5 drain done.
  localparam int OP_ITEM = 0;
  localparam int OP_IDLE = 1;
  localparam int OP_QUIET = 2;
  localparam int OP_RUN = 3;
  localparam int OP_SWAP = 4;
  localparam int OP_END = 5;
  localparam int OP_WAIT = 6;
  localparam int EVENTS = 6;
  localparam int FIELDS = 15;
  localparam int LATENCY = 3;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                           clk;
  logic                                           rst_n;
  logic                                           item_valid;
  tol_pkg::llr_item_t                             item;
  logic                                           run;
  tol_pkg::dec_cfg_t                              cfg;
  logic                  [           CYCLE_W-1:0] cycle;
  logic                  [    tol_pkg::SEQ_W-1:0] ring_head;
  logic                  [                   4:0] ring_level;
  logic                  [                   4:0] backlog;
  logic                                           busy;
  logic                                           drain_pending;
  logic                                           drain_done;
  logic                                           swap_pending;
  logic                                           swap_grant;
  logic                                           swap_done;
  logic                                           ld_valid      [2];
  logic                                           ld_ready      [2];
  logic                                           ld_meas       [2];
  logic                  [  tol_pkg::ROUND_W-1:0] ld_round      [2];
  logic                  [  tol_pkg::QUBIT_W-1:0] ld_base       [2];
  tol_pkg::llr_t         [             NLANE-1:0] ld_prior      [2];
  logic                  [             NLANE-1:0] ld_det        [2];
  logic                  [             NLANE-1:0] ld_lane       [2];
  logic                                           start;
  logic                  [  tol_pkg::ROUND_W-1:0] length;
  logic                  [           CYCLE_W-1:0] deadline;
  logic                  [           CYCLE_W-1:0] queue_limit;
  logic                                           done          [2];
  logic                                           converged     [2];
  logic                                           budget_limited[2];
  logic                  [   tol_pkg::ITER_W-1:0] iterations    [2];
  logic                  [tol_pkg::RESTART_W-1:0] restarts      [2];
  tol_pkg::osd_result_t                           osd           [2];
  logic                  [  tol_pkg::ROUND_W-1:0] commit;
  logic                                           rd_valid      [2];
  logic                                           rd_ready      [2];
  logic                                           rd_meas       [2];
  logic                  [  tol_pkg::ROUND_W-1:0] rd_round      [2];
  logic                  [  tol_pkg::QUBIT_W-1:0] rd_base       [2];
  logic                                           answer_valid  [2];
  logic                  [             NLANE-1:0] answer_bits   [2];
  logic                                           release_pulse;
  logic                                           record_done;
  logic                  [                  15:0] release_history;
  logic                                           hdr_valid;
  logic                                           hdr_ready;
  tol_pkg::commit_hdr_t                           hdr;
  logic                                           word_valid;
  tol_pkg::commit_word_t                          word;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_window #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX),
      .W_MAX(W_MAX),
      .NLANE(NLANE)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_item_valid      (item_valid),
      .i_item            (item),
      .i_run             (run),
      .i_cfg             (cfg),
      .i_staged_cfg      ('0),
      .i_cycle           (cycle),
      .o_ring_head       (ring_head),
      .o_ring_level      (ring_level),
      .o_backlog         (backlog),
      .o_busy            (busy),
      .o_drain_pending   (drain_pending),
      .o_drain_done      (drain_done),
      .i_record_done     (record_done),
      .i_swap_pending    (swap_pending),
      .o_swap_grant      (swap_grant),
      .i_swap_done       (swap_done),
      .o_ldx_valid       (ld_valid[0]),
      .i_ldx_ready       (ld_ready[0]),
      .o_ldx_meas        (ld_meas[0]),
      .o_ldx_round       (ld_round[0]),
      .o_ldx_base        (ld_base[0]),
      .o_ldx_prior       (ld_prior[0]),
      .o_ldx_det         (ld_det[0]),
      .o_ldx_lane        (ld_lane[0]),
      .o_ldz_valid       (ld_valid[1]),
      .i_ldz_ready       (ld_ready[1]),
      .o_ldz_meas        (ld_meas[1]),
      .o_ldz_round       (ld_round[1]),
      .o_ldz_base        (ld_base[1]),
      .o_ldz_prior       (ld_prior[1]),
      .o_ldz_det         (ld_det[1]),
      .o_ldz_lane        (ld_lane[1]),
      .o_start           (start),
      .o_length          (length),
      .o_commit          (commit),
      .o_deadline        (deadline),
      .o_queue_limit     (queue_limit),
      .i_done_x          (done[0]),
      .i_done_z          (done[1]),
      .i_converged_x     (converged[0]),
      .i_converged_z     (converged[1]),
      .i_budget_limited_x(budget_limited[0]),
      .i_budget_limited_z(budget_limited[1]),
      .i_iterations_x    (iterations[0]),
      .i_iterations_z    (iterations[1]),
      .i_restarts_x      (restarts[0]),
      .i_restarts_z      (restarts[1]),
      .i_osd_x           (osd[0]),
      .i_osd_z           (osd[1]),
      .o_rdx_valid       (rd_valid[0]),
      .i_rdx_ready       (rd_ready[0]),
      .o_rdx_meas        (rd_meas[0]),
      .o_rdx_round       (rd_round[0]),
      .o_rdx_base        (rd_base[0]),
      .i_rdx_valid       (answer_valid[0]),
      .i_rdx_bits        (answer_bits[0]),
      .o_rdz_valid       (rd_valid[1]),
      .i_rdz_ready       (rd_ready[1]),
      .o_rdz_meas        (rd_meas[1]),
      .o_rdz_round       (rd_round[1]),
      .o_rdz_base        (rd_base[1]),
      .i_rdz_valid       (answer_valid[1]),
      .i_rdz_bits        (answer_bits[1]),
      .o_release         (release_pulse),
      .o_hdr_valid       (hdr_valid),
      .i_hdr_ready       (hdr_ready),
      .o_hdr             (hdr),
      .o_word_valid      (word_valid),
      .o_word            (word)
  );

  // ===========================================================================
  // Plusargs and log
  // ===========================================================================
  int unsigned ld_ready_pct;
  int unsigned rd_ready_pct;
  int unsigned hdr_ready_pct;
  int unsigned decode_min;
  int unsigned decode_max;
  int          log_fd;
  int          stim_fd;
  string       stim_name;
  string       log_name;
  int unsigned value;

  initial begin
    if (!$value$plusargs("STIM=%s", stim_name)) stim_name = "stim.txt";
    if (!$value$plusargs("LOG=%s", log_name)) log_name = "log.txt";
    if (!$value$plusargs("LD_READY=%d", ld_ready_pct)) ld_ready_pct = 100;
    if (!$value$plusargs("RD_READY=%d", rd_ready_pct)) rd_ready_pct = 100;
    if (!$value$plusargs("HDR_READY=%d", hdr_ready_pct)) hdr_ready_pct = 100;
    if (!$value$plusargs("DECODE_MIN=%d", decode_min)) decode_min = 10;
    if (!$value$plusargs("DECODE_MAX=%d", decode_max)) decode_max = 10;
    cfg = '0;
    if ($value$plusargs("N=%d", value)) cfg.n = tol_pkg::QUBIT_W'(value);
    if ($value$plusargs("MX=%d", value)) cfg.m_x = (tol_pkg::CHECK_W + 1)'(value);
    if ($value$plusargs("MZ=%d", value)) cfg.m_z = (tol_pkg::CHECK_W + 1)'(value);
    if ($value$plusargs("W=%d", value)) cfg.w = tol_pkg::ROUND_W'(value);
    if ($value$plusargs("C=%d", value)) cfg.c = tol_pkg::ROUND_W'(value);
    if ($value$plusargs("BOUND=%d", value)) cfg.latency_bound = 16'(value);
    if ($value$plusargs("ZERO=%d", value)) cfg.zero_cost = 16'(value);
    log_fd = $fopen(log_name, "w");
  end

  // record stand-in: the last beat leaves 16 cycles after the release
  always_ff @(posedge clk) begin
    release_history <= {release_history[14:0], release_pulse};
  end

  assign record_done = release_history[15];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // ===========================================================================
  // Engine models
  // ===========================================================================
  // Decisions are a fixed hash of window, type, kind, round and lane, which
  // the Python checker repeats.
  logic        [31:0] window_count;
  int unsigned        decode_left  [2];
  logic               decoding     [2];

  function automatic logic answer_bit(input int unsigned window, input int unsigned typ,
                                      input int unsigned meas, input int unsigned round,
                                      input int unsigned lane);
    logic [31:0] mix;
    mix = 32'(window * 31 + typ * 17 + meas * 13 + round * 7 + lane * 3) * 32'd2654435761;
    return mix[13];
  endfunction

  function automatic tol_pkg::osd_result_t osd_value(input logic [31:0] window,
                                                     input int unsigned typ);
    return tol_pkg::osd_result_t'(5'(window * 7 + typ * 3 + 1));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      window_count <= '0;
    end else if (release_pulse) begin
      window_count <= window_count + 1'b1;
    end
  end

  for (genvar typ = 0; typ < 2; typ++) begin : g_engine
    logic [NLANE-1:0] pipe_bits [LATENCY];
    logic             pipe_valid[LATENCY];

    always_ff @(posedge clk) begin
      ld_ready[typ] <= ($urandom_range(99) < ld_ready_pct);
      rd_ready[typ] <= ($urandom_range(99) < rd_ready_pct);
    end

    always_ff @(posedge clk) begin
      if (ld_valid[typ] && ld_ready[typ] && run) begin
        $fwrite(log_fd, "L %0d %0d %0d %0d %0d %0d %h %h %h\n", cycle, typ, window_count,
                ld_meas[typ], ld_round[typ], ld_base[typ], ld_prior[typ], ld_det[typ],
                ld_lane[typ]);
      end
    end

    always_ff @(posedge clk) begin
      done[typ] <= 1'b0;
      if (!rst_n || !run) begin
        decoding[typ] <= 1'b0;
      end else if (start) begin
        decoding[typ]    <= 1'b1;
        decode_left[typ] <= $urandom_range(decode_max, decode_min);
      end else if (decoding[typ]) begin
        if (decode_left[typ] == 0) begin
          decoding[typ] <= 1'b0;
          done[typ]     <= 1'b1;
        end else begin
          decode_left[typ] <= decode_left[typ] - 1;
        end
      end
    end

    assign converged[typ]      = 1'((window_count + typ) & 1);
    assign budget_limited[typ] = 1'(((window_count >> 1) + typ) & 1);
    assign iterations[typ]     = tol_pkg::ITER_W'(window_count * 5 + typ);
    assign restarts[typ]       = tol_pkg::RESTART_W'(window_count + typ);

    // the OSD result holds only with done, and its complement elsewhere
    assign osd[typ] = done[typ] ? osd_value(window_count, typ) : ~osd_value(window_count, typ);

    always_ff @(posedge clk) begin
      for (int unsigned lane = 0; lane < NLANE; lane++) begin
        pipe_bits[0][lane] <=
            answer_bit(window_count, typ, rd_meas[typ], rd_round[typ], rd_base[typ] + lane);
      end
      pipe_valid[0] <= rd_valid[typ] && rd_ready[typ] && run;
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_bits[stage]  <= pipe_bits[stage-1];
        pipe_valid[stage] <= pipe_valid[stage-1];
      end
    end

    assign answer_valid[typ] = pipe_valid[LATENCY-1] && run;
    assign answer_bits[typ]  = pipe_bits[LATENCY-1];
  end

  // ===========================================================================
  // Commit model and status log
  // ===========================================================================
  always_ff @(posedge clk) begin
    hdr_ready <= ($urandom_range(99) < hdr_ready_pct);
  end

  always_ff @(posedge clk) begin
    if (rst_n && run) begin
      if (start) begin
        $fwrite(log_fd, "S %0d %0d %0d %0d %0d %0d\n", cycle, window_count, length, deadline,
                queue_limit, commit);
      end
      if (done[0] || done[1]) begin
        $fwrite(log_fd, "Q %0d %0d %0d %0d %0d %0d\n", cycle, window_count, queue_limit, ring_head,
                ring_level, backlog);
      end
      if (hdr_valid && hdr_ready) begin
        $fwrite(log_fd, "H %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                cycle, hdr.window, hdr.first_tag, hdr.committed, hdr.length, hdr.final_window,
                hdr.erased, hdr.start_stamp, hdr.iter_x, hdr.iter_z, hdr.restart_x, hdr.restart_z,
                hdr.conv_x, hdr.conv_z, hdr.budget_x, hdr.budget_z);
        $fwrite(log_fd, " %0d %0d\n", hdr.osd_x, hdr.osd_z);
      end
      if (word_valid) begin
        $fwrite(log_fd, "W %0d %0d %0d %0d %h\n", word.typ, word.meas, word.round, word.index,
                word.bits);
      end
      if (release_pulse) begin
        $fwrite(log_fd, "R %0d %0d\n", cycle, ring_head);
      end
      if (drain_done) begin
        $fwrite(log_fd, "D %0d\n", cycle);
      end
    end
  end

  // ===========================================================================
  // Stream events and flush log
  // ===========================================================================
  // X marks the first cycle with i_run low. In every later cycle of the flush
  // a Z line holds the outputs that the flush defines.
  int unsigned events    [EVENTS];
  int unsigned event_step[EVENTS];
  logic        run_seen;

  always_comb begin
    event_step[0] = 32'(ld_valid[0] && ld_ready[0]) + 32'(ld_valid[1] && ld_ready[1]);
    event_step[1] = 32'(start);
    event_step[2] = 32'(hdr_valid && hdr_ready);
    event_step[3] = 32'(word_valid);
    event_step[4] = 32'(release_pulse);
    event_step[5] = 32'(drain_done);
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < EVENTS; index++) begin
      events[index] <= (rst_n && run) ? events[index] + event_step[index] : 0;
    end
  end

  always_ff @(posedge clk) begin
    run_seen <= rst_n && run;
    if (rst_n && !run) begin
      if (run_seen) begin
        $fwrite(log_fd, "X %0d\n", cycle);
      end else begin
        $fwrite(log_fd, "Z %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, queue_limit,
                deadline, ring_level, backlog, busy, drain_pending, start, hdr_valid, word_valid,
                release_pulse);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int          fields  [FIELDS];
  int          scanned;
  int unsigned quiet;

  initial begin
    rst_n        = 1'b0;
    run          = 1'b0;
    item_valid   = 1'b0;
    item         = '0;
    swap_pending = 1'b0;
    swap_done    = 1'b0;
    stim_fd      = $fopen(stim_name, "r");
    if (stim_fd == 0) begin
      $display("ERROR cannot open %s", stim_name);
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    repeat (20) @(posedge clk);
    forever begin
      for (int index = 0; index < FIELDS; index++) begin
        scanned = $fscanf(stim_fd, "%d", fields[index]);
        if (scanned != 1) begin
          $display("ERROR stimulus ends without an end line");
          $finish;
        end
      end
      // The simulator can order a deassert after the wait behind the next
      // assert, so valid is written once per operation.
      item_valid <= (fields[0] == OP_ITEM);
      case (fields[0])
        OP_ITEM: begin
          item.head.kind       <= tol_pkg::item_kind_e'(fields[1]);
          item.head.typ        <= 1'(fields[2]);
          item.head.slot       <= tol_pkg::SLOT_W'(fields[3]);
          item.head.beat       <= tol_pkg::BEAT_W'(fields[4]);
          item.head.tag        <= tol_pkg::TAG_W'(fields[5]);
          item.head.stamp      <= CYCLE_W'(fields[6]);
          item.head.noise_copy <= 1'b0;
          item.head.erase      <= '0;
          for (int lane = 0; lane < 8; lane++) begin
            item.llr[lane] <= tol_pkg::LLR_W'(fields[7+lane]);
          end
          @(posedge clk);
        end
        OP_IDLE: begin
          repeat (fields[1]) @(posedge clk);
        end
        OP_QUIET: begin
          quiet = 0;
          while (quiet < fields[1]) begin
            @(posedge clk);
            quiet = busy ? 0 : quiet + 1;
          end
        end
        OP_RUN: begin
          run <= 1'(fields[1]);
          @(posedge clk);
        end
        OP_SWAP: begin
          swap_pending <= 1'b1;
          @(posedge clk);
          while (!swap_grant) @(posedge clk);
          $fwrite(log_fd, "G %0d %0d\n", cycle, busy);
          repeat (3) @(posedge clk);
          swap_done    <= 1'b1;
          swap_pending <= 1'b0;
          @(posedge clk);
          swap_done <= 1'b0;
        end
        OP_WAIT: begin
          while (events[fields[1]] < fields[2]) @(posedge clk);
        end
        default: begin
          $fwrite(log_fd, "E %0d\n", cycle);
          $fclose(log_fd);
          $display("DONE");
          $finish;
        end
      endcase
    end
  end

  initial begin
    #4000000;
    $display("ERROR watchdog");
    $finish;
  end

endmodule
