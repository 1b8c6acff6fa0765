// =============================================================================
// tb_msgmem.sv : tol_msgmem testbench, program-driven
// =============================================================================

module tb_msgmem;

  parameter int unsigned NCP = tol_pkg::NCP;
  parameter int unsigned N_MAX = tol_pkg::N_MAX;
  parameter int unsigned W_MAX = tol_pkg::W_MAX;
  parameter int unsigned G_MAX = tol_pkg::G_MAX;
  parameter int unsigned MSG_WORDS = tol_pkg::MSG_WORDS_MAX;

  localparam int unsigned NLANE = 2 * NCP;
  localparam int unsigned LAYERS_MAX = 8192;
  localparam int unsigned WAIT_MAX = 63;

  // ===========================================================================
  // Program codes
  // ===========================================================================
  // program file, one operation a line:
  //   0 layer dep extra pause gap info[13] {valid bank addr variable}[NLANE]
  //   1 meas round base lane_mask det_mask prior[NLANE]   (masks in hex)
  //   2 meas round base source
  //   3 bank addr copy
  //   4 cycles
  //   5
  localparam int OP_SLOT = 0;
  localparam int OP_LOAD = 1;
  localparam int OP_READ = 2;
  localparam int OP_FIX = 3;
  localparam int OP_WAIT = 4;
  localparam int OP_END = 5;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                                             clk;
  logic                                                             rst_n;
  tol_pkg::dec_cfg_t                                                cfg;
  logic                                                             slot_valid;
  logic                                                             slot_ready;
  tol_pkg::lane_req_t  [           NLANE-1:0]                       slot_lane;
  tol_pkg::slot_info_t                                              slot_info;
  logic                                                             slot_done;
  logic                [           NLANE-1:0]                       rd_valid;
  tol_pkg::post_word_t [           NLANE-1:0]                       rd_word;
  tol_pkg::msg_t       [           NLANE-1:0]                       rd_msg;
  tol_pkg::lane_req_t  [           NLANE-1:0]                       rd_lane;
  tol_pkg::slot_info_t                                              rd_info;
  logic                                                             rd_subset_last;
  logic                [           NLANE-1:0]                       wr_replay;
  tol_pkg::slot_info_t                                              wr_info;
  logic                                                             wr_subset_last;
  logic                [           NLANE-1:0]                       wr_valid;
  tol_pkg::post_word_t [           NLANE-1:0]                       wr_word;
  tol_pkg::msg_t       [           NLANE-1:0]                       wr_msg;
  logic                                                             ld_valid;
  logic                                                             ld_ready;
  logic                                                             ld_meas;
  logic                [tol_pkg::ROUND_W-1:0]                       ld_round;
  logic                [tol_pkg::QUBIT_W-1:0]                       ld_base;
  tol_pkg::llr_t       [           NLANE-1:0]                       ld_prior;
  logic                [           NLANE-1:0]                       ld_det;
  logic                [           NLANE-1:0]                       ld_lane;
  logic                                                             cmap_rd_en;
  logic                [tol_pkg::CHECK_W-1:0]                       cmap_rd_word;
  logic                [           NLANE-1:0][tol_pkg::GROUP_W-1:0] cmap_group;
  logic                [           NLANE-1:0][  tol_pkg::POS_W-1:0] cmap_pos;
  logic                                                             req_valid;
  logic                                                             req_ready;
  logic                                                             req_meas;
  logic                [tol_pkg::ROUND_W-1:0]                       req_round;
  logic                [tol_pkg::QUBIT_W-1:0]                       req_base;
  tol_pkg::state_src_e                                              req_source;
  logic                                                             bits_valid;
  logic                [           NLANE-1:0]                       bits;
  logic                                                             fix_valid;
  tol_pkg::cand_t                                                   fix_cand;
  tol_pkg::state_src_e                                              fix_copy;
  logic                                                             fix_done;
  // the post-processing port is idle in these tests
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                             post_rd_ready;
  logic                                                             post_ret_valid;
  logic                                                             post_ret_hd;
  logic                [                 8:0]                       post_ret_rel;
  tol_pkg::post_word_t                                              post_ret_word;
  logic                                                             post_wr_ready;
  logic                                                             post_wr_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tol_msgmem #(
      .NCP      (NCP),
      .N_MAX    (N_MAX),
      .W_MAX    (W_MAX),
      .G_MAX    (G_MAX),
      .MSG_WORDS(MSG_WORDS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (1'b0),
      .i_cfg           (cfg),
      .i_slot_valid    (slot_valid),
      .o_slot_ready    (slot_ready),
      .i_slot_lane     (slot_lane),
      .i_slot_info     (slot_info),
      .o_slot_done     (slot_done),
      .o_rd_valid      (rd_valid),
      .o_rd_word       (rd_word),
      .o_rd_msg        (rd_msg),
      .o_rd_lane       (rd_lane),
      .o_rd_info       (rd_info),
      .o_rd_subset_last(rd_subset_last),
      .o_wr_replay     (wr_replay),
      .o_wr_info       (wr_info),
      .o_wr_subset_last(wr_subset_last),
      .i_wr_valid      (wr_valid),
      .i_wr_word       (wr_word),
      .i_wr_msg        (wr_msg),
      .i_ld_valid      (ld_valid),
      .o_ld_ready      (ld_ready),
      .i_ld_meas       (ld_meas),
      .i_ld_round      (ld_round),
      .i_ld_base       (ld_base),
      .i_ld_prior      (ld_prior),
      .i_ld_det        (ld_det),
      .i_ld_lane       (ld_lane),
      .o_cmap_rd_en    (cmap_rd_en),
      .o_cmap_rd_word  (cmap_rd_word),
      .i_cmap_group    (cmap_group),
      .i_cmap_pos      (cmap_pos),
      .i_rd_req_valid  (req_valid),
      .o_rd_req_ready  (req_ready),
      .i_rd_req_meas   (req_meas),
      .i_rd_req_round  (req_round),
      .i_rd_req_base   (req_base),
      .i_rd_source     (req_source),
      .o_rd_bits_valid (bits_valid),
      .o_rd_bits       (bits),
      .i_fix_valid     (fix_valid),
      .i_fix_cand      (fix_cand),
      .i_fix_copy      (fix_copy),
      .i_fix_keep      (1'b0),
      .o_fix_done      (fix_done),
      .i_post_rd_valid (1'b0),
      .o_post_rd_ready (post_rd_ready),
      .i_post_rd_var   ('0),
      .i_post_source   (tol_pkg::SRC_PRIOR),
      .o_post_ret_valid(post_ret_valid),
      .o_post_ret_hd   (post_ret_hd),
      .o_post_ret_rel  (post_ret_rel),
      .o_post_ret_word (post_ret_word),
      .i_post_wr_valid (1'b0),
      .o_post_wr_ready (post_wr_ready),
      .i_post_wr_var   ('0),
      .i_post_wr_word  ('0),
      .o_post_wr_idle  (post_wr_idle)
  );

  // ===========================================================================
  // Files, configuration and counters
  // ===========================================================================
  string                              program_name;
  string                              cmap_name;
  string                              events_name;
  int                                 program_file;
  int                                 events_file;
  int unsigned                        max_cycles;
  int unsigned                        hold;
  int unsigned                        seed;
  int unsigned                        use_vnp;
  logic        [tol_pkg::QUBIT_W-1:0] code_n;
  logic        [  tol_pkg::CHECK_W:0] code_m;
  logic        [tol_pkg::ROUND_W-1:0] code_w;
  logic                               flooding;
  logic        [                 2:0] beta;
  int                                 cmap_g       [$];
  int                                 cmap_k       [$];

  int unsigned                        cycle;
  logic                               program_done;

  initial begin
    int cmap_file;
    int group;
    int pos;
    if (!$value$plusargs(
            "program=%s", program_name
        ) || !$value$plusargs(
            "cmap=%s", cmap_name
        ) || !$value$plusargs(
            "events=%s", events_name
        )) begin
      $fatal(1, "tb_msgmem: +program=, +cmap= and +events= are required");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("n=%d", code_n)) code_n = tol_pkg::QUBIT_W'(N_MAX);
    if (!$value$plusargs("m=%d", code_m)) code_m = 0;
    if (!$value$plusargs("w=%d", code_w)) code_w = tol_pkg::ROUND_W'(W_MAX);
    if (!$value$plusargs("flooding=%d", flooding)) flooding = 0;
    if (!$value$plusargs("beta=%d", beta)) beta = 2;
    if (!$value$plusargs("vnp=%d", use_vnp)) use_vnp = 0;
    program_file = $fopen(program_name, "r");
    events_file  = $fopen(events_name, "w");
    cmap_file    = $fopen(cmap_name, "r");
    if (program_file == 0 || events_file == 0 || cmap_file == 0) begin
      $fatal(1, "tb_msgmem: cannot open the program, cmap or events file");
    end
    while ($fscanf(
        cmap_file, "%d %d", group, pos
    ) == 2) begin
      cmap_g.push_back(group);
      cmap_k.push_back(pos);
    end
    $fclose(cmap_file);
    void'($urandom(seed));
  end

  always_comb begin
    cfg          = '0;
    cfg.n        = code_n;
    cfg.m_x      = code_m;
    cfg.m_z      = code_m;
    cfg.w        = code_w;
    cfg.flooding = flooding;
    cfg.beta     = beta;
    cfg.alpha    = 5'd12;
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (rst_n && cycle > max_cycles) begin
      $fatal(1, "tb_msgmem: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Sequencer bookkeeping
  // ===========================================================================
  // A layer's read phase runs from the issue of its first subset to the
  // issue of its last, idle cycles included. A slot issues one subset a
  // cycle from its acceptance, as many as the largest bank load of its
  // lanes, and o_slot_done comes one cycle after the last. Write phases are
  // seen in order.
  int unsigned layer_end    [LAYERS_MAX];
  int unsigned layer_length [LAYERS_MAX];
  int unsigned write_end    [LAYERS_MAX];
  int unsigned write_phases;
  int unsigned slot_index;
  int          slot_layer;
  int unsigned last_done;
  int unsigned start_cycle;
  logic        slot_open;
  int unsigned open_accept;
  int unsigned open_end;

  function automatic int unsigned subsets_of(input tol_pkg::lane_req_t [NLANE-1:0] lane);
    int unsigned load[NLANE];
    int unsigned most;
    most = 1;
    for (int b = 0; b < NLANE; b++) begin
      load[b] = 0;
    end
    for (int l = 0; l < NLANE; l++) begin
      if (lane[l].valid) begin
        load[lane[l].bank] = load[lane[l].bank] + 1;
        if (load[lane[l].bank] > most) most = load[lane[l].bank];
      end
    end
    return most;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_phases <= 0;
      slot_open    <= 1'b0;
      last_done    <= 0;
      start_cycle  <= 0;
    end else begin
      if (slot_valid && slot_ready) begin
        int unsigned issue_end;
        issue_end = cycle + subsets_of(slot_lane) - 1;
        slot_open   <= 1'b1;
        open_accept <= cycle;
        open_end    <= issue_end;
        last_done   <= issue_end;
        if (slot_info.first_slot) begin
          start_cycle <= cycle;
        end
        if (slot_info.last_slot) begin
          layer_end[slot_layer] <= issue_end;
          layer_length[slot_layer] <= issue_end + 1 - (slot_info.first_slot ? cycle : start_cycle);
        end
      end else if (slot_done) begin
        slot_open <= 1'b0;
      end
      if (wr_subset_last && wr_info.last_slot) begin
        write_end[write_phases] <= cycle;
        write_phases            <= write_phases + 1;
      end
    end
  end

  // ===========================================================================
  // Write side: random words, or tol_vnp with a result FIFO model
  // ===========================================================================
  // In the random mode each replayed lane gets a fresh random word and
  // message VNP_WR_LATENCY cycles later, so that every write can be told
  // apart. With +vnp=1 the words come from tol_vnp, and every layer gets a
  // random result set pushed when its last row reaches the check processors.
  localparam int unsigned RES_EDGES = tol_pkg::RES_EDGES;

  logic                [NLANE-1:0]                vnp_mask_r;
  tol_pkg::post_word_t [NLANE-1:0]                vnp_word_r;
  tol_pkg::msg_t       [NLANE-1:0]                vnp_msg_r;
  logic                [NLANE-1:0]                rand_valid;
  tol_pkg::post_word_t [NLANE-1:0]                rand_word;
  tol_pkg::msg_t       [NLANE-1:0]                rand_msg;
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
  logic                [NLANE-1:0]                vnp_valid;
  tol_pkg::post_word_t [NLANE-1:0]                vnp_word;
  tol_pkg::msg_t       [NLANE-1:0]                vnp_msg;
  logic                                           vnp_changed;
  tol_pkg::msg_t       [  NCP-1:0][RES_EDGES-1:0] res_queue       [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      vnp_mask_r <= '0;
      rand_valid <= '0;
    end else begin
      vnp_mask_r <= wr_replay;
      for (int l = 0; l < NLANE; l++) begin
        vnp_word_r[l] <= tol_pkg::post_word_t'({$urandom, $urandom});
        vnp_msg_r[l]  <= tol_pkg::msg_t'($urandom);
      end
      rand_valid <= vnp_mask_r;
      rand_word  <= vnp_word_r;
      rand_msg   <= vnp_msg_r;
    end
  end

  tol_vnp #(
      .NCP(NCP)
  ) u_vnp (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (1'b0),
      .i_cfg            (cfg),
      .i_rd_valid       (rd_valid),
      .i_rd_word        (rd_word),
      .i_rd_msg         (rd_msg),
      .i_rd_lane        (rd_lane),
      .i_rd_info        (rd_info),
      .i_rd_subset_last (rd_subset_last),
      .o_cnp_valid      (cnp_valid),
      .o_cnp_q          (cnp_q),
      .o_cnp_hd         (cnp_hd),
      .o_cnp_mag        (cnp_mag),
      .o_cnp_lane       (cnp_lane),
      .o_cnp_info       (cnp_info),
      .o_cnp_subset_last(cnp_subset_last),
      .o_cnp_det        (cnp_det),
      .i_res_valid      (res_valid),
      .i_res_msg        (res_msg),
      .o_res_pop        (res_pop),
      .i_wr_replay      (wr_replay),
      .i_wr_info        (wr_info),
      .i_wr_subset_last (wr_subset_last),
      .o_wr_valid       (vnp_valid),
      .o_wr_word        (vnp_word),
      .o_wr_msg         (vnp_msg),
      .o_wr_changed     (vnp_changed)
  );

  always @(posedge clk) begin
    if (rst_n && cnp_subset_last && cnp_info.last_slot) begin
      tol_pkg::msg_t [NCP-1:0][RES_EDGES-1:0] result;
      for (int k = 0; k < NCP; k++) begin
        for (int e = 0; e < RES_EDGES; e++) begin
          result[k][e] = tol_pkg::sat_msg(int'($urandom_range(0, 254)) - 127);
        end
      end
      res_queue.push_back(result);
      $fwrite(events_file, "Q %0d", cycle);
      for (int k = 0; k < NCP; k++) begin
        for (int e = 0; e < RES_EDGES; e++) begin
          $fwrite(events_file, " %h", result[k][e]);
        end
      end
      $fwrite(events_file, "\n");
    end
    if (rst_n && res_pop) begin
      if (res_queue.size() == 0) begin
        $fatal(1, "tb_msgmem: result pop with no result at cycle %0d", cycle);
      end
      void'(res_queue.pop_front());
    end
  end

  always_comb begin
    res_valid = (res_queue.size() > 0) ? '1 : '0;
    res_msg   = (res_queue.size() > 0) ? res_queue[0] : '0;
  end

  assign wr_valid = (use_vnp != 0) ? vnp_valid : rand_valid;
  assign wr_word  = (use_vnp != 0) ? vnp_word : rand_word;
  assign wr_msg   = (use_vnp != 0) ? vnp_msg : rand_msg;

  // ===========================================================================
  // Check map model, one cycle latency
  // ===========================================================================
  always @(posedge clk) begin
    if (cmap_rd_en) begin
      for (int l = 0; l < NLANE; l++) begin
        int j;
        j = int'(cmap_rd_word) * NLANE + l;
        cmap_group[l] <= (j < cmap_g.size()) ? tol_pkg::GROUP_W'(cmap_g[j]) : '0;
        cmap_pos[l]   <= (j < cmap_k.size()) ? tol_pkg::POS_W'(cmap_k[j]) : '0;
      end
    end
  end

  // ===========================================================================
  // Event log
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (slot_valid && slot_ready) begin
        $fwrite(events_file, "A %0d %0d\n", cycle, slot_index);
      end
      if (slot_done) begin
        $fwrite(events_file, "D %0d\n", cycle);
      end
      if (rd_valid != '0 || rd_subset_last) begin
        $fwrite(events_file, "R %0d %0d %h", cycle, rd_subset_last, rd_info);
        for (int l = 0; l < NLANE; l++) begin
          if (rd_valid[l]) begin
            $fwrite(events_file, " %0d %h %h %h", l, rd_word[l], rd_msg[l], rd_lane[l]);
          end
        end
        $fwrite(events_file, "\n");
      end
      if (wr_replay != '0 || wr_subset_last) begin
        $fwrite(events_file, "P %0d %0d %h %h\n", cycle, wr_subset_last, wr_info, wr_replay);
      end
      if (wr_valid != '0) begin
        $fwrite(events_file, "V %0d", cycle);
        for (int l = 0; l < NLANE; l++) begin
          if (wr_valid[l]) begin
            $fwrite(events_file, " %0d %h %h", l, wr_word[l], wr_msg[l]);
          end
        end
        $fwrite(events_file, "\n");
      end
      if (use_vnp != 0 && (cnp_valid != '0 || cnp_subset_last)) begin
        $fwrite(events_file, "C %0d %0d %h %h", cycle, cnp_subset_last, cnp_info, cnp_det);
        for (int l = 0; l < NLANE; l++) begin
          if (cnp_valid[l]) begin
            $fwrite(events_file, " %0d %h %0d %h %h", l, cnp_q[l], cnp_hd[l], cnp_mag[l],
                    cnp_lane[l]);
          end
        end
        $fwrite(events_file, "\n");
      end
      if (use_vnp != 0 && vnp_changed) begin
        $fwrite(events_file, "H %0d\n", cycle);
      end
      if (bits_valid) begin
        $fwrite(events_file, "B %0d %h\n", cycle, bits);
      end
      if (fix_done) begin
        $fwrite(events_file, "F %0d\n", cycle);
      end
      if (ld_valid && ld_ready) begin
        $fwrite(events_file, "L %0d\n", cycle);
      end
    end
  end

  // ===========================================================================
  // Program driver
  // ===========================================================================
  // File fields are read as int and cut to the port widths.
  /* verilator lint_off UNUSEDSIGNAL */
  // Values assigned after a clock edge are seen in the next cycle, cycle + 1.
  // Every handshake signal is assigned at most once per edge: a task leaves
  // its valid high when it returns, and idle cycles drop every valid.
  task automatic idle_cycle();
    slot_valid <= 1'b0;
    ld_valid   <= 1'b0;
    req_valid  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_until(input int unsigned at);
    while (cycle + 1 < at) begin
      idle_cycle();
    end
  endtask

  task automatic drive_slot();
    int layer;
    int dep;
    int extra;
    int pause;
    int gap;
    int info  [13];
    int lane  [ 4];

    void'($fscanf(program_file, "%d %d %d %d %d", layer, dep, extra, pause, gap));
    for (int i = 0; i < 13; i++) begin
      void'($fscanf(program_file, "%d", info[i]));
    end
    repeat (pause) idle_cycle();

    slot_info.sweep      <= 1'b0;
    slot_info.msg_addr   <= tol_pkg::MSGADR_W'(info[0]);
    slot_info.slot       <= 3'(info[1]);
    slot_info.first_slot <= 1'(info[2]);
    slot_info.last_slot  <= 1'(info[3]);
    slot_info.meas       <= 1'(info[4]);
    slot_info.round      <= tol_pkg::ROUND_W'(info[5]);
    slot_info.group      <= tol_pkg::GROUP_W'(info[6]);
    slot_info.iter_last  <= 1'(info[7]);
    slot_info.iter       <= tol_pkg::ITER_W'(info[8]);
    slot_info.epoch      <= tol_pkg::EPOCH_W'(info[9]);
    slot_info.run_first  <= 1'(info[10]);
    slot_info.copy_best  <= 1'(info[11]);
    slot_info.best_src   <= tol_pkg::state_src_e'(info[12]);
    for (int l = 0; l < NLANE; l++) begin
      void'($fscanf(program_file, "%d %d %d %d", lane[0], lane[1], lane[2], lane[3]));
      slot_lane[l].valid    <= 1'(lane[0]);
      slot_lane[l].bank     <= tol_pkg::BANK_W'(lane[1]);
      slot_lane[l].addr     <= tol_pkg::BANKADR_W'(lane[2]);
      slot_lane[l].variable <= tol_pkg::VAR_W'(lane[3]);
    end

    // idle cycle before the last slot of an iteration with an odd slot count
    if (gap > 0) begin
      wait_until(last_done + 1 + gap);
    end

    // dependency hold on the latest layer that shares a variable
    if (info[2] != 0 && dep >= 0) begin
      while (write_phases <= dep) begin
        idle_cycle();
      end
      wait_until(write_end[dep] + hold + extra);
    end

    // padding: the read end may not come before the previous read end plus
    // the previous read length
    if (info[3] != 0 && layer > 0) begin
      wait_until(layer_end[layer-1] + layer_length[layer-1]);
    end

    slot_layer <= layer;
    ld_valid   <= 1'b0;
    req_valid  <= 1'b0;
    slot_valid <= 1'b1;
    @(posedge clk);
    while (!slot_ready) begin
      @(posedge clk);
    end
    slot_index <= slot_index + 1;
  endtask

  task automatic drive_load();
    int               meas;
    int               round;
    int               base;
    int               prior;
    logic [NLANE-1:0] mask;
    logic [NLANE-1:0] det;

    void'($fscanf(program_file, "%d %d %d %h %h", meas, round, base, mask, det));
    for (int l = 0; l < NLANE; l++) begin
      void'($fscanf(program_file, "%d", prior));
      ld_prior[l] <= tol_pkg::llr_t'(prior);
    end
    slot_valid <= 1'b0;
    req_valid <= 1'b0;
    ld_valid <= 1'b1;
    ld_meas <= 1'(meas);
    ld_round <= tol_pkg::ROUND_W'(round);
    ld_base <= tol_pkg::QUBIT_W'(base);
    ld_lane <= mask;
    ld_det <= det;
    @(posedge clk);
    while (!ld_ready) begin
      @(posedge clk);
    end
  endtask

  task automatic drive_read();
    int meas;
    int round;
    int base;
    int source;

    void'($fscanf(program_file, "%d %d %d %d", meas, round, base, source));
    slot_valid <= 1'b0;
    ld_valid   <= 1'b0;
    req_valid  <= 1'b1;
    req_meas   <= 1'(meas);
    req_round  <= tol_pkg::ROUND_W'(round);
    req_base   <= tol_pkg::QUBIT_W'(base);
    req_source <= tol_pkg::state_src_e'(source);
    @(posedge clk);
    while (!req_ready) begin
      @(posedge clk);
    end
  endtask

  task automatic drive_fix();
    int bank;
    int addr;
    int copy;

    void'($fscanf(program_file, "%d %d %d", bank, addr, copy));
    slot_valid    <= 1'b0;
    ld_valid      <= 1'b0;
    req_valid     <= 1'b0;
    fix_valid     <= 1'b1;
    fix_cand      <= '0;
    fix_cand.bank <= tol_pkg::BANK_W'(bank);
    fix_cand.addr <= tol_pkg::BANKADR_W'(addr);
    fix_copy      <= tol_pkg::state_src_e'(copy);
    @(posedge clk);
    fix_valid <= 1'b0;
    while (!fix_done) begin
      @(posedge clk);
    end
  endtask

  initial begin : driver
    int op;
    slot_valid   = 1'b0;
    slot_lane    = '0;
    slot_info    = '0;
    slot_index   = 0;
    slot_layer   = 0;
    ld_valid     = 1'b0;
    ld_meas      = 1'b0;
    ld_round     = '0;
    ld_base      = '0;
    ld_prior     = '0;
    ld_det       = '0;
    ld_lane      = '0;
    req_valid    = 1'b0;
    req_meas     = 1'b0;
    req_round    = '0;
    req_base     = '0;
    req_source   = tol_pkg::SRC_PRIOR;
    fix_valid    = 1'b0;
    fix_cand     = '0;
    fix_copy     = tol_pkg::SRC_COPY0;
    program_done = 1'b0;
    @(posedge rst_n);
    @(posedge clk);
    forever begin
      if ($fscanf(program_file, "%d", op) != 1) begin
        $fatal(1, "tb_msgmem: program ends without an end line");
      end
      if (op == OP_SLOT) begin
        drive_slot();
      end else if (op == OP_LOAD) begin
        drive_load();
      end else if (op == OP_READ) begin
        drive_read();
      end else if (op == OP_FIX) begin
        drive_fix();
      end else if (op == OP_WAIT) begin
        int cycles;
        void'($fscanf(program_file, "%d", cycles));
        repeat (cycles) idle_cycle();
      end else if (op == OP_END) begin
        idle_cycle();
        program_done = 1'b1;
        break;
      end else begin
        $fatal(1, "tb_msgmem: program op %0d", op);
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Reset and end of test
  // ===========================================================================
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!program_done) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    $fclose(events_file);
    $display("TB DONE cycles %0d slots %0d write phases %0d", cycle, slot_index, write_phases);
    $finish;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic banks_distinct(input logic [NLANE-1:0] valid,
                                          input tol_pkg::lane_req_t [NLANE-1:0] lane);
    logic [NLANE-1:0] used;
    used = '0;
    for (int l = 0; l < NLANE; l++) begin
      if (valid[l]) begin
        if (used[lane[l].bank]) return 1'b0;
        used[lane[l].bank] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  property p_slot_stable;
    @(posedge clk) disable iff (!rst_n) (slot_valid && !slot_ready) |=> (slot_valid && $stable(
        slot_lane
    ) && $stable(
        slot_info
    ));
  endproperty
  property p_wait_bound;
    @(posedge clk) disable iff (!rst_n) slot_open |-> (cycle - open_accept <= WAIT_MAX + 1);
  endproperty
  property p_slot_done;
    @(posedge clk) disable iff (!rst_n) slot_done == (slot_open && (cycle == open_end + 1));
  endproperty
  property p_read_banks_distinct;
    @(posedge clk) disable iff (!rst_n) banks_distinct(
        rd_valid, rd_lane
    );
  endproperty
  a_slot_stable :
  assert property (p_slot_stable);
  a_wait_bound :
  assert property (p_wait_bound);
  a_slot_done :
  assert property (p_slot_done);
  a_read_banks_distinct :
  assert property (p_read_banks_distinct);

endmodule
