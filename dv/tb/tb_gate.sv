// =============================================================================
// tb_gate.sv : gate-level testbench of the tol_top netlist in Icarus
// =============================================================================

`timescale 1ns / 1ps

module tb_gate;

  import tol_pkg::*;

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic            clk;
  logic            rst_n;
  logic            rst_n_q;
  longint unsigned cycle;
  int              errors;
  int              x_errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial rst_n_q = 1'b0;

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

  // The netlist has no parameters: its size is the one it was synthesized at.
  tol_top dut (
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
  reg [8*512-1:0]  host_path;
  reg [8*512-1:0]  stim_path;
  reg [8*512-1:0]  out_path;
  longint unsigned max_cycles;
  int              backpressure;
  int              seed;
  int              out_fd;

  initial begin
    if (!$value$plusargs("host=%s", host_path)) host_path = "host.txt";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %0s", out_path);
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
  // Control outputs known after reset
  // ===========================================================================
  // Checked at every rising edge from the first cycle out of reset, so a flop
  // that reset does not reach shows up as an X on a handshake. Data and IDs
  // must be known while their valid is asserted.
  wire [22:0] control = {
    s_tready, m_tvalid, m_tlast, axil_awready, axil_wready, axil_bvalid, axil_bresp,
    axil_arready, axil_rvalid, axil_rresp, axi_awready, axi_wready, axi_bvalid, axi_bresp,
    axi_arready, axi_rvalid, axi_rresp, axi_rlast, irq
  };

  wire [3:0] data_valid = {m_tvalid, axil_rvalid, axi_bvalid, axi_rvalid};
  wire [3:0] data_known = {
    ^m_tdata !== 1'bx, ^axil_rdata !== 1'bx, ^axi_bid !== 1'bx, ^{axi_rid, axi_rdata} !== 1'bx
  };

  longint unsigned control_checks;

  initial control_checks = 0;

  always @(posedge clk) begin
    if (rst_n && rst_n_q) begin
      control_checks <= control_checks + 1;
      if (^control === 1'bx) begin
        if (x_errors < 10) begin
          $display("ERROR: control output unknown at cycle %0d: %b", cycle, control);
        end
        x_errors = x_errors + 1;
        errors   = errors + 1;
      end
      if ((data_valid & ~data_known) != 4'd0) begin
        $display("ERROR: data unknown with its valid at cycle %0d: valid %b known %b", cycle,
                 data_valid, data_known);
        errors = errors + 1;
      end
    end
  end

  // ===========================================================================
  // Digitizer: beats at fixed cycles, never stopped
  // ===========================================================================
  longint unsigned       beat_at[$];
  logic [TDATA_IN_W-1:0] beat_data[$];
  logic [TUSER_W-1:0]    beat_user[$];
  logic                  beat_last[$];
  bit                    stream_go;
  bit                    stream_done;
  longint unsigned       go_cycle;
  int                    beats_lost;
  int unsigned           next_beat;

  task automatic load_stim();
    int                    fd;
    int                    code;
    logic [7:0]            tag;
    longint unsigned       at;
    logic [TDATA_IN_W-1:0] data;
    logic [TUSER_W-1:0]    user;
    int                    last;
    if (stim_path == "") return;
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", stim_path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, " %c", tag);
      if (code != 1) break;
      code = $fscanf(fd, "%d %h %h %d\n", at, data, user, last);
      if (tag != "B" || code != 4) $fatal(1, "bad stimulus line in %0s", stim_path);
      beat_at.push_back(at);
      beat_data.push_back(data);
      beat_user.push_back(user);
      beat_last.push_back(last[0]);
    end
    $fclose(fd);
  endtask

  // beat armed by the host for the first cycle after the next reset
  logic [TDATA_IN_W-1:0] first_data;
  logic [TUSER_W-1:0]    first_user;
  logic                  first_last;
  bit                    first_beat_armed;
  int unsigned           first_beat_due;
  int unsigned           first_beat_sent;

  initial begin
    s_tvalid         = 1'b0;
    s_tdata          = '0;
    s_tuser          = '0;
    s_tlast          = 1'b0;
    stream_done      = 1'b0;
    beats_lost       = 0;
    next_beat        = 0;
    first_beat_armed = 1'b0;
    first_beat_due   = 0;
    first_beat_sent  = 0;
    load_stim();
  end

  always @(posedge clk) begin
    if (s_tvalid && !(rst_n && s_tready)) beats_lost = beats_lost + 1;
    if (first_beat_due != first_beat_sent) begin
      s_tvalid        <= 1'b1;
      s_tdata         <= first_data;
      s_tuser         <= first_user;
      s_tlast         <= first_last;
      first_beat_sent <= first_beat_due;
    end else if (stream_go && next_beat < beat_at.size()
        && cycle + 1 >= go_cycle + beat_at[next_beat]) begin
      s_tvalid  <= 1'b1;
      s_tdata   <= beat_data[next_beat];
      s_tuser   <= beat_user[next_beat];
      s_tlast   <= beat_last[next_beat];
      next_beat <= next_beat + 1;
    end else begin
      s_tvalid <= 1'b0;
      if (stream_go && next_beat >= beat_at.size()) stream_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Output sink with backpressure
  // ===========================================================================
  int records;

  initial records = 0;

  always @(posedge clk) begin
    m_tready <= ($urandom % 100 >= backpressure);
    if (rst_n && m_tvalid && m_tready) begin
      $fwrite(out_fd, "O %0d %016h %0d\n", cycle, m_tdata, m_tlast);
      if (m_tlast) records = records + 1;
    end
  end

  // ===========================================================================
  // Port monitor
  // ===========================================================================
  // Same log lines as tb_top, so the top-level checker reads this log.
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
  longint unsigned        tw_beat_at[$];
  logic [AXI_DATA_W-1:0]  tw_beat_data[$];
  logic [7:0]             tw_beat_strb[$];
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
    tw_beat_at.delete();
    tw_beat_data.delete();
    tw_beat_strb.delete();
  endtask

  initial monitor_clear();

  always @(posedge clk) begin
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
          errors = errors + 1;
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
          errors = errors + 1;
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
        if (!tw_seen || tw_beat_at.size() != tw_len + 1) begin
          $display("ERROR: AXI4 write response at cycle %0d before the burst was sent", cycle);
          errors = errors + 1;
        end else begin
          $fwrite(out_fd, "TW %0d %05h %0d %0d %0d %0h %0d\n", tw_at, tw_addr, tw_len,
                  tw_size, tw_burst, tw_id, axi_bresp);
          foreach (tw_beat_at[i]) begin
            $fwrite(out_fd, "TB %0d %016h %02h\n", tw_beat_at[i], tw_beat_data[i],
                    tw_beat_strb[i]);
          end
        end
        tw_seen = 1'b0;
        tw_beat_at.delete();
        tw_beat_data.delete();
        tw_beat_strb.delete();
      end
      if (axi_rvalid && axi_rready) begin
        if (!tr_seen) begin
          $display("ERROR: AXI4 read data at cycle %0d without a read", cycle);
          errors = errors + 1;
        end else begin
          $fwrite(out_fd, "TR %0d %05h %0d %0d %0d %0h %016h %0d %0d %0h\n", tr_at, tr_addr,
                  tr_len, tr_size, tr_burst, tr_id, axi_rdata, axi_rresp, axi_rlast, axi_rid);
          tr_count = tr_count + 1;
          if (axi_rlast) begin
            if (tr_count != tr_len + 1) begin
              $display("ERROR: AXI4 read of %0d beats ended after %0d", tr_len + 1, tr_count);
              errors = errors + 1;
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
        tw_beat_at.push_back(cycle);
        tw_beat_data.push_back(axi_wdata);
        tw_beat_strb.push_back(axi_wstrb);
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
  logic irq_q;

  initial irq_q = 1'b0;

  always @(posedge clk) begin
    irq_q <= irq;
    if (cycle == 0 || irq !== irq_q) $fwrite(out_fd, "IRQ %0d %0d\n", cycle, irq);
  end

  // ===========================================================================
  // Port checks
  // ===========================================================================
  // Procedural forms of the tb_top port assertions that Icarus can run.
  logic quiet_q;

  always @(posedge clk) begin
    if (!rst_n && rst_n_q === 1'b0 && cycle > 2) begin
      if (s_tready || m_tvalid || axil_awready || axil_wready || axil_bvalid || axil_arready
          || axil_rvalid || axi_awready || axi_wready || axi_bvalid || axi_arready
          || axi_rvalid || irq) begin
        $display("ERROR: a port offers or accepts a transfer in reset at cycle %0d", cycle);
        errors = errors + 1;
      end
    end
    if (rst_n && rst_n_q && s_tready !== 1'b1) begin
      $display("ERROR: o_s_tready low out of reset at cycle %0d", cycle);
      errors = errors + 1;
    end
  end

  // ===========================================================================
  // Host timing
  // ===========================================================================
  // The host drives its inputs on the falling edge and samples ready and
  // valid half a cycle later, as tb_top does.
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
    settle();
    while (axil_bvalid !== 1'b1) begin
      next_fall();
      settle();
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
    ar_hs        = 1'b0;
    while (!ar_hs) begin
      settle();
      ar_hs = axil_arready;
      next_fall();
    end
    axil_arvalid = 1'b0;
    settle();
    while (axil_rvalid !== 1'b1) begin
      next_fall();
      settle();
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
    axi_awlen   = count - 1;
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
        beat = beat + 1;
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
    settle();
    while (axi_bvalid !== 1'b1) begin
      next_fall();
      settle();
    end
    resp = axi_bresp;
    if (axi_bid !== id) begin
      $display("ERROR: BID %0h, expected %0h", axi_bid, id);
      errors = errors + 1;
    end
    next_fall();
    axi_bready = 1'b0;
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
    ar_hs       = 1'b0;
    while (!ar_hs) begin
      settle();
      ar_hs = axi_arready;
      next_fall();
    end
    axi_arvalid = 1'b0;
    settle();
    while (axi_rvalid !== 1'b1) begin
      next_fall();
      settle();
    end
    data = axi_rdata;
    resp = axi_rresp;
    if (axi_rlast !== 1'b1 || axi_rid !== id) begin
      $display("ERROR: RLAST %0b RID %0h on a single read", axi_rlast, axi_rid);
      errors = errors + 1;
    end
    next_fall();
    axi_rready = 1'b0;
  endtask

  // ===========================================================================
  // Host script
  // ===========================================================================
  // The command set and meaning of tb_top (see its command table). Tags are
  // read as single characters, because Icarus mishandles a case on strings.
  task automatic flush_burst(input logic [19:0] base);
    logic [1:0] resp;
    if (burst_data.size() == 0) return;
    axi_write_burst(base, burst_data.size(), 2'b01, 3'd3, resp);
    if (resp !== RESP_OKAY) begin
      $display("ERROR: table burst at %05h answered %0d", base, resp);
      errors = errors + 1;
    end
  endtask

  task automatic host();
    int              fd;
    int              code;
    logic [7:0]      tag;
    logic [63:0]     a;
    logic [63:0]     v;
    logic [63:0]     m;
    logic [63:0]     r;
    logic [63:0]     b;
    logic [63:0]     z;
    logic [31:0]     rd32;
    logic [63:0]     rd64;
    logic [1:0]      resp;
    logic [19:0]     burst_base;
    logic [19:0]     burst_next;
    longint unsigned count;
    int              last;
    fd = $fopen(host_path, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", host_path);
    burst_base = '0;
    burst_next = '0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, " %c", tag);
      if (code != 1) break;
      if (tag != "T") flush_burst(burst_base);
      case (tag)
        "R": begin
          code = $fscanf(fd, "%h %h\n", a, v);
          axil_write(a[11:0], v[31:0], 4'hF, resp);
          if (resp !== RESP_OKAY) begin
            $display("ERROR: register write %03h answered %0d", a, resp);
            errors = errors + 1;
          end
        end
        "S": begin
          code = $fscanf(fd, "%h %h %h %h\n", a, v, m, r);
          axil_write(a[11:0], v[31:0], m[3:0], resp);
          if (resp !== r[1:0]) begin
            $display("ERROR: register write %03h answered %0d, expected %0d", a, resp, r);
            errors = errors + 1;
          end
        end
        "Q": begin
          code = $fscanf(fd, "%h %h %h\n", a, v, m);
          axil_read(a[11:0], rd32, resp);
          $fwrite(out_fd, "Q %0d %03h %08h %0d\n", last_ar_at, a[11:0], rd32, resp);
          if ((({32'd0, rd32} & m) !== v) || resp !== RESP_OKAY) begin
            $display("ERROR: register %03h read %08h/%0d, expected %08h under mask %08h", a,
                     rd32, resp, v, m);
            errors = errors + 1;
          end
        end
        "L": begin
          code = $fscanf(fd, "%h\n", a);
          axil_read(a[11:0], rd32, resp);
          $fwrite(out_fd, "L %0d %03h %08h %0d\n", last_ar_at, a[11:0], rd32, resp);
        end
        "P": begin
          code = $fscanf(fd, "%h %h %h\n", a, m, v);
          axil_read(a[11:0], rd32, resp);
          while (({32'd0, rd32} & m) !== v) axil_read(a[11:0], rd32, resp);
        end
        "T": begin
          code = $fscanf(fd, "%h %h %h\n", a, v, m);
          if (burst_data.size() != 0 && (a[19:0] != burst_next || burst_data.size() == 16)) begin
            flush_burst(burst_base);
          end
          if (burst_data.size() == 0) burst_base = a[19:0];
          burst_data.push_back(v);
          burst_strb.push_back(m[7:0]);
          burst_next = a[19:0] + 20'd8;
        end
        "X": begin
          code = $fscanf(fd, "%h %h %h %h\n", a, v, m, r);
          burst_data.push_back(v);
          burst_strb.push_back(m[7:0]);
          axi_write_burst(a[19:0], 4'h5, 2'b01, 3'd3, resp);
          $fwrite(out_fd, "X %05h %0d\n", a[19:0], resp);
          if (resp !== r[1:0]) begin
            $display("ERROR: table write %05h answered %0d, expected %0d", a, resp, r);
            errors = errors + 1;
          end
        end
        "M": begin
          code = $fscanf(fd, "%h %h %h %h %h %h\n", a, v, m, b, z, r);
          burst_data.push_back(v);
          burst_strb.push_back(m[7:0]);
          axi_write_burst(a[19:0], 4'h6, b[1:0], z[2:0], resp);
          $fwrite(out_fd, "X %05h %0d\n", a[19:0], resp);
          if (resp !== r[1:0]) begin
            $display("ERROR: table write %05h (burst %0d size %0d) answered %0d, expected %0d",
                     a, b, z, resp, r);
            errors = errors + 1;
          end
        end
        "Y": begin
          code = $fscanf(fd, "%h %h %h\n", a, v, r);
          axi_read_single(a[19:0], 4'h9, rd64, resp);
          $fwrite(out_fd, "Y %05h %016h %0d\n", a[19:0], rd64, resp);
          if (rd64 !== v || resp !== r[1:0]) begin
            $display("ERROR: table read %05h gave %016h/%0d, expected %016h/%0d", a, rd64, resp,
                     v, r);
            errors = errors + 1;
          end
        end
        "Z": begin
          code = $fscanf(fd, "%h\n", a);
          axi_read_single(a[19:0], 4'hA, rd64, resp);
        end
        "F": ;
        "W": begin
          code = $fscanf(fd, "%d\n", count);
          repeat (count) next_fall();
        end
        "U": begin
          code = $fscanf(fd, "%d\n", count);
          while (cycle < go_cycle + count) next_fall();
        end
        "G": begin
          go_cycle  = cycle;
          stream_go = 1'b1;
          $fwrite(out_fd, "G %0d\n", go_cycle);
        end
        "E": begin
          while (!(stream_done || beat_at.size() == 0)) @(posedge clk);
          next_fall();
        end
        "N": begin
          code = $fscanf(fd, "%d\n", count);
          while (records < count) next_fall();
        end
        "K": begin
          code = $fscanf(fd, "%d\n", count);
          rst_n = 1'b0;
          repeat (count - 1) next_fall();
          if (first_beat_armed) begin
            first_beat_due   = first_beat_due + 1;
            first_beat_armed = 1'b0;
          end
          next_fall();
          rst_n = 1'b1;
        end
        "A": begin
          code = $fscanf(fd, "%h %h %d\n", first_data, first_user, last);
          first_last       = last[0];
          first_beat_armed = 1'b1;
        end
        "I": begin
          code = $fscanf(fd, "%h\n", v);
          settle();
          $fwrite(out_fd, "I %0d %0d\n", cycle, irq);
          if (irq !== v[0]) begin
            $display("ERROR: o_irq %0b at cycle %0d, expected %0b", irq, cycle, v[0]);
            errors = errors + 1;
          end
          next_fall();
        end
        "B": begin
          code = $fscanf(fd, "%d\n", count);
          backpressure = count;
        end
        default: $fatal(1, "unknown host command %c", tag);
      endcase
    end
    flush_burst(burst_base);
    $fclose(fd);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Every flop of the netlist starts at X. Reset is held for eight cycles.
  initial begin
    errors       = 0;
    x_errors     = 0;
    cycle        = 0;
    stream_go    = 1'b0;
    rst_n        = 1'b0;
    m_tready     = 1'b0;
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
    repeat (8) next_fall();
    rst_n = 1'b1;
    host();
    while (!(stream_done || beat_at.size() == 0)) @(posedge clk);
    repeat (20) @(posedge clk);
    if (control_checks == 0) begin
      $display("ERROR: control outputs were never checked out of reset");
      errors = errors + 1;
    end
    $fwrite(out_fd, "DONE %0d errors %0d records %0d lost %0d\n", cycle, errors, records,
            beats_lost);
    $fclose(out_fd);
    $display("tb_gate: %0d records, %0d errors, %0d unknown control cycles of %0d, %0d cycles",
             records, errors, x_errors, control_checks, cycle);
    if (errors != 0) $fatal(1, "tb_gate: %0d errors", errors);
    $finish;
  end

endmodule
