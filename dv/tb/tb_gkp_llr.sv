// =============================================================================
// tb_gkp_llr.sv : tol_gkp_llr testbench, file-driven
// =============================================================================

module tb_gkp_llr;

  // ===========================================================================
  // Stimulus codes
  // ===========================================================================
  // item file, 16 numbers a line:
  //   op kind typ copy beat erase slot tag code0 .. code7  (op 0, item)
  //   op count 0 ..                                          (op 1, idle cycles)
  //   op id 0 ..                                             (op 2, barrier)
  //   op 0 ..                                                (op 3, end)
  // table file, 6 numbers a line, wdata and wstrb in hex:
  //   op typ copy index wdata wstrb  (op 0 write, op 1 read)
  //   op count ..                    (op 2, idle cycles)
  //   op id ..                       (op 3, barrier)
  //   op ..                          (op 4, end)
  localparam int ITEM_OP_ITEM = 0;
  localparam int ITEM_OP_IDLE = 1;
  localparam int ITEM_OP_SYNC = 2;
  localparam int ITEM_OP_END = 3;
  localparam int TAB_OP_WRITE = 0;
  localparam int TAB_OP_READ = 1;
  localparam int TAB_OP_IDLE = 2;
  localparam int TAB_OP_SYNC = 3;
  localparam int TAB_OP_END = 4;
  localparam int LANES = 8;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                         clk;
  logic                                         rst_n;
  logic                                         item_valid;
  tol_pkg::ing_item_t                           item;
  logic                                         out_valid;
  tol_pkg::llr_item_t                           out_item;
  logic                                         tab_valid;
  tol_pkg::tab_req_t                            tab;
  logic                                         tab_ready;
  logic                                         tab_rvalid;
  logic               [tol_pkg::AXI_DATA_W-1:0] tab_rdata;
  logic               [                    2:0] clamp_inc;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_gkp_llr u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_run       (1'b1),
      .i_item_valid(item_valid),
      .i_item      (item),
      .o_item_valid(out_valid),
      .o_item      (out_item),
      .i_tab_valid (tab_valid),
      .i_tab       (tab),
      .o_tab_ready (tab_ready),
      .o_tab_rvalid(tab_rvalid),
      .o_tab_rdata (tab_rdata),
      .o_clamp_inc (clamp_inc)
  );

  // ===========================================================================
  // Files and counters
  // ===========================================================================
  string       item_name;
  string       tab_name;
  string       out_prefix;
  int          item_file;
  int          tab_file;
  int          out_file;
  int          read_file;
  int          write_file;
  int          wait_file;
  int unsigned max_cycles;

  int unsigned cycle;
  int unsigned inflight;
  int unsigned reads_pending;
  int unsigned items_in;
  int unsigned items_out;
  int unsigned reads_out;
  int unsigned writes_done;
  int unsigned read_waits;
  int unsigned read_blocked;
  int unsigned last_item;
  int          item_sync;
  int          tab_sync;
  logic        item_done;
  logic        tab_done;

  initial begin
    if (!$value$plusargs("items=%s", item_name)) begin
      $fatal(1, "tb_gkp_llr: +items= is required");
    end
    if (!$value$plusargs("tabs=%s", tab_name)) begin
      $fatal(1, "tb_gkp_llr: +tabs= is required");
    end
    if (!$value$plusargs("out=%s", out_prefix)) begin
      $fatal(1, "tb_gkp_llr: +out= is required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 4_000_000;
    end
    item_file  = $fopen(item_name, "r");
    tab_file   = $fopen(tab_name, "r");
    out_file   = $fopen({out_prefix, "_items.txt"}, "w");
    read_file  = $fopen({out_prefix, "_reads.txt"}, "w");
    write_file = $fopen({out_prefix, "_writes.txt"}, "w");
    wait_file  = $fopen({out_prefix, "_waits.txt"}, "w");
    if (item_file == 0 || tab_file == 0 || out_file == 0 || read_file == 0 || write_file == 0
        || wait_file == 0) begin
      $fatal(1, "tb_gkp_llr: cannot open the stimulus or output files");
    end
    $display("LLR_LATENCY %0d", u_dut.LLR_LATENCY);
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (rst_n && cycle > max_cycles) begin
      $fatal(1, "tb_gkp_llr: watchdog at cycle %0d", cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight      <= 0;
      reads_pending <= 0;
      items_in      <= 0;
      items_out     <= 0;
      reads_out     <= 0;
      read_waits    <= 0;
      read_blocked  <= 0;
      last_item     <= 0;
    end else begin
      inflight      <= inflight + 32'(item_valid) - 32'(out_valid);
      reads_pending <= reads_pending + 32'(tab_valid && tab_ready && !tab.write) - 32'(tab_rvalid);
      items_in      <= items_in + 32'(item_valid);
      items_out     <= items_out + 32'(out_valid);
      reads_out     <= reads_out + 32'(tab_rvalid);
      read_waits    <= read_waits + 32'(tab_valid && !tab_ready && !tab.write);
      read_blocked  <= (tab_valid && !tab_ready && !tab.write) ? read_blocked + 1 : 0;
      last_item     <= item_valid ? cycle : last_item;
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d", out_item.head.kind, out_item.head.typ,
              out_item.head.noise_copy, out_item.head.beat, out_item.head.erase,
              out_item.head.slot, out_item.head.tag, cycle - out_item.head.stamp);
      for (int lane = 0; lane < LANES; lane++) begin
        tol_pkg::llr_t value;
        value = out_item.llr[lane];
        $fwrite(out_file, " %0d", value);
      end
      $fwrite(out_file, "\n");
    end
    if (rst_n && tab_valid && tab_ready && !tab.write) begin
      $fwrite(wait_file, "%0d %0d\n", read_blocked, cycle);
    end
    if (rst_n && tab_rvalid) begin
      $fwrite(read_file, "%016h\n", tab_rdata);
    end
    if (rst_n && clamp_inc != 0 && !(tab_valid && tab_ready && tab.write)) begin
      $fwrite(write_file, "stray %0d\n", clamp_inc);
    end
  end

  // ===========================================================================
  // Item driver
  // ===========================================================================
  task automatic wait_barrier(input int id);
    @(posedge clk);
    while (!(item_sync >= id && tab_sync >= id && inflight == 0 && reads_pending == 0)) begin
      @(posedge clk);
    end
  endtask

  initial begin : item_driver
    int fields[16];
    int count;

    item_valid = 1'b0;
    item       = '0;
    item_sync  = -1;
    item_done  = 1'b0;
    @(posedge rst_n);
    @(posedge clk);
    forever begin
      count = $fscanf(
          item_file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12],
          fields[13],
          fields[14],
          fields[15]
      );
      if (count != 16) begin
        $fatal(1, "tb_gkp_llr: item file line with %0d fields", count);
      end
      if (fields[0] == ITEM_OP_ITEM) begin
        item_valid           <= 1'b1;
        item.head.kind       <= tol_pkg::item_kind_e'(fields[1]);
        item.head.typ        <= 1'(fields[2]);
        item.head.noise_copy <= 1'(fields[3]);
        item.head.beat       <= tol_pkg::BEAT_W'(fields[4]);
        item.head.erase      <= 8'(fields[5]);
        item.head.slot       <= tol_pkg::SLOT_W'(fields[6]);
        item.head.tag        <= tol_pkg::TAG_W'(fields[7]);
        item.head.stamp      <= cycle + 1;
        // keep the low 13 bits of the 16-bit code, as the ingest wrap does
        for (int lane = 0; lane < LANES; lane++) begin
          item.x[lane] <= tol_pkg::XW_W'(fields[8+lane]);
        end
        @(posedge clk);
      end else if (fields[0] == ITEM_OP_IDLE) begin
        item_valid <= 1'b0;
        repeat (fields[1]) @(posedge clk);
      end else if (fields[0] == ITEM_OP_SYNC) begin
        item_valid <= 1'b0;
        item_sync = fields[1];
        wait_barrier(fields[1]);
      end else if (fields[0] == ITEM_OP_END) begin
        item_valid <= 1'b0;
        item_done = 1'b1;
        break;
      end else begin
        $fatal(1, "tb_gkp_llr: item op %0d", fields[0]);
      end
    end
  end

  // ===========================================================================
  // Table driver
  // ===========================================================================
  initial begin : tab_driver
    int                             fields[4];
    logic [tol_pkg::AXI_DATA_W-1:0] wdata;
    logic [                    7:0] wstrb;
    int                             count;

    tab_valid   = 1'b0;
    tab         = '0;
    writes_done = 0;
    tab_sync    = -1;
    tab_done    = 1'b0;
    @(posedge rst_n);
    @(posedge clk);
    forever begin
      count = $fscanf(tab_file, "%d %d %d %d %h %h", fields[0], fields[1], fields[2], fields[3],
                      wdata, wstrb);
      if (count != 6) begin
        $fatal(1, "tb_gkp_llr: table file line with %0d fields", count);
      end
      if (fields[0] == TAB_OP_WRITE || fields[0] == TAB_OP_READ) begin
        tab_valid <= 1'b1;
        tab.write <= (fields[0] == TAB_OP_WRITE);
        tab.typ   <= 1'(fields[1]);
        tab.copy  <= 1'(fields[2]);
        tab.sel   <= tol_pkg::TAB_NOISE;
        tab.index <= tol_pkg::TAB_INDEX_W'(fields[3]);
        tab.wdata <= wdata;
        tab.wstrb <= wstrb;
        @(posedge clk);
        while (!tab_ready) begin
          @(posedge clk);
        end
        if (fields[0] == TAB_OP_WRITE) begin
          writes_done <= writes_done + 1;
          $fwrite(write_file, "%0d %0d\n", fields[3], clamp_inc);
        end
      end else if (fields[0] == TAB_OP_IDLE) begin
        tab_valid <= 1'b0;
        repeat (fields[1]) @(posedge clk);
      end else if (fields[0] == TAB_OP_SYNC) begin
        tab_valid <= 1'b0;
        tab_sync = fields[1];
        wait_barrier(fields[1]);
      end else if (fields[0] == TAB_OP_END) begin
        tab_valid <= 1'b0;
        tab_done = 1'b1;
        break;
      end else begin
        $fatal(1, "tb_gkp_llr: table op %0d", fields[0]);
      end
    end
  end

  // ===========================================================================
  // Reset and end of test
  // ===========================================================================
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!(item_done && tab_done && inflight == 0 && reads_pending == 0)) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    $fclose(out_file);
    $fclose(read_file);
    $fclose(write_file);
    $fclose(wait_file);
    $display(
        "TB DONE cycles %0d items_in %0d items_out %0d reads %0d writes %0d read_waits %0d last_item %0d",
        cycle, items_in, items_out, reads_out, writes_done, read_waits, last_item);
    $finish;
  end

endmodule
