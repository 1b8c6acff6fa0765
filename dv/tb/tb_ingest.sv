// =============================================================================
// tb_ingest.sv : tol_ingest testbench, file-driven
// =============================================================================

module tb_ingest #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX
);

  // ===========================================================================
  // Stimulus codes
  // ===========================================================================
  // One cycle a line, 20 numbers:
  //   0 valid tag type index clip leak last s0 .. s7 run drain swap head  cycle
  //   1 count                                                             idle
  //   2                                                                   end
  // An idle line keeps run and head and drives no beat, drain or swap.
  localparam int unsigned OP_CYCLE = 0;
  localparam int unsigned OP_IDLE = 1;
  localparam int unsigned OP_END = 2;
  localparam int unsigned FIELDS = 20;
  localparam int unsigned CYCLE_W = tol_pkg::CYCLE_W;
  localparam int unsigned FAULTS = tol_pkg::FAULT_NUM;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                              clk;
  logic                                              rst_n;
  logic                                              s_tvalid;
  logic                                              s_tready;
  logic               [tol_pkg::TDATA_IN_W-1:0]      s_tdata;
  logic               [   tol_pkg::TUSER_W-1:0]      s_tuser;
  logic                                              s_tlast;
  logic                                              run;
  logic               [                    3:0]      gap;
  logic               [                    3:0]      confirm;
  logic               [                   15:0]      idle;
  logic               [                   15:0]      rate_interval;
  logic               [                    3:0]      rate_burst;
  logic               [   tol_pkg::QUBIT_W-1:0]      n;
  logic               [     tol_pkg::CHECK_W:0]      m_x;
  logic               [     tol_pkg::CHECK_W:0]      m_z;
  logic                                              drain_req;
  logic                                              noise_swap;
  logic                                              noise_pending;
  logic                                              noise_swap_done;
  logic               [     tol_pkg::SEQ_W-1:0]      ring_head;
  logic               [            CYCLE_W-1:0]      cycle;
  logic                                              item_valid;
  tol_pkg::ing_item_t                                item;
  logic               [             FAULTS-1:0][4:0] fault_inc;
  logic                                              rounds_inc;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_ingest #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_tvalid       (s_tvalid),
      .o_s_tready       (s_tready),
      .i_s_tdata        (s_tdata),
      .i_s_tuser        (s_tuser),
      .i_s_tlast        (s_tlast),
      .i_run            (run),
      .i_gap            (gap),
      .i_confirm        (confirm),
      .i_idle           (idle),
      .i_rate_interval  (rate_interval),
      .i_rate_burst     (rate_burst),
      .i_n              (n),
      .i_m_x            (m_x),
      .i_m_z            (m_z),
      .i_drain_req      (drain_req),
      .i_noise_swap     (noise_swap),
      .o_noise_pending  (noise_pending),
      .o_noise_swap_done(noise_swap_done),
      .i_ring_head      (ring_head),
      .i_cycle          (cycle),
      .o_item_valid     (item_valid),
      .o_item           (item),
      .o_fault_inc      (fault_inc),
      .o_rounds_inc     (rounds_inc)
  );

  // ===========================================================================
  // Plusargs and log
  // ===========================================================================
  int           log_fd;
  int           stim_fd;
  string        stim_name;
  string        log_name;
  logic  [15:0] value;

  initial begin
    if (!$value$plusargs("STIM=%s", stim_name)) stim_name = "stim.txt";
    if (!$value$plusargs("LOG=%s", log_name)) log_name = "log.txt";
    n             = '0;
    m_x           = '0;
    m_z           = '0;
    gap           = 4'd8;
    confirm       = 4'd3;
    idle          = 16'd256;
    rate_interval = 16'd384;
    rate_burst    = 4'd8;
    if ($value$plusargs("N=%d", value)) n = tol_pkg::QUBIT_W'(value);
    if ($value$plusargs("MX=%d", value)) m_x = (tol_pkg::CHECK_W + 1)'(value);
    if ($value$plusargs("MZ=%d", value)) m_z = (tol_pkg::CHECK_W + 1)'(value);
    if ($value$plusargs("GAP=%d", value)) gap = 4'(value);
    if ($value$plusargs("CONFIRM=%d", value)) confirm = 4'(value);
    if ($value$plusargs("IDLE=%d", value)) idle = value;
    if ($value$plusargs("INTERVAL=%d", value)) rate_interval = value;
    if ($value$plusargs("BURST=%d", value)) rate_burst = 4'(value);
    log_fd = $fopen(log_name, "w");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // ===========================================================================
  // Output log
  // ===========================================================================
  int unsigned not_ready;
  logic        noise_pending_r;
  logic [1:0]  run_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      not_ready       <= 0;
      noise_pending_r <= 1'b0;
      run_history     <= '0;
    end else begin
      if (!s_tready) begin
        not_ready <= not_ready + 1;
      end

      // the swap completes in the cycle in which pending falls
      noise_pending_r <= noise_pending;
      if (noise_pending_r && !noise_pending && !noise_swap_done) begin
        $display("ERROR noise pending fell without swap done at cycle %0d", cycle);
      end
      if (item_valid) begin
        $fwrite(log_fd, "I %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, item.head.kind,
                item.head.slot, item.head.typ, item.head.beat, item.head.noise_copy, item.head.tag,
                item.head.stamp, item.head.erase);
        for (int lane = 0; lane < 8; lane++) begin
          $fwrite(log_fd, " %0d", item.x[lane]);
        end
        $fwrite(log_fd, "\n");
      end

      // X follows the last item of a stream that i_run low ended
      run_history <= {run_history[0], run};
      if (run_history == 2'b10) begin
        $fwrite(log_fd, "X %0d\n", cycle);
      end
      for (int unsigned index = 0; index < FAULTS; index++) begin
        if (fault_inc[index] != '0) begin
          $fwrite(log_fd, "F %0d %0d %0d\n", cycle, index, fault_inc[index]);
        end
      end
      if (rounds_inc) begin
        $fwrite(log_fd, "R %0d\n", cycle);
      end
      if (noise_swap_done) begin
        $fwrite(log_fd, "N %0d\n", cycle);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned fields[FIELDS];
  int scanned;

  initial begin
    rst_n      = 1'b0;
    run        = 1'b0;
    s_tvalid   = 1'b0;
    s_tdata    = '0;
    s_tuser    = '0;
    s_tlast    = 1'b0;
    drain_req  = 1'b0;
    noise_swap = 1'b0;
    ring_head  = '0;
    stim_fd    = $fopen(stim_name, "r");
    if (stim_fd == 0) begin
      $display("ERROR cannot open %s", stim_name);
      $finish;
    end
    repeat (4) @(posedge clk);
    if (s_tready) begin
      $display("ERROR tready high in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      for (int unsigned index = 0; index < FIELDS; index++) begin
        scanned = $fscanf(stim_fd, "%d", fields[index]);
        if (scanned != 1) begin
          $display("ERROR stimulus ends without an end line");
          $finish;
        end
      end
      // Every input is written once per line, so no deassert can be ordered
      // behind the assert of the next line.
      s_tvalid   <= (fields[0] == OP_CYCLE) && (fields[1] != 0);
      drain_req  <= (fields[0] == OP_CYCLE) && (fields[17] != 0);
      noise_swap <= (fields[0] == OP_CYCLE) && (fields[18] != 0);
      case (fields[0])
        OP_CYCLE: begin
          s_tuser <= {8'(fields[6]), 8'(fields[5]), 11'(fields[4]), 2'(fields[3]), 16'(fields[2])};
          s_tlast <= 1'(fields[7]);
          for (int lane = 0; lane < 8; lane++) begin
            s_tdata[lane*16+:16] <= 16'(fields[8+lane]);
          end
          run       <= 1'(fields[16]);
          ring_head <= tol_pkg::SEQ_W'(fields[19]);
          @(posedge clk);
        end
        OP_IDLE: begin
          repeat (fields[1]) @(posedge clk);
        end
        OP_END: begin
          repeat (40) @(posedge clk);
          $fwrite(log_fd, "E %0d %0d\n", cycle, not_ready);
          $fclose(log_fd);
          $display("DONE");
          $finish;
        end
        default: begin
          $display("ERROR unknown stimulus code %0d", fields[0]);
          $finish;
        end
      endcase
    end
  end

  initial begin
    #8000000;
    $display("ERROR watchdog");
    $finish;
  end

endmodule
