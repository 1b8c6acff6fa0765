// =============================================================================
// tb_top.sv : top-level testbench, digitizer, host and port monitor
// =============================================================================

`timescale 1ns / 1ps

module tb_top #(
    parameter int unsigned N_MAX     = 1152,
    parameter int unsigned M_MAX     = 576,
    parameter int unsigned W_MAX     = 12,
    parameter int unsigned G_MAX     = 36,
    parameter int unsigned K_MAX     = 64,
    parameter int unsigned NCP       = 32,
    parameter int unsigned MSG_WORDS = 1152
);

  import tol_pkg::*;

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic            clk;
  logic            rst_n;
  logic            rst_n_q = 1'b0;
  longint unsigned cycle;
  int              errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
  end

  // ===========================================================================
  // DUT ports
  // ===========================================================================
  logic                   s_tvalid;
  logic                   s_tready;
  logic [TDATA_IN_W-1:0]  s_tdata;
  logic [TUSER_W-1:0]     s_tuser;
  logic                   s_tlast;
  logic                   m_tvalid;
  logic                   m_tready;
  logic [TDATA_OUT_W-1:0] m_tdata;
  logic                   m_tlast;

  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic                   axil_awvalid;
  logic                   axil_awready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [3:0]             axil_wstrb;
  logic                   axil_wvalid;
  logic                   axil_wready;
  logic [1:0]             axil_bresp;
  logic                   axil_bvalid;
  logic                   axil_bready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic                   axil_arvalid;
  logic                   axil_arready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0]             axil_rresp;
  logic                   axil_rvalid;
  logic                   axil_rready;

  logic [AXI_ID_W-1:0]    axi_awid;
  logic [AXI_ADDR_W-1:0]  axi_awaddr;
  logic [7:0]             axi_awlen;
  logic [2:0]             axi_awsize;
  logic [1:0]             axi_awburst;
  logic                   axi_awvalid;
  logic                   axi_awready;
  logic [AXI_DATA_W-1:0]  axi_wdata;
  logic [7:0]             axi_wstrb;
  logic                   axi_wlast;
  logic                   axi_wvalid;
  logic                   axi_wready;
  logic [AXI_ID_W-1:0]    axi_bid;
  logic [1:0]             axi_bresp;
  logic                   axi_bvalid;
  logic                   axi_bready;
  logic [AXI_ID_W-1:0]    axi_arid;
  logic [AXI_ADDR_W-1:0]  axi_araddr;
  logic [7:0]             axi_arlen;
  logic [2:0]             axi_arsize;
  logic [1:0]             axi_arburst;
  logic                   axi_arvalid;
  logic                   axi_arready;
  logic [AXI_ID_W-1:0]    axi_rid;
  logic [AXI_DATA_W-1:0]  axi_rdata;
  logic [1:0]             axi_rresp;
  logic                   axi_rlast;
  logic                   axi_rvalid;
  logic                   axi_rready;
  logic                   irq;

  tol_top #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .K_MAX    (K_MAX),
      .NCP      (NCP),
      .MSG_WORDS(MSG_WORDS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_s_tvalid    (s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (s_tdata),
      .i_s_tuser     (s_tuser),
      .i_s_tlast     (s_tlast),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tlast     (m_tlast),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .o_axil_bresp  (axil_bresp),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .i_axi_awid    (axi_awid),
      .i_axi_awaddr  (axi_awaddr),
      .i_axi_awlen   (axi_awlen),
      .i_axi_awsize  (axi_awsize),
      .i_axi_awburst (axi_awburst),
      .i_axi_awvalid (axi_awvalid),
      .o_axi_awready (axi_awready),
      .i_axi_wdata   (axi_wdata),
      .i_axi_wstrb   (axi_wstrb),
      .i_axi_wlast   (axi_wlast),
      .i_axi_wvalid  (axi_wvalid),
      .o_axi_wready  (axi_wready),
      .o_axi_bid     (axi_bid),
      .o_axi_bresp   (axi_bresp),
      .o_axi_bvalid  (axi_bvalid),
      .i_axi_bready  (axi_bready),
      .i_axi_arid    (axi_arid),
      .i_axi_araddr  (axi_araddr),
      .i_axi_arlen   (axi_arlen),
      .i_axi_arsize  (axi_arsize),
      .i_axi_arburst (axi_arburst),
      .i_axi_arvalid (axi_arvalid),
      .o_axi_arready (axi_arready),
      .o_axi_rid     (axi_rid),
      .o_axi_rdata   (axi_rdata),
      .o_axi_rresp   (axi_rresp),
      .o_axi_rlast   (axi_rlast),
      .o_axi_rvalid  (axi_rvalid),
      .i_axi_rready  (axi_rready),
      .o_irq         (irq)
  );

  // ===========================================================================
  // Plusargs and files
  // ===========================================================================
  string host_path;
  string stim_path;
  string out_path;
  longint unsigned max_cycles;
  int    backpressure;
  int    seed;
  int    out_fd;

  initial begin
    if (!$value$plusargs("host=%s", host_path)) host_path = "host.txt";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("WATCHDOG: %0d cycles passed without the test finishing", max_cycles);
      $fwrite(out_fd, "WATCHDOG %0d\n", cycle);
      $fflush(out_fd);
      $fatal(1, "cycle watchdog");
    end
  end

  // ===========================================================================
  // Digitizer: beats at fixed cycles, never stopped
  // ===========================================================================
  typedef struct {
    longint unsigned        at;
    logic [TDATA_IN_W-1:0]  data;
    logic [TUSER_W-1:0]     user;
    logic                   last;
  } beat_t;

  beat_t beats[$];
  bit    stream_go;
  bit    stream_done;
  longint unsigned go_cycle;
  int    beats_lost;

  task automatic load_stim();
    int    fd;
    string tag;
    beat_t b;
    int    code;
    if (stim_path == "") return;
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d %h %h %d\n", tag, b.at, b.data, b.user, b.last);
      if (code == 5 && tag == "B") beats.push_back(b);
      else if (code > 0) $fatal(1, "bad stimulus line in %s", stim_path);
    end
    $fclose(fd);
  endtask

  // Beats are driven from a clocked block rather than from a task, so two
  // beats in consecutive cycles never race with the clearing of tvalid.
  int unsigned next_beat;

  // beat armed by the host for the first cycle after the next reset
  beat_t       first_beat;
  bit          first_beat_armed;
  int unsigned first_beat_due;
  int unsigned first_beat_sent;

  initial begin
    s_tvalid    = 1'b0;
    s_tdata     = '0;
    s_tuser     = '0;
    s_tlast     = 1'b0;
    stream_done = 1'b0;
    beats_lost  = 0;
    next_beat   = 0;
    load_stim();
  end

  initial begin
    first_beat_armed = 1'b0;
    first_beat_due   = 0;
  end

  initial first_beat_sent = 0;

  always @(posedge clk) begin
    if (s_tvalid && !(rst_n && s_tready)) beats_lost++;
    if (first_beat_due != first_beat_sent) begin
      s_tvalid        <= 1'b1;
      s_tdata         <= first_beat.data;
      s_tuser         <= first_beat.user;
      s_tlast         <= first_beat.last;
      first_beat_sent <= first_beat_due;
    end else if (stream_go && next_beat < beats.size()
        && cycle + 1 >= go_cycle + beats[next_beat].at) begin
      s_tvalid  <= 1'b1;
      s_tdata   <= beats[next_beat].data;
      s_tuser   <= beats[next_beat].user;
      s_tlast   <= beats[next_beat].last;
      next_beat <= next_beat + 1;
    end else begin
      s_tvalid <= 1'b0;
      if (stream_go && next_beat >= beats.size()) stream_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Output sink with backpressure
  // ===========================================================================
  int records;

  // backpressure changes the host placed at cycles after the digitizer start
  longint unsigned bp_at[$];
  int              bp_value[$];

  initial records = 0;

  always @(posedge clk) begin
    if (stream_go && bp_at.size() != 0 && cycle + 1 >= go_cycle + bp_at[0]) begin
      backpressure = bp_value[0];
      void'(bp_at.pop_front());
      void'(bp_value.pop_front());
    end
    m_tready <= ($urandom_range(99) >= backpressure);
    if (rst_n && m_tvalid && m_tready) begin
      $fwrite(out_fd, "O %0d %016h %0d\n", cycle, m_tdata, m_tlast);
      if (m_tlast) records++;
    end
  end

  // first cycle in which the first beat of a record is offered
  bit out_in_record;
  bit out_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_in_record <= 1'b0;
      out_held      <= 1'b0;
    end else begin
      if (m_tvalid && !out_in_record && !out_held) $fwrite(out_fd, "OF %0d\n", cycle);
      out_held <= m_tvalid && !m_tready;
      if (m_tvalid && m_tready) out_in_record <= !m_tlast;
    end
  end

  // ===========================================================================
  // Port monitor
  // ===========================================================================
  // Every transfer is logged with the cycle of its handshake, so the model is
  // driven by what the ports really did rather than by the script timing.
  typedef struct {
    longint unsigned        at;
    logic [AXI_DATA_W-1:0]  data;
    logic [7:0]             strb;
  } wbeat_t;

  bit                     lw_aw_seen;
  bit                     lw_w_seen;
  longint unsigned        lw_aw_at;
  longint unsigned        lw_w_at;
  logic [AXIL_ADDR_W-1:0] lw_addr;
  logic [AXIL_DATA_W-1:0] lw_data;
  logic [3:0]             lw_strb;
  bit                     lr_seen;
  longint unsigned        lr_at;
  logic [AXIL_ADDR_W-1:0] lr_addr;
  longint unsigned        last_ar_at;

  bit                     tw_seen;
  longint unsigned        tw_at;
  logic [AXI_ADDR_W-1:0]  tw_addr;
  logic [7:0]             tw_len;
  logic [2:0]             tw_size;
  logic [1:0]             tw_burst;
  logic [AXI_ID_W-1:0]    tw_id;
  wbeat_t                 tw_beats[$];
  bit                     tr_seen;
  longint unsigned        tr_at;
  logic [AXI_ADDR_W-1:0]  tr_addr;
  logic [7:0]             tr_len;
  logic [2:0]             tr_size;
  logic [1:0]             tr_burst;
  logic [AXI_ID_W-1:0]    tr_id;
  int                     tr_count;

  task automatic monitor_clear();
    lw_aw_seen = 1'b0;
    lw_w_seen  = 1'b0;
    lr_seen    = 1'b0;
    tw_seen    = 1'b0;
    tr_seen    = 1'b0;
    tr_count   = 0;
    tw_beats.delete();
  endtask

  initial monitor_clear();

  always @(posedge clk) begin
    wbeat_t wb;
    if (!rst_n) begin
      if (rst_n_q) $fwrite(out_fd, "RST %0d\n", cycle);
      monitor_clear();
    end else begin
      if (!rst_n_q) $fwrite(out_fd, "RUN %0d\n", cycle);

      // input stream
      if (s_tvalid && s_tready) begin
        $fwrite(out_fd, "B %0d %032h %012h %0d\n", cycle, s_tdata, s_tuser, s_tlast);
      end

      // AXI4-Lite responses first, so a response never pairs with a request
      // of its own cycle
      if (axil_bvalid && axil_bready) begin
        if (!(lw_aw_seen && lw_w_seen)) begin
          $display("ERROR: AXI4-Lite write response at cycle %0d without a write", cycle);
          errors++;
        end else begin
          $fwrite(out_fd, "RW %0d %03h %08h %01h %0d\n",
                  (lw_aw_at > lw_w_at) ? lw_aw_at : lw_w_at, lw_addr, lw_data, lw_strb,
                  axil_bresp);
        end
        lw_aw_seen = 1'b0;
        lw_w_seen  = 1'b0;
      end
      if (axil_rvalid && axil_rready) begin
        if (!lr_seen) begin
          $display("ERROR: AXI4-Lite read data at cycle %0d without a read", cycle);
          errors++;
        end else begin
          $fwrite(out_fd, "RR %0d %03h %08h %0d\n", lr_at, lr_addr, axil_rdata, axil_rresp);
        end
        lr_seen = 1'b0;
      end
      if (axil_awvalid && axil_awready) begin
        lw_aw_seen = 1'b1;
        lw_aw_at   = cycle;
        lw_addr    = axil_awaddr;
      end
      if (axil_wvalid && axil_wready) begin
        lw_w_seen = 1'b1;
        lw_w_at   = cycle;
        lw_data   = axil_wdata;
        lw_strb   = axil_wstrb;
      end
      if (axil_arvalid && axil_arready) begin
        lr_seen    = 1'b1;
        lr_at      = cycle;
        lr_addr    = axil_araddr;
        last_ar_at = cycle;
      end

      // AXI4 table port
      if (axi_bvalid && axi_bready) begin
        if (!tw_seen || tw_beats.size() != int'(tw_len) + 1) begin
          $display("ERROR: AXI4 write response at cycle %0d before the burst was sent", cycle);
          errors++;
        end else begin
          $fwrite(out_fd, "TW %0d %05h %0d %0d %0d %0h %0d\n", tw_at, tw_addr, tw_len,
                  tw_size, tw_burst, tw_id, axi_bresp);
          foreach (tw_beats[i]) begin
            $fwrite(out_fd, "TB %0d %016h %02h\n", tw_beats[i].at, tw_beats[i].data,
                    tw_beats[i].strb);
          end
        end
        tw_seen = 1'b0;
        tw_beats.delete();
      end
      if (axi_rvalid && axi_rready) begin
        if (!tr_seen) begin
          $display("ERROR: AXI4 read data at cycle %0d without a read", cycle);
          errors++;
        end else begin
          $fwrite(out_fd, "TR %0d %05h %0d %0d %0d %0h %016h %0d %0d %0h\n", tr_at, tr_addr,
                  tr_len, tr_size, tr_burst, tr_id, axi_rdata, axi_rresp, axi_rlast, axi_rid);
          tr_count++;
          if (axi_rlast) begin
            if (tr_count != int'(tr_len) + 1) begin
              $display("ERROR: AXI4 read of %0d beats ended after %0d", int'(tr_len) + 1,
                       tr_count);
              errors++;
            end
            tr_seen  = 1'b0;
            tr_count = 0;
          end
        end
      end
      if (axi_awvalid && axi_awready) begin
        tw_seen  = 1'b1;
        tw_at    = cycle;
        tw_addr  = axi_awaddr;
        tw_len   = axi_awlen;
        tw_size  = axi_awsize;
        tw_burst = axi_awburst;
        tw_id    = axi_awid;
      end
      if (axi_wvalid && axi_wready) begin
        wb.at   = cycle;
        wb.data = axi_wdata;
        wb.strb = axi_wstrb;
        tw_beats.push_back(wb);
      end
      if (axi_arvalid && axi_arready) begin
        tr_seen  = 1'b1;
        tr_at    = cycle;
        tr_addr  = axi_araddr;
        tr_len   = axi_arlen;
        tr_size  = axi_arsize;
        tr_burst = axi_arburst;
        tr_id    = axi_arid;
      end
    end
  end

  // interrupt level changes
  logic irq_q = 1'b0;

  always @(posedge clk) begin
    irq_q <= irq;
    if (cycle == 0 || irq !== irq_q) $fwrite(out_fd, "IRQ %0d %0d\n", cycle, irq);
  end

  // Ring head changes. The random runs take the cycles in which the ring
  // freed slots from here, because a load's end is not seen at the ports.
  logic [tol_pkg::SEQ_W-1:0] head_q = '0;

  always @(posedge clk) begin
    head_q <= dut.ring_head;
    if (dut.ring_head !== head_q) $fwrite(out_fd, "H %0d %0d\n", cycle, dut.ring_head);
  end

  // ===========================================================================
  // Host timing
  // ===========================================================================
  // The host drives its inputs on the falling edge and samples ready and
  // valid half a cycle later, just before the rising edge that completes the
  // handshake. Every host task starts and ends on a falling edge, so a
  // command after K drives the first cycle after reset.
  task automatic settle();
    #0.5;
  endtask

  task automatic next_fall();
    @(negedge clk);
  endtask

  // ===========================================================================
  // AXI4-Lite host
  // ===========================================================================
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    bit aw_hs;
    bit w_hs;
    axil_awaddr  = addr;
    axil_awvalid = 1'b1;
    axil_wdata   = data;
    axil_wstrb   = strb;
    axil_wvalid  = 1'b1;
    axil_bready  = 1'b1;
    aw_done      = 1'b0;
    w_done       = 1'b0;
    while (!(aw_done && w_done)) begin
      settle();
      aw_hs = axil_awvalid && axil_awready;
      w_hs  = axil_wvalid && axil_wready;
      next_fall();
      if (aw_hs) begin
        aw_done      = 1'b1;
        axil_awvalid = 1'b0;
      end
      if (w_hs) begin
        w_done      = 1'b1;
        axil_wvalid = 1'b0;
      end
    end
    forever begin
      settle();
      if (axil_bvalid) break;
      next_fall();
    end
    resp = axil_bresp;
    next_fall();
    axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    bit ar_hs;
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    axil_rready  = 1'b1;
    forever begin
      settle();
      ar_hs = axil_arready;
      next_fall();
      if (ar_hs) break;
    end
    axil_arvalid = 1'b0;
    forever begin
      settle();
      if (axil_rvalid) break;
      next_fall();
    end
    data = axil_rdata;
    resp = axil_rresp;
    next_fall();
    axil_rready = 1'b0;
  endtask

  // ===========================================================================
  // AXI4 host
  // ===========================================================================
  logic [AXI_DATA_W-1:0] burst_data[$];
  logic [7:0]            burst_strb[$];

  task automatic axi_write_burst(input logic [19:0] addr, input logic [3:0] id,
                                 input logic [1:0] kind, input logic [2:0] size,
                                 output logic [1:0] resp);
    int count;
    int beat;
    bit aw_done;
    bit aw_hs;
    bit w_hs;
    count       = burst_data.size();
    axi_awid    = id;
    axi_awaddr  = addr;
    axi_awlen   = 8'(count - 1);
    axi_awsize  = size;
    axi_awburst = kind;
    axi_awvalid = 1'b1;
    axi_bready  = 1'b1;
    axi_wdata   = burst_data[0];
    axi_wstrb   = burst_strb[0];
    axi_wlast   = (count == 1);
    axi_wvalid  = 1'b1;
    aw_done     = 1'b0;
    beat        = 0;
    while (!aw_done || beat < count) begin
      settle();
      aw_hs = axi_awvalid && axi_awready;
      w_hs  = axi_wvalid && axi_wready;
      next_fall();
      if (aw_hs) begin
        aw_done     = 1'b1;
        axi_awvalid = 1'b0;
      end
      if (w_hs) begin
        beat++;
        if (beat < count) begin
          axi_wdata = burst_data[beat];
          axi_wstrb = burst_strb[beat];
          axi_wlast = (beat == count - 1);
        end else begin
          axi_wvalid = 1'b0;
          axi_wlast  = 1'b0;
        end
      end
    end
    forever begin
      settle();
      if (axi_bvalid) break;
      next_fall();
    end
    resp = axi_bresp;
    if (axi_bid != id) begin
      $display("ERROR: BID %0h, expected %0h", axi_bid, id);
      errors++;
    end
    next_fall();
    axi_bready = 1'b0;
    burst_data.delete();
    burst_strb.delete();
  endtask

  // Burst of the queued beats, cut by a reset after the given cycles. The
  // valids drop as the reset begins, as a host in the same reset does.
  task automatic axi_write_cut(input logic [19:0] addr, input int cycles);
    int count;
    int beat;
    bit aw_hs;
    bit w_hs;
    count       = burst_data.size();
    axi_awid    = 4'h8;
    axi_awaddr  = addr;
    axi_awlen   = 8'(count - 1);
    axi_awsize  = 3'd3;
    axi_awburst = 2'b01;
    axi_awvalid = 1'b1;
    axi_bready  = 1'b1;
    axi_wdata   = burst_data[0];
    axi_wstrb   = burst_strb[0];
    axi_wlast   = (count == 1);
    axi_wvalid  = 1'b1;
    beat        = 0;
    repeat (cycles) begin
      settle();
      aw_hs = axi_awvalid && axi_awready;
      w_hs  = axi_wvalid && axi_wready;
      next_fall();
      if (aw_hs) axi_awvalid = 1'b0;
      if (w_hs) begin
        beat++;
        if (beat < count) begin
          axi_wdata = burst_data[beat];
          axi_wstrb = burst_strb[beat];
          axi_wlast = (beat == count - 1);
        end else begin
          axi_wvalid = 1'b0;
          axi_wlast  = 1'b0;
        end
      end
    end
    axi_awvalid = 1'b0;
    axi_wvalid  = 1'b0;
    axi_wlast   = 1'b0;
    axi_bready  = 1'b0;
    burst_data.delete();
    burst_strb.delete();
  endtask

  task automatic axi_read_single(input logic [19:0] addr, input logic [3:0] id,
                                 output logic [63:0] data, output logic [1:0] resp);
    bit ar_hs;
    axi_arid    = id;
    axi_araddr  = addr;
    axi_arlen   = 8'd0;
    axi_arsize  = 3'd3;
    axi_arburst = 2'b01;
    axi_arvalid = 1'b1;
    axi_rready  = 1'b1;
    forever begin
      settle();
      ar_hs = axi_arready;
      next_fall();
      if (ar_hs) break;
    end
    axi_arvalid = 1'b0;
    forever begin
      settle();
      if (axi_rvalid) break;
      next_fall();
    end
    data = axi_rdata;
    resp = axi_rresp;
    if (!axi_rlast || axi_rid != id) begin
      $display("ERROR: RLAST %0b RID %0h on a single read", axi_rlast, axi_rid);
      errors++;
    end
    next_fall();
    axi_rready = 1'b0;
  endtask

  // Each beat of the burst is logged by the port monitor.
  task automatic axi_read_burst(input logic [19:0] addr, input logic [3:0] id,
                                input int count);
    bit ar_hs;
    int beat;
    axi_arid    = id;
    axi_araddr  = addr;
    axi_arlen   = 8'(count - 1);
    axi_arsize  = 3'd3;
    axi_arburst = 2'b01;
    axi_arvalid = 1'b1;
    axi_rready  = 1'b1;
    forever begin
      settle();
      ar_hs = axi_arready;
      next_fall();
      if (ar_hs) break;
    end
    axi_arvalid = 1'b0;
    beat        = 0;
    while (beat < count) begin
      settle();
      if (axi_rvalid) begin
        if (axi_rlast != (beat == count - 1) || axi_rid != id) begin
          $display("ERROR: RLAST %0b RID %0h on beat %0d of a %0d-beat read", axi_rlast,
                   axi_rid, beat, count);
          errors++;
        end
        beat++;
      end
      next_fall();
    end
    axi_rready = 1'b0;
  endtask

  // ===========================================================================
  // Host script
  // ===========================================================================
  // One command a line, numbers in hex except the cycle counts and percent:
  //   R a v          AXI4-Lite write, OKAY expected
  //   S a v s r      AXI4-Lite write with strobe s, response r expected
  //   Q a v m        AXI4-Lite read, OKAY and (data & m) == v expected
  //   L a            AXI4-Lite read, logged for the model comparison
  //   P a m v        poll AXI4-Lite a until (data & m) == v
  //   T a d s        AXI4 write beat, consecutive addresses form INCR bursts
  //   X a d s r      AXI4 single write, response r expected
  //   M a d s b z r  AXI4 single write with burst type b and size z
  //   Y a d r        AXI4 single read, data d and response r expected
  //   Z a            AXI4 single read, logged for the model comparison
  //   F              send the pending T burst
  //   W n            wait n cycles
  //   U n            wait until n cycles after the digitizer start
  //   G              start the digitizer
  //   E              wait until every beat has been sent
  //   N n            wait until n records have been received
  //   K n            reset for n cycles, then continue at once
  //   KB t n a l d s AXI4 burst of l beats (data d, strobe s each) from a, cut
  //                  after t cycles by a reset of n cycles, then continue at once
  //   A d u l        input beat in the first cycle after the next reset
  //   I v            o_irq must be v
  //   B p            output backpressure of p percent from now on
  //   V n p          output backpressure of p percent from n cycles after the digitizer
  //                  start, in order of n
  //   C r a w b v s  AXI4-Lite read of a after r cycles beside a write of b (data v,
  //                  strobe s) after w cycles, the read logged as by L
  //   D t a d s w b v  AXI4 single write of a (data d, strobe s) after t cycles beside
  //                  an AXI4-Lite write of b = v after w cycles
  //   H r a w b d s  AXI4 single read of a after r cycles beside an AXI4 single write
  //                  of b (data d, strobe s) after w cycles
  //   J r a n w b    AXI4 read of n beats from a after r cycles beside an AXI4-Lite
  //                  read of b after w cycles, the register read logged as a Q line
  //                  without a check
  //   O d a v        AXI4-Lite write of a = v, offered so that the idle port accepts
  //                  it d cycles (d >= 1) after the last beat of the next record
  task automatic flush_burst(input logic [19:0] base);
    logic [1:0] resp;
    if (burst_data.size() == 0) return;
    axi_write_burst(base, 4'(burst_data.size()), 2'b01, 3'd3, resp);
    if (resp != RESP_OKAY) begin
      $display("ERROR: table burst at %05h answered %0d", base, resp);
      errors++;
    end
  endtask

  task automatic host();
    int    fd;
    string tag;
    logic [63:0] a, v, m, r, b, z;
    logic [31:0] rd32;
    logic [63:0] rd64;
    logic [1:0]  resp;
    logic [19:0] burst_base;
    logic [19:0] burst_next;
    logic [1:0]  pair_resp;
    int    pair_first;
    int    pair_second;
    longint unsigned count;
    int    code;
    fd = $fopen(host_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", host_path);
    burst_base = '0;
    burst_next = '0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag != "T") flush_burst(burst_base);
      case (tag)
        "R": begin
          void'($fscanf(fd, "%h %h\n", a, v));
          axil_write(12'(a), 32'(v), 4'hF, resp);
          if (resp != RESP_OKAY) begin
            $display("ERROR: register write %03h answered %0d", a, resp);
            errors++;
          end
        end
        "S": begin
          void'($fscanf(fd, "%h %h %h %h\n", a, v, m, r));
          axil_write(12'(a), 32'(v), 4'(m), resp);
          if (resp != 2'(r)) begin
            $display("ERROR: register write %03h answered %0d, expected %0d", a, resp, r);
            errors++;
          end
        end
        "Q": begin
          void'($fscanf(fd, "%h %h %h\n", a, v, m));
          axil_read(12'(a), rd32, resp);
          $fwrite(out_fd, "Q %0d %03h %08h %0d\n", last_ar_at, 12'(a), rd32, resp);
          if ((64'(rd32) & m) != v || resp != RESP_OKAY) begin
            $display("ERROR: register %03h read %08h/%0d, expected %08h under mask %08h", a,
                     rd32, resp, v, m);
            errors++;
          end
        end
        "L": begin
          void'($fscanf(fd, "%h\n", a));
          axil_read(12'(a), rd32, resp);
          $fwrite(out_fd, "L %0d %03h %08h %0d\n", last_ar_at, 12'(a), rd32, resp);
        end
        "P": begin
          void'($fscanf(fd, "%h %h %h\n", a, m, v));
          do begin
            axil_read(12'(a), rd32, resp);
          end while ((64'(rd32) & m) != v);
        end
        "T": begin
          void'($fscanf(fd, "%h %h %h\n", a, v, m));
          if (burst_data.size() != 0 && (20'(a) != burst_next || burst_data.size() == 16)) begin
            flush_burst(burst_base);
          end
          if (burst_data.size() == 0) burst_base = 20'(a);
          burst_data.push_back(v);
          burst_strb.push_back(8'(m));
          burst_next = 20'(a) + 20'd8;
        end
        "X": begin
          void'($fscanf(fd, "%h %h %h %h\n", a, v, m, r));
          burst_data.push_back(v);
          burst_strb.push_back(8'(m));
          axi_write_burst(20'(a), 4'h5, 2'b01, 3'd3, resp);
          $fwrite(out_fd, "X %05h %0d\n", 20'(a), resp);
          if (resp != 2'(r)) begin
            $display("ERROR: table write %05h answered %0d, expected %0d", a, resp, r);
            errors++;
          end
        end
        "M": begin
          void'($fscanf(fd, "%h %h %h %h %h %h\n", a, v, m, b, z, r));
          burst_data.push_back(v);
          burst_strb.push_back(8'(m));
          axi_write_burst(20'(a), 4'h6, 2'(b), 3'(z), resp);
          $fwrite(out_fd, "X %05h %0d\n", 20'(a), resp);
          if (resp != 2'(r)) begin
            $display("ERROR: table write %05h (burst %0d size %0d) answered %0d, expected %0d",
                     a, b, z, resp, r);
            errors++;
          end
        end
        "Y": begin
          void'($fscanf(fd, "%h %h %h\n", a, v, r));
          axi_read_single(20'(a), 4'h9, rd64, resp);
          $fwrite(out_fd, "Y %05h %016h %0d\n", 20'(a), rd64, resp);
          if (rd64 != v || resp != 2'(r)) begin
            $display("ERROR: table read %05h gave %016h/%0d, expected %016h/%0d", a, rd64, resp,
                     v, r);
            errors++;
          end
        end
        "Z": begin
          void'($fscanf(fd, "%h\n", a));
          axi_read_single(20'(a), 4'hA, rd64, resp);
        end
        "C": begin
          void'($fscanf(fd, "%d %h %d %h %h %h\n", pair_first, a, pair_second, b, v, m));
          fork
            begin
              repeat (pair_first) next_fall();
              axil_read(12'(a), rd32, resp);
              $fwrite(out_fd, "L %0d %03h %08h %0d\n", last_ar_at, 12'(a), rd32, resp);
            end
            begin
              repeat (pair_second) next_fall();
              axil_write(12'(b), 32'(v), 4'(m), pair_resp);
            end
          join
        end
        "D": begin
          void'($fscanf(fd, "%d %h %h %h %d %h %h\n", pair_first, a, v, m, pair_second, b, r));
          burst_data.push_back(v);
          burst_strb.push_back(8'(m));
          fork
            begin
              repeat (pair_first) next_fall();
              axi_write_burst(20'(a), 4'h7, 2'b01, 3'd3, resp);
            end
            begin
              repeat (pair_second) next_fall();
              axil_write(12'(b), 32'(r), 4'hF, pair_resp);
            end
          join
        end
        "H": begin
          void'($fscanf(fd, "%d %h %d %h %h %h\n", pair_first, a, pair_second, b, v, m));
          burst_data.push_back(v);
          burst_strb.push_back(8'(m));
          fork
            begin
              repeat (pair_first) next_fall();
              axi_read_single(20'(a), 4'hB, rd64, resp);
            end
            begin
              repeat (pair_second) next_fall();
              axi_write_burst(20'(b), 4'hC, 2'b01, 3'd3, pair_resp);
            end
          join
        end
        "J": begin
          void'($fscanf(fd, "%d %h %d %d %h\n", pair_first, a, count, pair_second, b));
          fork
            begin
              repeat (pair_first) next_fall();
              axi_read_burst(20'(a), 4'hD, int'(count));
            end
            begin
              repeat (pair_second) next_fall();
              axil_read(12'(b), rd32, resp);
              $fwrite(out_fd, "Q %0d %03h %08h %0d\n", last_ar_at, 12'(b), rd32, resp);
            end
          join
        end
        "O": begin
          void'($fscanf(fd, "%d %h %h\n", count, a, v));
          pair_first = records;
          while (records == pair_first) next_fall();
          repeat (int'(count) - 1) next_fall();
          axil_write(12'(a), 32'(v), 4'hF, resp);
          if (resp != RESP_OKAY) begin
            $display("ERROR: register write %03h answered %0d", a, resp);
            errors++;
          end
        end
        "F": ;
        "W": begin
          void'($fscanf(fd, "%d\n", count));
          repeat (int'(count)) next_fall();
        end
        "U": begin
          void'($fscanf(fd, "%d\n", count));
          while (cycle < go_cycle + count) next_fall();
        end
        "G": begin
          go_cycle  = cycle;
          stream_go = 1'b1;
          $fwrite(out_fd, "G %0d\n", go_cycle);
        end
        "E": begin
          wait (stream_done || beats.size() == 0);
          next_fall();
        end
        "N": begin
          void'($fscanf(fd, "%d\n", count));
          while (records < int'(count)) next_fall();
        end
        "K": begin
          void'($fscanf(fd, "%d\n", count));
          rst_n = 1'b0;
          repeat (int'(count) - 1) next_fall();
          if (first_beat_armed) begin
            first_beat_due++;
            first_beat_armed = 1'b0;
          end
          next_fall();
          rst_n = 1'b1;
        end
        "KB": begin
          void'($fscanf(fd, "%d %d %h %d", pair_first, count, a, pair_second));
          repeat (pair_second) begin
            void'($fscanf(fd, "%h %h", v, m));
            burst_data.push_back(v);
            burst_strb.push_back(8'(m));
          end
          axi_write_cut(20'(a), pair_first);
          rst_n = 1'b0;
          repeat (int'(count) - 1) next_fall();
          if (first_beat_armed) begin
            first_beat_due++;
            first_beat_armed = 1'b0;
          end
          next_fall();
          rst_n = 1'b1;
        end
        "A": begin
          void'($fscanf(fd, "%h %h %d\n", first_beat.data, first_beat.user, first_beat.last));
          first_beat_armed = 1'b1;
        end
        "I": begin
          void'($fscanf(fd, "%h\n", v));
          settle();
          $fwrite(out_fd, "I %0d %0d\n", cycle, irq);
          if (irq != v[0]) begin
            $display("ERROR: o_irq %0b at cycle %0d, expected %0b", irq, cycle, v[0]);
            errors++;
          end
          next_fall();
        end
        "B": begin
          void'($fscanf(fd, "%d\n", count));
          backpressure = int'(count);
        end
        "V": begin
          void'($fscanf(fd, "%d %d\n", count, v));
          bp_at.push_back(count);
          bp_value.push_back(int'(v));
        end
        default: $fatal(1, "unknown host command %s", tag);
      endcase
    end
    flush_burst(burst_base);
    $fclose(fd);
  endtask

  longint unsigned done_at;

  initial begin
    errors       = 0;
    cycle        = 0;
    stream_go    = 1'b0;
    rst_n        = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_bready  = 1'b0;
    axil_arvalid = 1'b0;
    axil_rready  = 1'b0;
    axil_awaddr  = '0;
    axil_wdata   = '0;
    axil_wstrb   = '0;
    axil_araddr  = '0;
    axi_awvalid  = 1'b0;
    axi_wvalid   = 1'b0;
    axi_wlast    = 1'b0;
    axi_bready   = 1'b0;
    axi_arvalid  = 1'b0;
    axi_rready   = 1'b0;
    axi_awid     = '0;
    axi_awaddr   = '0;
    axi_awlen    = '0;
    axi_awsize   = '0;
    axi_awburst  = '0;
    axi_wdata    = '0;
    axi_wstrb    = '0;
    axi_arid     = '0;
    axi_araddr   = '0;
    axi_arlen    = '0;
    axi_arsize   = '0;
    axi_arburst  = '0;
    repeat (4) next_fall();
    rst_n = 1'b1;
    host();
    wait (stream_done || beats.size() == 0);
    repeat (20) @(posedge clk);
    done_at = cycle;

    // The port monitors of this edge may run after this block, so the log is
    // closed half a cycle later, once their lines are written.
    next_fall();
    $fwrite(out_fd, "DONE %0d errors %0d records %0d lost %0d\n", done_at, errors, records,
            beats_lost);
    $fclose(out_fd);
    $display("tb_top: %0d records, %0d errors, %0d cycles", records, errors, done_at);
    if (errors != 0) $fatal(1, "tb_top: %0d errors", errors);
    $finish;
  end

  // ===========================================================================
  // Port assertions
  // ===========================================================================
  property p_stable_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) (valid && !ready) |=> (valid && $stable(payload));
  endproperty

  a_m_axis_hold : assert property (p_stable_until_ready(m_tvalid, m_tready, {m_tdata, m_tlast}));
  a_axil_b_hold : assert property (p_stable_until_ready(axil_bvalid, axil_bready, axil_bresp));
  a_axil_r_hold : assert property (p_stable_until_ready(axil_rvalid, axil_rready,
                                                        {axil_rdata, axil_rresp}));
  a_axi_b_hold : assert property (p_stable_until_ready(axi_bvalid, axi_bready, {axi_bid, axi_bresp}));
  a_axi_r_hold : assert property (p_stable_until_ready(axi_rvalid, axi_rready,
                                                       {axi_rid, axi_rdata, axi_rresp, axi_rlast}));

  // nothing accepted or offered in reset
  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |-> !(s_tready || m_tvalid || axil_awready || axil_wready || axil_bvalid
                   || axil_arready || axil_rvalid || axi_awready || axi_wready
                   || axi_bvalid || axi_arready || axi_rvalid || irq));

  // the digitizer is never stopped
  a_stream_ready : assert property (@(posedge clk) rst_n |-> s_tready);

  // every offered transfer is taken in the first cycle after reset
  a_first_cycle : assert property (@(posedge clk)
      (rst_n && !rst_n_q) |-> ((!axil_awvalid || axil_awready) && (!axil_wvalid || axil_wready)
                               && (!axil_arvalid || axil_arready) && (!axi_awvalid || axi_awready)
                               && (!axi_arvalid || axi_arready)));

  // register port answers only OKAY or DECERR, the table port never EXOKAY
  a_axil_bresp : assert property (@(posedge clk) disable iff (!rst_n)
      axil_bvalid |-> (axil_bresp == RESP_OKAY || axil_bresp == RESP_DECERR));
  a_axil_rresp : assert property (@(posedge clk) disable iff (!rst_n)
      axil_rvalid |-> (axil_rresp == RESP_OKAY || axil_rresp == RESP_DECERR));
  a_axi_bresp : assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid |-> (axi_bresp != 2'b01));
  a_axi_rresp : assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid |-> (axi_rresp == RESP_OKAY || axi_rresp == RESP_DECERR));

endmodule
