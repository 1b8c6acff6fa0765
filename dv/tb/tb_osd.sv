// =============================================================================
// tb_osd.sv : tol_osd testbench, program-driven
// =============================================================================

module tb_osd;

  parameter int unsigned NCP = tol_pkg::NCP;
  parameter int unsigned N_MAX = tol_pkg::N_MAX;
  parameter int unsigned M_MAX = tol_pkg::M_MAX;
  parameter int unsigned W_MAX = tol_pkg::W_MAX;
  parameter int unsigned G_MAX = tol_pkg::G_MAX;
  parameter int unsigned VARS = tol_pkg::OSD_VARS;
  parameter int unsigned CHECKS = tol_pkg::OSD_CHECKS;

  localparam int unsigned ROW_COLS = tol_pkg::ROW_COLS_MAX;
  localparam int unsigned COL_CHECKS = tol_pkg::COL_CHECKS_MAX;
  localparam int unsigned TAB_LATENCY = tol_pkg::TAB_RD_LATENCY;
  localparam int unsigned DONE_WAIT_MAX = 100_000;
  localparam int unsigned FLUSH_QUIET = 400;

  // ===========================================================================
  // Program format
  // ===========================================================================
  // Table and image lines, in any order before the run that uses them:
  //   T group pos check col[0] .. col[7]        row table
  //   C check group pos                         check map
  //   Q qubit count check[0] .. check[7]        column table
  //   V meas round index hd rel word            posterior image (word in hex)
  //   Y                                         clear the posterior image
  // Run lines:
  //   S commit n                                i_start with R and N
  //   G cycles                                  idle cycles
  //   L valid unsat group round                 row results of one layer (masks in hex)
  //   D flush_after                             i_sweep_done, then wait for o_done,
  //                                             or flush flush_after cycles later
  //   F                                         flush now (during the sweep)
  //   K cycles                                  reset for cycles
  //   E                                         end
  //
  // Event log:
  //   ST cycle commit n | SD cycle | FL cycle | RS cycle
  //   RD cycle meas round index pos             accepted posterior read
  //   WR cycle meas round index pos word        accepted posterior write
  //   O cycle satisfied corrected failed reason
  //   DONE cycle errors

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                                         clk;
  logic                                                         rst_n;
  logic                                                         flush;
  logic                                                         start;
  logic                [tol_pkg::ROUND_W-1:0]                   commit;
  logic                [tol_pkg::QUBIT_W-1:0]                   code_n;
  logic                                                         sweep_done;
  logic                                                         done;
  tol_pkg::osd_result_t                                         result;
  logic                [               NCP-1:0]                 row_valid;
  logic                [               NCP-1:0]                 row_unsat;
  tol_pkg::slot_info_t                                          row_info;
  logic                                                         row_rd_en;
  logic                [tol_pkg::GROUP_W-1:0]                   row_rd_group;
  logic                [  tol_pkg::POS_W-1:0]                   row_rd_pos;
  logic                [tol_pkg::CHECK_W-1:0]                   row_check;
  logic                [          ROW_COLS-1:0][tol_pkg::QUBIT_W-1:0] row_cols;
  logic                                                         cmap_rd_en;
  logic                [tol_pkg::CHECK_W-1:0]                   cmap_rd_check;
  logic                [tol_pkg::GROUP_W-1:0]                   cmap_group;
  logic                [  tol_pkg::POS_W-1:0]                   cmap_pos;
  logic                                                         col_rd_en;
  logic                [tol_pkg::QUBIT_W-1:0]                   col_rd_qubit;
  logic                [                   3:0]                 col_count;
  logic                [        COL_CHECKS-1:0][tol_pkg::CHECK_W-1:0] col_checks;
  logic                                                         post_rd_valid;
  logic                                                         post_rd_ready;
  tol_pkg::osd_var_t                                            post_rd_var;
  logic                                                         post_ret_valid;
  logic                                                         post_ret_hd;
  logic                [                   8:0]                 post_ret_rel;
  tol_pkg::post_word_t                                          post_ret_word;
  logic                                                         post_wr_valid;
  logic                                                         post_wr_ready;
  tol_pkg::osd_var_t                                            post_wr_var;
  tol_pkg::post_word_t                                          post_wr_word;
  logic                                                         post_wr_idle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_osd #(
      .NCP   (NCP),
      .N_MAX (N_MAX),
      .M_MAX (M_MAX),
      .W_MAX (W_MAX),
      .G_MAX (G_MAX),
      .VARS  (VARS),
      .CHECKS(CHECKS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_start         (start),
      .i_commit        (commit),
      .i_n             (code_n),
      .i_sweep_done    (sweep_done),
      .o_done          (done),
      .o_result        (result),
      .i_row_valid     (row_valid),
      .i_row_unsat     (row_unsat),
      .i_row_info      (row_info),
      .o_row_rd_en     (row_rd_en),
      .o_row_rd_group  (row_rd_group),
      .o_row_rd_pos    (row_rd_pos),
      .i_row_check     (row_check),
      .i_row_cols      (row_cols),
      .o_cmap_rd_en    (cmap_rd_en),
      .o_cmap_rd_check (cmap_rd_check),
      .i_cmap_group    (cmap_group),
      .i_cmap_pos      (cmap_pos),
      .o_col_rd_en     (col_rd_en),
      .o_col_rd_qubit  (col_rd_qubit),
      .i_col_count     (col_count),
      .i_col_checks    (col_checks),
      .o_post_rd_valid (post_rd_valid),
      .i_post_rd_ready (post_rd_ready),
      .o_post_rd_var   (post_rd_var),
      .i_post_ret_valid(post_ret_valid),
      .i_post_ret_hd   (post_ret_hd),
      .i_post_ret_rel  (post_ret_rel),
      .i_post_ret_word (post_ret_word),
      .o_post_wr_valid (post_wr_valid),
      .i_post_wr_ready (post_wr_ready),
      .o_post_wr_var   (post_wr_var),
      .o_post_wr_word  (post_wr_word),
      .i_post_wr_idle  (post_wr_idle)
  );

  // ===========================================================================
  // Files and settings
  // ===========================================================================
  string       program_name;
  string       events_name;
  int          program_file;
  int          events_file;
  int unsigned max_cycles;
  int unsigned seed;
  int unsigned rd_ready_pct;
  int unsigned wr_ready_pct;
  int unsigned ret_latency;
  int unsigned ret_spread;
  int unsigned wr_latency;
  int unsigned errors;
  int unsigned cycle;

  initial begin
    if (!$value$plusargs(
            "program=%s", program_name
        ) || !$value$plusargs(
            "events=%s", events_name
        )) begin
      $fatal(1, "tb_osd: +program= and +events= are required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rd_ready=%d", rd_ready_pct)) rd_ready_pct = 100;
    if (!$value$plusargs("wr_ready=%d", wr_ready_pct)) wr_ready_pct = 100;
    if (!$value$plusargs("ret_latency=%d", ret_latency)) ret_latency = 4;
    if (!$value$plusargs("ret_spread=%d", ret_spread)) ret_spread = 0;
    if (!$value$plusargs("wr_latency=%d", wr_latency)) wr_latency = 2;
    program_file = $fopen(program_name, "r");
    events_file  = $fopen(events_name, "w");
    if (program_file == 0 || events_file == 0) begin
      $fatal(1, "tb_osd: cannot open the program or the events file");
    end
    void'($urandom(seed));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fwrite(events_file, "WATCHDOG %0d\n", cycle);
      $fclose(events_file);
      $fatal(1, "tb_osd: WATCHDOG at cycle %0d", cycle);
    end
  end

  initial cycle = 0;

  function automatic logic [127:0] noise();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic void fail(input string text);
    errors++;
    $display("tb_osd: ERROR at cycle %0d: %s", cycle, text);
    $fwrite(events_file, "ERR %0d %s\n", cycle, text);
  endfunction

  // ===========================================================================
  // Tables, answered TAB_RD_LATENCY cycles after the request
  // ===========================================================================
  typedef struct packed {
    logic [tol_pkg::CHECK_W-1:0]                       check;
    logic [ROW_COLS-1:0][tol_pkg::QUBIT_W-1:0]         cols;
  } row_entry_t;

  typedef struct packed {
    logic [tol_pkg::GROUP_W-1:0] group;
    logic [tol_pkg::POS_W-1:0]   pos;
  } cmap_entry_t;

  typedef struct packed {
    logic [3:0]                                  count;
    logic [COL_CHECKS-1:0][tol_pkg::CHECK_W-1:0] checks;
  } col_entry_t;

  row_entry_t  row_table [int];
  cmap_entry_t cmap_table[int];
  col_entry_t  col_table [int];

  row_entry_t  row_pipe  [TAB_LATENCY];
  cmap_entry_t cmap_pipe [TAB_LATENCY];
  col_entry_t  col_pipe  [TAB_LATENCY];

  function automatic row_entry_t row_lookup(input int group, input int pos);
    row_entry_t entry;
    int         key;
    key = group * 64 + pos;
    if (row_table.exists(key)) return row_table[key];
    entry.check = '1;
    entry.cols  = '1;
    return entry;
  endfunction

  // Idle cycles carry random data, so a value taken outside its slot shows up.
  always @(posedge clk) begin
    for (int stage = TAB_LATENCY - 1; stage > 0; stage--) begin
      row_pipe[stage]  <= row_pipe[stage-1];
      cmap_pipe[stage] <= cmap_pipe[stage-1];
      col_pipe[stage]  <= col_pipe[stage-1];
    end
    row_pipe[0] <= row_rd_en ? row_lookup(int'(row_rd_group), int'(row_rd_pos))
                             : row_entry_t'($bits(row_entry_t)'(noise()));
    if (rst_n && cmap_rd_en && !cmap_table.exists(int'(cmap_rd_check))) begin
      fail($sformatf("check map read of check %0d, not in the table", cmap_rd_check));
    end
    cmap_pipe[0] <= (cmap_rd_en && cmap_table.exists(int'(cmap_rd_check)))
        ? cmap_table[int'(cmap_rd_check)] : cmap_entry_t'($bits(cmap_entry_t)'(noise()));
    if (rst_n && col_rd_en && !col_table.exists(int'(col_rd_qubit))) begin
      fail($sformatf("column table read of qubit %0d, not in the table", col_rd_qubit));
    end
    col_pipe[0] <= (col_rd_en && col_table.exists(int'(col_rd_qubit)))
        ? col_table[int'(col_rd_qubit)] : col_entry_t'($bits(col_entry_t)'(noise()));
  end

  assign row_check  = row_pipe[TAB_LATENCY-1].check;
  assign row_cols   = row_pipe[TAB_LATENCY-1].cols;
  assign cmap_group = cmap_pipe[TAB_LATENCY-1].group;
  assign cmap_pos   = cmap_pipe[TAB_LATENCY-1].pos;
  assign col_count  = col_pipe[TAB_LATENCY-1].count;
  assign col_checks = col_pipe[TAB_LATENCY-1].checks;

  // ===========================================================================
  // Posterior image, reads and writes
  // ===========================================================================
  typedef struct packed {
    logic                hd;
    logic [8:0]          rel;
    tol_pkg::post_word_t word;
  } image_entry_t;

  typedef struct packed {
    int unsigned  due;
    image_entry_t entry;
  } return_t;

  image_entry_t image       [int];
  return_t      returns     [$];
  int unsigned  writes_due  [$];
  int unsigned  last_due;
  int unsigned  writes_pending;

  function automatic int var_key(input tol_pkg::osd_var_t var_in);
    return (int'(var_in.meas) << 16) | (int'(var_in.round) << 12) | int'(var_in.index);
  endfunction

  function automatic string var_text(input tol_pkg::osd_var_t var_in);
    return $sformatf("%0d %0d %0d %0d", var_in.meas, var_in.round, var_in.index, var_in.pos);
  endfunction

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      returns.delete();
      writes_due.delete();
      post_rd_ready  <= 1'b0;
      post_wr_ready  <= 1'b0;
      post_ret_valid <= 1'b0;
      last_due = 0;
    end else begin
      // read requests
      if (post_rd_valid && post_rd_ready) begin
        return_t item;
        int      key;
        key = var_key(post_rd_var);
        $fwrite(events_file, "RD %0d %s\n", cycle, var_text(post_rd_var));
        if (!image.exists(key)) begin
          fail($sformatf("posterior read of %s, not in the image", var_text(post_rd_var)));
          item.entry = '0;
        end else begin
          item.entry = image[key];
        end
        item.due = cycle + ret_latency + ((ret_spread == 0) ? 0 : $urandom % (ret_spread + 1));
        if (item.due <= last_due) item.due = last_due + 1;
        last_due = item.due;
        returns.push_back(item);
      end
      post_rd_ready <= chance(rd_ready_pct);

      // returns, in request order
      if (returns.size() != 0 && returns[0].due <= cycle + 1) begin
        return_t item;
        item = returns.pop_front();
        post_ret_valid <= 1'b1;
        post_ret_hd    <= item.entry.hd;
        post_ret_rel   <= item.entry.rel;
        post_ret_word  <= item.entry.word;
      end else begin
        post_ret_valid <= 1'b0;
        post_ret_hd    <= 1'($urandom);
        post_ret_rel   <= 9'($urandom);
        post_ret_word  <= tol_pkg::post_word_t'($bits(tol_pkg::post_word_t)'(noise()));
      end

      // writes land wr_latency cycles after their handshake
      while (writes_due.size() != 0 && writes_due[0] <= cycle) void'(writes_due.pop_front());
      if (post_wr_valid && post_wr_ready) begin
        int key;
        key = var_key(post_wr_var);
        $fwrite(events_file, "WR %0d %s %h\n", cycle, var_text(post_wr_var), post_wr_word);
        if (!image.exists(key)) begin
          fail($sformatf("posterior write of %s, not in the image", var_text(post_wr_var)));
        end else begin
          image_entry_t entry;
          entry      = image[key];
          entry.word = post_wr_word;
          entry.hd   = post_wr_word.best;
          image[key] = entry;
        end
        writes_due.push_back(cycle + wr_latency);
      end
      post_wr_ready <= chance(wr_ready_pct);
    end
    writes_pending <= (!rst_n || flush) ? 0 : writes_due.size();
  end

  assign post_wr_idle = (writes_pending == 0) && !(post_wr_valid && post_wr_ready);

  // ===========================================================================
  // Program driver
  // ===========================================================================
  // run state, kept by the monitor
  logic        done_seen;
  logic        run_open;
  logic        sweep_open;

  task automatic idle_inputs();
    start      <= 1'b0;
    flush      <= 1'b0;
    sweep_done <= 1'b0;
    row_valid  <= '0;
    row_unsat  <= NCP'(noise());
    row_info   <= tol_pkg::slot_info_t'($bits(tol_pkg::slot_info_t)'(noise()));
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    flush <= 1'b1;
    $fwrite(events_file, "FL %0d\n", cycle);
    @(posedge clk);
    idle_inputs();
  endtask

  // A run ends at o_done, or with a flush flush_after cycles after i_sweep_done.
  task automatic finish_run(input int flush_after);
    int unsigned waited;
    waited = 0;
    while (!done_seen && (flush_after < 0 || waited < flush_after)) begin
      @(posedge clk);
      waited++;
      if (flush_after < 0 && waited > DONE_WAIT_MAX) begin
        fail("no o_done after the sweep");
        break;
      end
    end
    if (flush_after >= 0 && !done_seen) begin
      pulse_flush();
      repeat (FLUSH_QUIET) @(posedge clk);
    end
  endtask

  initial begin
    string       op;
    int          fields;
    int          values[16];
    // scan targets are wider than the fields they fill
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] word_value;
    logic [63:0] valid_value;
    logic [63:0] unsat_value;
    /* verilator lint_on UNUSEDSIGNAL */

    rst_n  = 1'b0;
    errors = 0;
    idle_inputs();
    commit <= '0;
    code_n <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      fields = $fscanf(program_file, " %s", op);
      if (fields != 1 || op == "E") break;
      case (op)
        "T": begin
          row_entry_t entry;
          fields = $fscanf(program_file, " %d %d %d %d %d %d %d %d %d %d %d", values[0],
                           values[1], values[2], values[3], values[4], values[5], values[6],
                           values[7], values[8], values[9], values[10]);
          if (fields != 11) $fatal(1, "tb_osd: bad T line");
          entry.check = tol_pkg::CHECK_W'(values[2]);
          for (int i = 0; i < ROW_COLS; i++) entry.cols[i] = tol_pkg::QUBIT_W'(values[3+i]);
          row_table[values[0]*64+values[1]] = entry;
        end
        "C": begin
          fields = $fscanf(program_file, " %d %d %d", values[0], values[1], values[2]);
          if (fields != 3) $fatal(1, "tb_osd: bad C line");
          cmap_table[values[0]] = cmap_entry_t'({6'(values[1]), 5'(values[2])});
        end
        "Q": begin
          col_entry_t entry;
          fields = $fscanf(program_file, " %d %d %d %d %d %d %d %d %d %d", values[0],
                           values[1], values[2], values[3], values[4], values[5], values[6],
                           values[7], values[8], values[9]);
          if (fields != 10) $fatal(1, "tb_osd: bad Q line");
          entry.count = 4'(values[1]);
          for (int i = 0; i < COL_CHECKS; i++) entry.checks[i] = tol_pkg::CHECK_W'(values[2+i]);
          col_table[values[0]] = entry;
        end
        "V": begin
          image_entry_t entry;
          fields = $fscanf(program_file, " %d %d %d %d %d %h", values[0], values[1],
                           values[2], values[3], values[4], word_value);
          if (fields != 6) $fatal(1, "tb_osd: bad V line");
          entry.hd   = values[3][0];
          entry.rel  = 9'(values[4]);
          entry.word = tol_pkg::post_word_t'(word_value);
          image[(values[0] << 16) | (values[1] << 12) | values[2]] = entry;
        end
        "Y": image.delete();
        "S": begin
          fields = $fscanf(program_file, " %d %d", values[0], values[1]);
          if (fields != 2) $fatal(1, "tb_osd: bad S line");
          @(posedge clk);
          idle_inputs();
          start     <= 1'b1;
          commit    <= tol_pkg::ROUND_W'(values[0]);
          code_n    <= tol_pkg::QUBIT_W'(values[1]);
          $fwrite(events_file, "ST %0d %0d %0d\n", cycle, values[0], values[1]);
          @(posedge clk);
          idle_inputs();
        end
        "G": begin
          fields = $fscanf(program_file, " %d", values[0]);
          if (fields != 1) $fatal(1, "tb_osd: bad G line");
          repeat (values[0]) begin
            @(posedge clk);
            idle_inputs();
          end
        end
        "L": begin
          fields = $fscanf(program_file, " %h %h %d %d", valid_value, unsat_value, values[0],
                           values[1]);
          if (fields != 4) $fatal(1, "tb_osd: bad L line");
          @(posedge clk);
          idle_inputs();
          row_valid          <= NCP'(valid_value);
          row_unsat          <= NCP'(unsat_value);
          row_info           <= '0;
          row_info.group     <= tol_pkg::GROUP_W'(values[0]);
          row_info.round     <= tol_pkg::ROUND_W'(values[1]);
          row_info.last_slot <= 1'b1;
          row_info.meas      <= 1'b1;
          row_info.best_src  <= tol_pkg::SRC_BEST;
        end
        "D": begin
          fields = $fscanf(program_file, " %d", values[0]);
          if (fields != 1) $fatal(1, "tb_osd: bad D line");
          @(posedge clk);
          idle_inputs();
          sweep_done <= 1'b1;
          $fwrite(events_file, "SD %0d\n", cycle);
          @(posedge clk);
          idle_inputs();
          finish_run(values[0]);
        end
        "F": pulse_flush();
        "K": begin
          fields = $fscanf(program_file, " %d", values[0]);
          if (fields != 1) $fatal(1, "tb_osd: bad K line");
          @(posedge clk);
          rst_n <= 1'b0;
          idle_inputs();
          $fwrite(events_file, "RS %0d\n", cycle);
          repeat (values[0]) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
        end
        default: $fatal(1, "tb_osd: unknown program line %s", op);
      endcase
    end

    repeat (16) @(posedge clk);
    $fwrite(events_file, "DONE %0d %0d\n", cycle, errors);
    $fclose(events_file);
    $display("tb_osd: program done after %0d cycles, %0d errors", cycle, errors);
    $finish;
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================
  // The run state follows the inputs as sampled on the edge that samples
  // o_done, not the driver's view of them. A done in the cycle of a flush was
  // raised before the flush and belongs to the run.
  always @(posedge clk) begin
    if (rst_n && done) begin
      $fwrite(events_file, "O %0d %0d %0d %0d %0d\n", cycle, result.satisfied,
              result.corrected, result.failed, int'(result.reason));
      if (!run_open) fail("o_done outside a run");
      else if (sweep_open) fail("o_done before i_sweep_done");
      if (writes_pending != 0) fail("o_done while a best-bit write is in flight");
      if (post_wr_valid) fail("o_done with a write still offered");
    end

    if (!rst_n || flush) begin
      run_open   <= 1'b0;
      sweep_open <= 1'b0;
    end else if (start) begin
      run_open   <= 1'b1;
      sweep_open <= 1'b1;
    end else begin
      if (sweep_done) sweep_open <= 1'b0;
      if (done) run_open <= 1'b0;
    end

    if (!rst_n || start) done_seen <= 1'b0;
    else if (done) done_seen <= 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  property p_read_held;
    @(posedge clk) disable iff (!rst_n || flush)
      post_rd_valid && !post_rd_ready |=> post_rd_valid && $stable(post_rd_var);
  endproperty

  property p_write_held;
    @(posedge clk) disable iff (!rst_n || flush)
      post_wr_valid && !post_wr_ready |=> post_wr_valid && $stable(post_wr_var)
          && $stable(post_wr_word);
  endproperty

  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n) done |=> !done;
  endproperty

  property p_result_onehot;
    @(posedge clk) disable iff (!rst_n)
      done |-> $onehot({result.satisfied, result.corrected, result.failed})
          && ((result.reason != tol_pkg::OSD_FAIL_NONE) == result.failed);
  endproperty

  assert property (p_read_held)
  else fail("posterior read withdrawn or changed while stalled");
  assert property (p_write_held)
  else fail("posterior write withdrawn or changed while stalled");
  assert property (p_done_pulse)
  else fail("o_done longer than one cycle");
  assert property (p_result_onehot)
  else fail("o_result is not exactly one of satisfied, corrected and failed");

endmodule
