// =============================================================================
// tb_csr.sv : tol_csr and tol_commit testbench, script-driven
// =============================================================================

module tb_csr;

  import tol_pkg::*;

  // ===========================================================================
  // Script
  // ===========================================================================
  // One command a line, numbers in hex:
  //   reset n                       hold reset for n cycles
  //   idle n                        wait n cycles
  //   lw addr data strb mode        AXI4-Lite write, mode 0 AW with W, 1 AW
  //                                 first, 2 W first
  //   lr addr                       AXI4-Lite read
  //   lrw raddr waddr data strb     read and write handshaken in one cycle
  //   lwe addr data strb class early during late
  //                                 write with events one cycle before,
  //                                 in and one cycle after its handshake
  //   ev class count                fault events for one cycle
  //   pulse name value              one-cycle input pulse
  //   set name value                input level or testbench mode
  //   aw id addr len size burst     AXI4 write burst, len+1 "d data strb"
  //                                 lines follow
  //   ar id addr len size burst     AXI4 read burst
  //   awr                           the next aw and ar run concurrently
  //   bg                            the next aw or ar runs in the background
  //   join                          wait for the background burst
  //   lre addr class early during late
  //                                 read with events one cycle before, in
  //                                 and one cycle after its handshake
  //   lwr waddr data strb raddr gap write, then a read handshaken gap cycles
  //                                 after it
  //   recx gap op addr data strb    collect one record, then a write (op 1)
  //                                 or read (op 0) handshaken gap cycles
  //                                 after its last beat
  //   peek                          output levels
  //   cfg                           active configuration
  //   pulses                        pulse counts since the last pulses
  //   preload class value           force a counter for one cycle
  //   hdr window tag committed length final erased start iter_x iter_z
  //       restart_x restart_z conv_x conv_z budget_x budget_z osd_x osd_z
  //   word typ meas round index bits
  //   rec                           collect one record
  //   end
  localparam int unsigned OWNERS = 3;

  // ===========================================================================
  // Clock, reset and cycle counter
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "tb_csr: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // DUT signals
  // ===========================================================================
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [7:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  logic irq;
  logic run;
  dec_cfg_t cfg;
  logic active_copy;
  logic [3:0] gap;
  logic [3:0] confirm;
  logic [15:0] idle;
  logic [15:0] rate_interval;
  logic [3:0] rate_burst;
  logic drain_req;
  logic drain_pending;
  logic drain_done;
  logic tb_drain_done;
  logic window_drain_pending;
  logic busy;
  logic [4:0] ring_level;
  logic [4:0] backlog;
  logic swap_pending;
  logic swap_grant;
  logic swap_done;
  logic noise_swap;
  logic noise_pending;
  logic noise_swap_done;
  logic [GROUP_W-1:0] shadow_g_x;
  logic [GROUP_W-1:0] shadow_g_z;
  logic shadow_ok_x;
  logic shadow_ok_z;
  logic [9:0] shadow_slots_x;
  logic [9:0] shadow_slots_z;
  logic [15:0] iter_len_x;
  logic [15:0] iter_len_z;
  logic [FAULT_NUM-1:0][4:0] fault_inc;
  logic [2:0] clamp_inc;
  logic rounds_inc;
  logic tb_record_done;
  logic tb_unconverged;
  logic tb_osd_corrected;
  logic tb_osd_failed;
  logic tb_latency_valid;
  logic [31:0] tb_latency;
  logic record_done;
  logic unconverged;
  logic latency_valid;
  logic [31:0] latency;
  logic commit_record_done;
  logic commit_unconverged;
  logic commit_osd_corrected;
  logic commit_osd_failed;
  logic osd_corrected;
  logic osd_failed;
  logic commit_latency_valid;
  logic [31:0] commit_latency;
  logic [31:0] commit_stamp;
  logic mask_busy;
  tab_req_t tab;
  logic [OWNERS-1:0] tab_valid;
  logic [OWNERS-1:0] tab_ready;
  logic [OWNERS-1:0] tab_rvalid;
  logic [OWNERS-1:0][AXI_DATA_W-1:0] tab_rdata;
  logic tab_mask_valid;
  logic tab_mask_ready;
  logic tab_mask_rvalid;
  logic [AXI_DATA_W-1:0] tab_mask_rdata;

  logic hdr_valid;
  logic hdr_ready;
  commit_hdr_t hdr;
  logic word_valid;
  commit_word_t word;
  logic m_tvalid;
  logic m_tready;
  logic [63:0] m_tdata;
  logic m_tlast;

  assign record_done   = tb_record_done || commit_record_done;
  assign unconverged   = tb_unconverged || commit_unconverged;
  assign osd_corrected = tb_osd_corrected || commit_osd_corrected;
  assign osd_failed    = tb_osd_failed || commit_osd_failed;
  assign latency_valid = tb_latency_valid || commit_latency_valid;
  assign latency       = tb_latency_valid ? tb_latency : commit_latency;

  tol_csr u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awaddr     (axil_awaddr),
      .i_axil_awvalid    (axil_awvalid),
      .o_axil_awready    (axil_awready),
      .i_axil_wdata      (axil_wdata),
      .i_axil_wstrb      (axil_wstrb),
      .i_axil_wvalid     (axil_wvalid),
      .o_axil_wready     (axil_wready),
      .o_axil_bresp      (axil_bresp),
      .o_axil_bvalid     (axil_bvalid),
      .i_axil_bready     (axil_bready),
      .i_axil_araddr     (axil_araddr),
      .i_axil_arvalid    (axil_arvalid),
      .o_axil_arready    (axil_arready),
      .o_axil_rdata      (axil_rdata),
      .o_axil_rresp      (axil_rresp),
      .o_axil_rvalid     (axil_rvalid),
      .i_axil_rready     (axil_rready),
      .i_axi_awid        (axi_awid),
      .i_axi_awaddr      (axi_awaddr),
      .i_axi_awlen       (axi_awlen),
      .i_axi_awsize      (axi_awsize),
      .i_axi_awburst     (axi_awburst),
      .i_axi_awvalid     (axi_awvalid),
      .o_axi_awready     (axi_awready),
      .i_axi_wdata       (axi_wdata),
      .i_axi_wstrb       (axi_wstrb),
      .i_axi_wlast       (axi_wlast),
      .i_axi_wvalid      (axi_wvalid),
      .o_axi_wready      (axi_wready),
      .o_axi_bid         (axi_bid),
      .o_axi_bresp       (axi_bresp),
      .o_axi_bvalid      (axi_bvalid),
      .i_axi_bready      (axi_bready),
      .i_axi_arid        (axi_arid),
      .i_axi_araddr      (axi_araddr),
      .i_axi_arlen       (axi_arlen),
      .i_axi_arsize      (axi_arsize),
      .i_axi_arburst     (axi_arburst),
      .i_axi_arvalid     (axi_arvalid),
      .o_axi_arready     (axi_arready),
      .o_axi_rid         (axi_rid),
      .o_axi_rdata       (axi_rdata),
      .o_axi_rresp       (axi_rresp),
      .o_axi_rlast       (axi_rlast),
      .o_axi_rvalid      (axi_rvalid),
      .i_axi_rready      (axi_rready),
      .o_irq             (irq),
      .o_run             (run),
      .o_cfg             (cfg),
      .o_active_copy     (active_copy),
      .o_gap             (gap),
      .o_confirm         (confirm),
      .o_idle            (idle),
      .o_rate_interval   (rate_interval),
      .o_rate_burst      (rate_burst),
      .o_drain_req       (drain_req),
      .i_drain_pending   (window_drain_pending),
      .i_drain_done      (drain_done),
      .i_busy            (busy),
      .i_ring_level      (ring_level),
      .i_backlog         (backlog),
      .o_swap_pending    (swap_pending),
      .i_swap_grant      (swap_grant),
      .o_swap_done       (swap_done),
      .o_noise_swap      (noise_swap),
      .i_noise_pending   (noise_pending),
      .i_noise_swap_done (noise_swap_done),
      .i_mask_busy       (mask_busy),
      .o_shadow_g_x      (shadow_g_x),
      .o_shadow_g_z      (shadow_g_z),
      .i_shadow_ok_x     (shadow_ok_x),
      .i_shadow_ok_z     (shadow_ok_z),
      .i_shadow_slots_x  (shadow_slots_x),
      .i_shadow_slots_z  (shadow_slots_z),
      .i_iter_len_x      (iter_len_x),
      .i_iter_len_z      (iter_len_z),
      .i_fault_inc       (fault_inc),
      .i_clamp_inc       (clamp_inc),
      .i_rounds_inc      (rounds_inc),
      .i_record_done     (record_done),
      .i_unconverged     (unconverged),
      .i_osd_corrected   (osd_corrected),
      .i_osd_failed      (osd_failed),
      .i_latency_valid   (latency_valid),
      .i_latency         (latency),
      .o_tab             (tab),
      .o_tab_noise_valid (tab_valid[0]),
      .i_tab_noise_ready (tab_ready[0]),
      .i_tab_noise_rvalid(tab_rvalid[0]),
      .i_tab_noise_rdata (tab_rdata[0]),
      .o_tab_x_valid     (tab_valid[1]),
      .i_tab_x_ready     (tab_ready[1]),
      .i_tab_x_rvalid    (tab_rvalid[1]),
      .i_tab_x_rdata     (tab_rdata[1]),
      .o_tab_z_valid     (tab_valid[2]),
      .i_tab_z_ready     (tab_ready[2]),
      .i_tab_z_rvalid    (tab_rvalid[2]),
      .i_tab_z_rdata     (tab_rdata[2]),
      .o_tab_mask_valid  (tab_mask_valid),
      .i_tab_mask_ready  (tab_mask_ready),
      .i_tab_mask_rvalid (tab_mask_rvalid),
      .i_tab_mask_rdata  (tab_mask_rdata)
  );

  tol_commit u_commit (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_cycle        (cycle),
      .i_cfg          (cfg),
      .i_active_copy  (active_copy),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr          (hdr),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .i_tab_valid    (tab_mask_valid),
      .i_tab          (tab),
      .o_tab_ready    (tab_mask_ready),
      .o_tab_rvalid   (tab_mask_rvalid),
      .o_tab_rdata    (tab_mask_rdata),
      .o_m_tvalid     (m_tvalid),
      .i_m_tready     (m_tready),
      .o_m_tdata      (m_tdata),
      .o_m_tlast      (m_tlast),
      .o_latency_valid(commit_latency_valid),
      .o_latency      (commit_latency),
      .o_record_done  (commit_record_done),
      .o_unconverged  (commit_unconverged),
      .o_osd_corrected(commit_osd_corrected),
      .o_osd_failed   (commit_osd_failed),
      .o_record_stamp (commit_stamp),
      .o_mask_busy    (mask_busy)
  );

  // ===========================================================================
  // Log files
  // ===========================================================================
  string log_name;
  string script_name;
  int    log_file;
  int    owner_file;
  int    script_file;

  // ===========================================================================
  // Table owner models
  // ===========================================================================
  // Each owner stores words by physical copy, answers reads in order late one
  // to three cycles and drops ready at random.
  typedef struct {
    logic [63:0] data;
    int unsigned due;
  } answer_t;

  logic [63:0] owner_mem[int];
  answer_t owner_queue[OWNERS][$];
  int unsigned owner_last_due[OWNERS];
  int unsigned ready_pct;
  int unsigned ready_from;

  function automatic int owner_key(input int owner, input tab_req_t req);
    return (owner << 20) | (int'(req.copy) << 19) | (int'(req.typ) << 18) | (int'(req.sel) << 15)
        | int'(req.index);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tab_ready  <= '0;
      tab_rvalid <= '0;
      for (int owner = 0; owner < OWNERS; owner++) begin
        owner_queue[owner].delete();
        owner_last_due[owner] = 0;
      end
    end else begin
      for (int owner = 0; owner < OWNERS; owner++) begin
        if (tab_valid[owner] && tab_ready[owner]) begin
          int key;
          key = owner_key(owner, tab);
          if (tab.write) begin
            logic [63:0] value;
            value = owner_mem.exists(key) ? owner_mem[key] : 64'd0;
            for (int lane = 0; lane < 8; lane++) begin
              if (tab.wstrb[lane]) begin
                value[8*lane+:8] = tab.wdata[8*lane+:8];
              end
            end
            owner_mem[key] = value;
            $fwrite(owner_file, "TW %0d %0d %0d %0d %0d %016h %02h\n", owner, tab.copy, tab.typ,
                    tab.sel, tab.index, tab.wdata, tab.wstrb);
          end else begin
            answer_t answer;
            int unsigned due;
            due = cycle + 1 + $urandom_range(2);
            if (due <= owner_last_due[owner]) begin
              due = owner_last_due[owner] + 1;
            end
            owner_last_due[owner] = due;
            answer.data = owner_mem.exists(key) ? owner_mem[key] : 64'd0;
            answer.due = due;
            owner_queue[owner].push_back(answer);
          end
        end
        tab_ready[owner] <= (cycle + 1 >= ready_from) && ($urandom_range(99) < ready_pct);
        if ((owner_queue[owner].size() != 0) && (owner_queue[owner][0].due <= cycle + 1)) begin
          tab_rvalid[owner] <= 1'b1;
          tab_rdata[owner]  <= owner_queue[owner][0].data;
          void'(owner_queue[owner].pop_front());
        end else begin
          tab_rvalid[owner] <= 1'b0;
        end
      end
    end
  end

  // Every owner, tol_commit's mask port included, sees its request held
  // unchanged from its first offer until it takes it.
  logic     [OWNERS:0] offer_valid;
  logic     [OWNERS:0] offer_ready;
  logic     [OWNERS:0] waiting_r;
  tab_req_t            waiting_tab_r;

  assign offer_valid = {tab_mask_valid, tab_valid};
  assign offer_ready = {tab_mask_ready, tab_ready};

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_r <= '0;
    end else begin
      for (int owner = 0; owner <= OWNERS; owner++) begin
        if (waiting_r[owner] && (!offer_valid[owner] || (tab != waiting_tab_r))) begin
          $fwrite(log_file, "ERROR owner %0d request changed before it was taken at cycle %0d\n",
                  owner, cycle);
        end
      end
      waiting_r     <= offer_valid & ~offer_ready;
      waiting_tab_r <= tab;
    end
  end

  // ===========================================================================
  // Window and ingest stand-ins
  // ===========================================================================
  // grant_mode 1 grants as soon as a swap waits, as tol_window does with no
  // stream. noise_delay >= 0 answers each noise swap late that many cycles.
  int          grant_mode;
  logic        grant_level;
  int          noise_delay;
  int          noise_count;
  logic        noise_manual;
  int unsigned swap_done_seen;
  int unsigned noise_swap_seen;
  int unsigned drain_req_seen;

  assign swap_grant = (grant_mode == 1) ? swap_pending : grant_level;

  always @(posedge clk) begin
    if (!rst_n) begin
      noise_count <= -1;
    end else if (noise_swap && (noise_delay >= 0)) begin
      noise_count <= noise_delay;
    end else if (noise_count >= 0) begin
      noise_count <= noise_count - 1;
    end
  end

  assign noise_swap_done = noise_manual || (noise_count == 0);

  // drain_model 1 stands in for the drain state of tol_window: pending from
  // the third cycle after the request, ended by the record that leaves while
  // it is pending (with done in the cycle of o_record_done) and cleared in the
  // cycle after done or after the stream stops.
  logic       drain_model;
  logic [2:0] drain_travel_r;
  logic       model_pending_r;
  logic       model_done;

  assign model_done = drain_model && model_pending_r && commit_record_done;
  assign drain_done = tb_drain_done || model_done;
  assign window_drain_pending = drain_model ? model_pending_r : drain_pending;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      drain_travel_r  <= '0;
      model_pending_r <= 1'b0;
    end else begin
      drain_travel_r <= {drain_travel_r[1:0], drain_req};
      if (drain_travel_r[2]) begin
        model_pending_r <= 1'b1;
      end else if (drain_done) begin
        model_pending_r <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      swap_done_seen  <= swap_done_seen + 32'(swap_done);
      noise_swap_seen <= noise_swap_seen + 32'(noise_swap);
      drain_req_seen  <= drain_req_seen + 32'(drain_req);
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================
  task automatic quiet_inputs();
    axil_awaddr  = '0;
    axil_awvalid = 1'b0;
    axil_wdata   = '0;
    axil_wstrb   = '0;
    axil_wvalid  = 1'b0;
    axil_bready  = 1'b0;
    axil_araddr  = '0;
    axil_arvalid = 1'b0;
    axil_rready  = 1'b0;
    axi_awid     = '0;
    axi_awaddr   = '0;
    axi_awlen    = '0;
    axi_awsize   = '0;
    axi_awburst  = '0;
    axi_awvalid  = 1'b0;
    axi_wdata    = '0;
    axi_wstrb    = '0;
    axi_wlast    = 1'b0;
    axi_wvalid   = 1'b0;
    axi_bready   = 1'b0;
    axi_arid     = '0;
    axi_araddr   = '0;
    axi_arlen    = '0;
    axi_arsize   = '0;
    axi_arburst  = '0;
    axi_arvalid  = 1'b0;
    axi_rready   = 1'b0;
    hdr_valid    = 1'b0;
    hdr          = '0;
    word_valid   = 1'b0;
    word         = '0;
    m_tready     = 1'b0;
  endtask

  task automatic clear_events();
    fault_inc        = '0;
    clamp_inc        = '0;
    rounds_inc       = 1'b0;
    tb_record_done   = 1'b0;
    tb_unconverged   = 1'b0;
    tb_osd_corrected = 1'b0;
    tb_osd_failed    = 1'b0;
    tb_latency_valid = 1'b0;
    tb_latency       = '0;
    tb_drain_done    = 1'b0;
    noise_manual     = 1'b0;
  endtask

  // 18 and 19 are the OSD classes, and the testbench adds 32 latency,
  // 33 record done, 34 rounds and 35 drain done
  task automatic set_event(input int class_index, input int count);
    if (class_index == 32) begin
      tb_latency_valid = (count != 0);
      tb_latency       = count;
    end else if (class_index == 33) begin
      tb_record_done = (count != 0);
    end else if (class_index == 34) begin
      rounds_inc = (count != 0);
    end else if (class_index == 35) begin
      tb_drain_done = (count != 0);
    end else if (class_index == int'(EVENT_OSD_CORRECTED)) begin
      tb_osd_corrected = (count != 0);
    end else if (class_index == int'(EVENT_OSD_FAILED)) begin
      tb_osd_failed = (count != 0);
    end else if (class_index == int'(FAULT_CLAMPED)) begin
      clamp_inc = 3'(count);
    end else if (class_index == int'(FAULT_UNCONVERGED)) begin
      tb_unconverged = (count != 0);
    end else begin
      fault_inc[class_index] = 5'(count);
    end
  endtask

  // Inputs change at the falling edge. A handshake is judged half a
  // half-period later, once the outputs have settled, and takes effect at the
  // next rising edge.
  task automatic settle();
    #1;
  endtask

  task automatic axil_b_response();
    logic fire;
    axil_bready = 1'b1;
    fire = 1'b0;
    while (!fire) begin
      settle();
      fire = axil_bvalid;
      if (fire) begin
        $fwrite(log_file, "B %0d\n", axil_bresp);
      end
      @(negedge clk);
    end
    axil_bready = 1'b0;
  endtask

  task automatic axil_r_response();
    logic fire;
    axil_rready = 1'b1;
    fire = 1'b0;
    while (!fire) begin
      settle();
      fire = axil_rvalid;
      if (fire) begin
        $fwrite(log_file, "R %08h %0d\n", axil_rdata, axil_rresp);
      end
      @(negedge clk);
    end
    axil_rready = 1'b0;
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int mode);
    logic aw_done;
    logic w_done;
    int   step;
    aw_done     = 1'b0;
    w_done      = 1'b0;
    step        = 0;
    axil_awaddr = addr;
    axil_wdata  = data;
    axil_wstrb  = strb;
    while (!(aw_done && w_done)) begin
      logic aw_fire;
      logic w_fire;
      if (step == 0) begin
        axil_awvalid = (mode != 2);
        axil_wvalid  = (mode != 1);
      end else if (step == 2) begin
        axil_awvalid = !aw_done;
        axil_wvalid  = !w_done;
      end
      settle();
      aw_fire = axil_awvalid && axil_awready;
      w_fire  = axil_wvalid && axil_wready;
      @(negedge clk);
      if (aw_fire) begin
        aw_done      = 1'b1;
        axil_awvalid = 1'b0;
      end
      if (w_fire) begin
        w_done      = 1'b1;
        axil_wvalid = 1'b0;
      end
      step++;
    end
    axil_b_response();
  endtask

  task automatic axil_read(input logic [11:0] addr);
    logic fire;
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    fire         = 1'b0;
    while (!fire) begin
      settle();
      fire = axil_arready;
      @(negedge clk);
    end
    axil_arvalid = 1'b0;
    axil_r_response();
  endtask

  // read and write handshaken together, the testbench checks the one cycle
  task automatic axil_read_write(input logic [11:0] raddr, input logic [11:0] waddr,
                                 input logic [31:0] data, input logic [3:0] strb);
    axil_araddr  = raddr;
    axil_arvalid = 1'b1;
    axil_awaddr  = waddr;
    axil_awvalid = 1'b1;
    axil_wdata   = data;
    axil_wstrb   = strb;
    axil_wvalid  = 1'b1;
    settle();
    if (!(axil_arready && axil_awready && axil_wready)) begin
      $fwrite(log_file, "ERROR not ready for a same-cycle read and write\n");
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_r_response();
    axil_b_response();
  endtask

  task automatic axil_read_events(input logic [11:0] addr, input int class_index, input int early,
                                  input int during, input int late);
    set_event(class_index, early);
    @(negedge clk);
    clear_events();
    set_event(class_index, during);
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    settle();
    if (!axil_arready) begin
      $fwrite(log_file, "ERROR read not accepted in the event cycle\n");
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    clear_events();
    set_event(class_index, late);
    @(negedge clk);
    clear_events();
    axil_r_response();
  endtask

  // write handshaken in one cycle, read handshaken gap cycles later
  task automatic axil_write_read(input logic [11:0] waddr, input logic [31:0] data,
                                 input logic [3:0] strb, input logic [11:0] raddr, input int gap);
    axil_awaddr  = waddr;
    axil_wdata   = data;
    axil_wstrb   = strb;
    axil_awvalid = 1'b1;
    axil_wvalid  = 1'b1;
    axil_araddr  = raddr;
    axil_arvalid = (gap == 0);
    settle();
    if (!(axil_awready && axil_wready && (axil_arready || (gap != 0)))) begin
      $fwrite(log_file, "ERROR write not accepted in one cycle\n");
    end
    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_arvalid = 1'b0;
    if (gap != 0) begin
      repeat (gap - 1) @(negedge clk);
      axil_arvalid = 1'b1;
      settle();
      if (!axil_arready) begin
        $fwrite(log_file, "ERROR read not accepted %0d cycles after the write\n", gap);
      end
      @(negedge clk);
      axil_arvalid = 1'b0;
    end
    axil_r_response();
    axil_b_response();
  endtask

  task automatic axil_write_events(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input int class_index, input int early,
                                   input int during, input int late);
    set_event(class_index, early);
    @(negedge clk);
    clear_events();
    set_event(class_index, during);
    axil_awaddr  = addr;
    axil_wdata   = data;
    axil_wstrb   = strb;
    axil_awvalid = 1'b1;
    axil_wvalid  = 1'b1;
    settle();
    if (!(axil_awready && axil_wready)) begin
      $fwrite(log_file, "ERROR write not accepted in the event cycle\n");
    end
    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    clear_events();
    set_event(class_index, late);
    @(negedge clk);
    clear_events();
    axil_b_response();
  endtask

  // ===========================================================================
  // AXI4 bursts
  // ===========================================================================
  logic [AXI_DATA_W-1:0] burst_data[256];
  logic [7:0] burst_strb[256];

  task automatic axi_write_burst(input logic [3:0] id, input logic [19:0] addr,
                                 input logic [7:0] len, input logic [2:0] size,
                                 input logic [1:0] burst);
    logic fire;
    axi_awid    = id;
    axi_awaddr  = addr;
    axi_awlen   = len;
    axi_awsize  = size;
    axi_awburst = burst;
    axi_awvalid = 1'b1;
    fire        = 1'b0;
    while (!fire) begin
      settle();
      fire = axi_awready;
      @(negedge clk);
    end
    axi_awvalid = 1'b0;
    for (int beat = 0; beat <= int'(len); beat++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        @(negedge clk);
      end
      axi_wdata  = burst_data[beat];
      axi_wstrb  = burst_strb[beat];
      axi_wlast  = (beat == int'(len));
      axi_wvalid = 1'b1;
      fire       = 1'b0;
      while (!fire) begin
        settle();
        fire = axi_wready;
        @(negedge clk);
      end
      axi_wvalid = 1'b0;
      axi_wlast  = 1'b0;
    end
    fire = 1'b0;
    while (!fire) begin
      axi_bready = ($urandom_range(1) == 0);
      settle();
      fire = axi_bvalid && axi_bready;
      if (fire) begin
        $fwrite(log_file, "BB %0d %0d\n", axi_bid, axi_bresp);
      end
      @(negedge clk);
    end
    axi_bready = 1'b0;
  endtask

  task automatic axi_read_burst(input logic [3:0] id, input logic [19:0] addr,
                                input logic [7:0] len, input logic [2:0] size,
                                input logic [1:0] burst);
    int   beats;
    logic fire;
    axi_arid    = id;
    axi_araddr  = addr;
    axi_arlen   = len;
    axi_arsize  = size;
    axi_arburst = burst;
    axi_arvalid = 1'b1;
    fire        = 1'b0;
    while (!fire) begin
      settle();
      fire = axi_arready;
      @(negedge clk);
    end
    axi_arvalid = 1'b0;
    beats = 0;
    while (beats <= int'(len)) begin
      axi_rready = ($urandom_range(3) != 0);
      settle();
      fire = axi_rvalid && axi_rready;
      if (fire) begin
        $fwrite(log_file, "RB %0d %016h %0d %0d\n", axi_rid, axi_rdata, axi_rresp, axi_rlast);
        beats++;
      end
      @(negedge clk);
    end
    axi_rready = 1'b0;
  endtask

  // One burst at a time runs in the background while the script goes on.
  event        background_start;
  logic        background_busy;
  logic        background_read;
  logic [ 3:0] background_id;
  logic [19:0] background_addr;
  logic [ 7:0] background_len;
  logic [ 2:0] background_size;
  logic [ 1:0] background_burst;

  task automatic start_background(input logic read, input logic [31:0] id, input logic [31:0] addr,
                                  input logic [31:0] len, input logic [31:0] size,
                                  input logic [31:0] burst);
    if (background_busy) begin
      $fatal(1, "tb_csr: a background burst is still running");
    end
    background_read  = read;
    background_id    = 4'(id);
    background_addr  = 20'(addr);
    background_len   = 8'(len);
    background_size  = 3'(size);
    background_burst = 2'(burst);
    background_busy  = 1'b1;
    ->background_start;
    @(negedge clk);
  endtask

  initial begin
    forever begin
      @(background_start);
      if (background_read) begin
        axi_read_burst(background_id, background_addr, background_len, background_size,
                       background_burst);
      end else begin
        axi_write_burst(background_id, background_addr, background_len, background_size,
                        background_burst);
      end
      background_busy = 1'b0;
    end
  end

  // ===========================================================================
  // Commit stimulus
  // ===========================================================================
  task automatic send_header(input commit_hdr_t value);
    logic fire;
    hdr       = value;
    hdr_valid = 1'b1;
    fire      = 1'b0;
    while (!fire) begin
      settle();
      fire = hdr_ready;
      @(negedge clk);
    end
    hdr_valid = 1'b0;
  endtask

  task automatic collect_record();
    logic done;
    done = 1'b0;
    while (!done) begin
      logic fire;
      m_tready = ($urandom_range(3) != 0);
      settle();
      fire = m_tvalid && m_tready;
      if (fire) begin
        $fwrite(log_file, "M %016h %0d %0d\n", m_tdata, m_tlast, cycle);
        done = m_tlast;
      end
      @(negedge clk);
    end
    m_tready = 1'b0;
    repeat (2) @(negedge clk);
    $fwrite(log_file, "LAT %0d %0d\n", commit_latency, commit_stamp);
  endtask

  // A register access handshaken exactly gap cycles after the last beat, with
  // the output always ready so that the cycle of the last beat is known. The
  // readies do not depend on the valids, so an access started in a cycle that
  // has already settled is judged at once.
  task automatic start_access(input int op, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic wait_settle);
    if (op == 1) begin
      axil_awaddr  = addr;
      axil_wdata   = data;
      axil_wstrb   = strb;
      axil_awvalid = 1'b1;
      axil_wvalid  = 1'b1;
    end else begin
      axil_araddr  = addr;
      axil_arvalid = 1'b1;
    end
    if (wait_settle) begin
      settle();
    end
    if ((op == 1) ? !(axil_awready && axil_wready) : !axil_arready) begin
      $fwrite(log_file, "ERROR access not accepted in its cycle\n");
    end
  endtask

  task automatic collect_record_then(input int gap, input int op, input logic [11:0] addr,
                                     input logic [31:0] data, input logic [3:0] strb);
    logic done;
    done = 1'b0;
    while (!done) begin
      m_tready = 1'b1;
      settle();
      if (m_tvalid) begin
        $fwrite(log_file, "M %016h %0d %0d\n", m_tdata, m_tlast, cycle);
        done = m_tlast;
        if (done && (gap == 0)) begin
          start_access(op, addr, data, strb, 1'b0);
        end
      end
      @(negedge clk);
    end
    m_tready = 1'b0;
    if (gap != 0) begin
      repeat (gap - 1) @(negedge clk);
      start_access(op, addr, data, strb, 1'b1);
      @(negedge clk);
    end
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_arvalid = 1'b0;
    if (op == 1) begin
      axil_b_response();
    end else begin
      axil_r_response();
    end
    $fwrite(log_file, "LAT %0d %0d\n", commit_latency, commit_stamp);
  endtask

  // ===========================================================================
  // Script interpreter
  // ===========================================================================
  initial begin
    string command;
    int    status;
    logic  concurrent;
    logic  background;
    if (!$value$plusargs("script=%s", script_name) || !$value$plusargs("log=%s", log_name)) begin
      $fatal(1, "tb_csr: +script= and +log= are required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200_000;
    end
    if (!$value$plusargs("ready_pct=%d", ready_pct)) begin
      ready_pct = 70;
    end
    script_file = $fopen(script_name, "r");
    log_file    = $fopen(log_name, "w");
    owner_file  = $fopen({log_name, ".owner"}, "w");
    if (script_file == 0 || log_file == 0 || owner_file == 0) begin
      $fatal(1, "tb_csr: cannot open the script or the logs");
    end

    cycle           = 0;
    rst_n           = 1'b0;
    grant_mode      = 1;
    grant_level     = 1'b0;
    noise_delay     = 0;
    swap_done_seen  = 0;
    noise_swap_seen = 0;
    drain_req_seen  = 0;
    busy            = 1'b0;
    ring_level      = '0;
    backlog         = '0;
    drain_pending   = 1'b0;
    drain_model     = 1'b0;
    ready_from      = 0;
    background_busy = 1'b0;
    background_read = 1'b0;
    background      = 1'b0;
    noise_pending   = 1'b0;
    iter_len_x      = '0;
    iter_len_z      = '0;
    shadow_ok_x     = 1'b1;
    shadow_ok_z     = 1'b1;
    shadow_slots_x  = 10'd36;
    shadow_slots_z  = 10'd36;
    concurrent      = 1'b0;
    quiet_inputs();
    clear_events();

    forever begin
      status = $fscanf(script_file, " %s", command);
      if (status != 1) begin
        $fatal(1, "tb_csr: script ends without end");
      end
      if (command == "end") begin
        break;
      end else if (command == "reset") begin
        int cycles;
        status = $fscanf(script_file, " %h", cycles);
        @(negedge clk);
        rst_n = 1'b0;
        settle();
        if (axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid
            || axi_awready || axi_wready || axi_arready || axi_bvalid || axi_rvalid || irq
            || m_tvalid || hdr_ready) begin
          $fwrite(log_file, "ERROR a ready or valid is high in reset\n");
        end
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
      end else if (command == "idle") begin
        int cycles;
        status = $fscanf(script_file, " %h", cycles);
        repeat (cycles) @(negedge clk);
      end else if (command == "lw") begin
        logic [31:0] addr, data, strb, mode;
        status = $fscanf(script_file, " %h %h %h %h", addr, data, strb, mode);
        axil_write(12'(addr), data, 4'(strb), int'(mode));
      end else if (command == "lr") begin
        logic [31:0] addr;
        status = $fscanf(script_file, " %h", addr);
        axil_read(12'(addr));
      end else if (command == "lrw") begin
        logic [31:0] raddr, waddr, data, strb;
        status = $fscanf(script_file, " %h %h %h %h", raddr, waddr, data, strb);
        axil_read_write(12'(raddr), 12'(waddr), data, 4'(strb));
      end else if (command == "lre") begin
        logic [31:0] addr, class_index, early, during, late;
        status = $fscanf(script_file, " %h %h %h %h %h", addr, class_index, early, during, late);
        axil_read_events(12'(addr), int'(class_index), int'(early), int'(during), int'(late));
      end else if (command == "lwr") begin
        logic [31:0] waddr, data, strb, raddr, gap;
        status = $fscanf(script_file, " %h %h %h %h %h", waddr, data, strb, raddr, gap);
        axil_write_read(12'(waddr), data, 4'(strb), 12'(raddr), int'(gap));
      end else if (command == "recx") begin
        logic [31:0] gap, op, addr, data, strb;
        status = $fscanf(script_file, " %h %h %h %h %h", gap, op, addr, data, strb);
        collect_record_then(int'(gap), int'(op), 12'(addr), data, 4'(strb));
      end else if (command == "bg") begin
        background = 1'b1;
      end else if (command == "join") begin
        wait (!background_busy);
      end else if (command == "lwe") begin
        logic [31:0] addr, data, strb, class_index, early, during, late;
        status = $fscanf(script_file, " %h %h %h %h %h %h %h", addr, data, strb, class_index, early,
                         during, late);
        axil_write_events(12'(addr), data, 4'(strb), int'(class_index), int'(early), int'(during),
                          int'(late));
      end else if (command == "ev") begin
        logic [31:0] class_index, count;
        status = $fscanf(script_file, " %h %h", class_index, count);
        set_event(int'(class_index), int'(count));
        @(negedge clk);
        clear_events();
      end else if (command == "pulse") begin
        string name;
        logic [31:0] value;
        status = $fscanf(script_file, " %s %h", name, value);
        case (name)
          "record_done": tb_record_done = 1'b1;
          "latency": begin
            tb_latency_valid = 1'b1;
            tb_latency       = value;
          end
          "drain_done":  tb_drain_done = 1'b1;
          "rounds":      rounds_inc = 1'b1;
          "noise_done":  noise_manual = 1'b1;
          default:       $fatal(1, "tb_csr: unknown pulse %s", name);
        endcase
        @(negedge clk);
        clear_events();
      end else if (command == "set") begin
        string name;
        logic [31:0] value;
        status = $fscanf(script_file, " %s %h", name, value);
        case (name)
          "busy": busy = value[0];
          "ring_level": ring_level = 5'(value);
          "backlog": backlog = 5'(value);
          "drain_pending": drain_pending = value[0];
          "noise_pending": noise_pending = value[0];
          "iter_x": iter_len_x = 16'(value);
          "iter_z": iter_len_z = 16'(value);
          "ok_x": shadow_ok_x = value[0];
          "ok_z": shadow_ok_z = value[0];
          "slots_x": shadow_slots_x = 10'(value);
          "slots_z": shadow_slots_z = 10'(value);
          "grant_mode": grant_mode = int'(value);
          "grant": grant_level = value[0];
          "noise_delay": noise_delay = int'($signed(value));
          "ready_pct": ready_pct = value;
          "ready_hold": ready_from = cycle + value;
          "drain_model": drain_model = value[0];
          default: $fatal(1, "tb_csr: unknown level %s", name);
        endcase
        @(negedge clk);
      end else if (command == "aw") begin
        logic [31:0] id, addr, len, size, burst;
        status = $fscanf(script_file, " %h %h %h %h %h", id, addr, len, size, burst);
        for (int beat = 0; beat <= int'(len[7:0]); beat++) begin
          string tag;
          logic [63:0] data;
          logic [31:0] strb;
          status = $fscanf(script_file, " %s %h %h", tag, data, strb);
          burst_data[beat] = data;
          burst_strb[beat] = 8'(strb);
        end
        if (concurrent) begin
          logic [31:0] rid, raddr, rlen, rsize, rburst;
          string key;
          status = $fscanf(script_file, " %s %h %h %h %h %h", key, rid, raddr, rlen, rsize, rburst);
          fork
            axi_write_burst(4'(id), 20'(addr), 8'(len), 3'(size), 2'(burst));
            axi_read_burst(4'(rid), 20'(raddr), 8'(rlen), 3'(rsize), 2'(rburst));
          join
          concurrent = 1'b0;
        end else if (background) begin
          start_background(1'b0, id, addr, len, size, burst);
          background = 1'b0;
        end else begin
          axi_write_burst(4'(id), 20'(addr), 8'(len), 3'(size), 2'(burst));
        end
      end else if (command == "ar") begin
        logic [31:0] id, addr, len, size, burst;
        status = $fscanf(script_file, " %h %h %h %h %h", id, addr, len, size, burst);
        if (background) begin
          start_background(1'b1, id, addr, len, size, burst);
          background = 1'b0;
        end else begin
          axi_read_burst(4'(id), 20'(addr), 8'(len), 3'(size), 2'(burst));
        end
      end else if (command == "preload") begin
        // 2^32 events cannot be simulated, so a counter is preloaded by force
        logic [31:0] class_index, value;
        status = $fscanf(script_file, " %h %h", class_index, value);
        case (class_index)
          1: force u_dut.u_counters.count_r[1] = value;
          14: force u_dut.u_counters.count_r[14] = value;
          default: $fatal(1, "tb_csr: preload supports classes 1 and 14");
        endcase
        @(negedge clk);
        release u_dut.u_counters.count_r[1];
        release u_dut.u_counters.count_r[14];
      end else if (command == "awr") begin
        concurrent = 1'b1;
      end else if (command == "peek") begin
        $fwrite(log_file, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", run, active_copy,
                swap_pending, irq, gap, confirm, idle, rate_interval, rate_burst, shadow_g_x,
                shadow_g_z);
      end else if (command == "cfg") begin
        $fwrite(log_file, "CFG %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cfg.n, cfg.m_x,
                cfg.m_z, cfg.k_x, cfg.k_z, cfg.g_x, cfg.g_z, cfg.w, cfg.c, cfg.sum_product,
                cfg.flooding, cfg.osd);
        $fwrite(log_file, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cfg.alpha, cfg.beta,
                cfg.iter_cap, cfg.restarts, cfg.osc_window, cfg.latency_bound, cfg.backlog_step,
                cfg.iter_cycles, cfg.zero_cost, cfg.tail_cost);
      end else if (command == "pulses") begin
        @(negedge clk);
        $fwrite(log_file, "P %0d %0d %0d\n", swap_done_seen, noise_swap_seen, drain_req_seen);
        swap_done_seen  = 0;
        noise_swap_seen = 0;
        drain_req_seen  = 0;
      end else if (command == "hdr") begin
        logic [31:0] field[17];
        commit_hdr_t value;
        for (int index = 0; index < 17; index++) begin
          status = $fscanf(script_file, " %h", field[index]);
        end
        value.window       = field[0];
        value.first_tag    = 16'(field[1]);
        value.committed    = 4'(field[2]);
        value.length       = 4'(field[3]);
        value.final_window = field[4][0];
        value.erased       = 4'(field[5]);
        value.start_stamp  = cycle - field[6];
        value.iter_x       = 8'(field[7]);
        value.iter_z       = 8'(field[8]);
        value.restart_x    = 4'(field[9]);
        value.restart_z    = 4'(field[10]);
        value.conv_x       = field[11][0];
        value.conv_z       = field[12][0];
        value.budget_x     = field[13][0];
        value.budget_z     = field[14][0];
        value.osd_x        = osd_result_t'(field[15][4:0]);
        value.osd_z        = osd_result_t'(field[16][4:0]);
        send_header(value);
        $fwrite(log_file, "H %0d\n", value.start_stamp);
      end else if (command == "word") begin
        logic [31:0] typ, meas, round, index;
        logic [63:0] bits;
        status = $fscanf(script_file, " %h %h %h %h %h", typ, meas, round, index, bits);
        word.typ = typ[0];
        word.meas = meas[0];
        word.round = 4'(round);
        word.index = 5'(index);
        word.bits = bits;
        word_valid = 1'b1;
        @(negedge clk);
        word_valid = 1'b0;
      end else if (command == "rec") begin
        collect_record();
      end else begin
        $fatal(1, "tb_csr: unknown command %s", command);
      end
    end
    repeat (4) @(negedge clk);
    $fwrite(log_file, "DONE %0d\n", cycle);
    $fclose(log_file);
    $fclose(owner_file);
    $finish;
  end

endmodule
