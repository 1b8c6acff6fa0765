// =============================================================================
// tol_commit_formal.sv : proof harness of the record order
// =============================================================================

module tol_commit_formal #(
    parameter int unsigned N_MAX = 8,
    parameter int unsigned M_MAX = 8,
    parameter int unsigned K_MAX = 4
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_run,
    input logic                [tol_pkg::CYCLE_W-1:0] i_cycle,
    input tol_pkg::dec_cfg_t                         i_cfg,
    input logic                                      i_active_copy,
    input logic                                      i_hdr_valid,
    input tol_pkg::commit_hdr_t                      i_hdr,
    input logic                                      i_word_valid,
    input tol_pkg::commit_word_t                     i_word,
    input logic                                      i_tab_valid,
    input tol_pkg::tab_req_t                         i_tab,
    input logic                                      i_m_tready
);

  localparam int unsigned MASK_WORDS = K_MAX * ((N_MAX + 63) / 64);

  logic                                  hdr_ready;
  logic                                  tab_ready;
  logic                                  tab_rvalid;
  logic [   tol_pkg::AXI_DATA_W-1:0]     tab_rdata;
  logic                                  m_tvalid;
  logic [tol_pkg::TDATA_OUT_W-1:0]       m_tdata;
  logic                                  m_tlast;
  logic                                  latency_valid;
  logic [      tol_pkg::CYCLE_W-1:0]     latency;
  logic                                  record_done;
  logic                                  unconverged;
  logic                                  osd_corrected;
  logic                                  osd_failed;
  logic [      tol_pkg::CYCLE_W-1:0]     record_stamp;
  logic                                  mask_busy;

  tol_commit #(
      .N_MAX(N_MAX),
      .M_MAX(M_MAX),
      .K_MAX(K_MAX)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (i_run),
      .i_cycle        (i_cycle),
      .i_cfg          (i_cfg),
      .i_active_copy  (i_active_copy),
      .i_hdr_valid    (i_hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr          (i_hdr),
      .i_word_valid   (i_word_valid),
      .i_word         (i_word),
      .i_tab_valid    (i_tab_valid),
      .i_tab          (i_tab),
      .o_tab_ready    (tab_ready),
      .o_tab_rvalid   (tab_rvalid),
      .o_tab_rdata    (tab_rdata),
      .o_m_tvalid     (m_tvalid),
      .i_m_tready     (i_m_tready),
      .o_m_tdata      (m_tdata),
      .o_m_tlast      (m_tlast),
      .o_latency_valid(latency_valid),
      .o_latency      (latency),
      .o_record_done  (record_done),
      .o_unconverged  (unconverged),
      .o_osd_corrected(osd_corrected),
      .o_osd_failed   (osd_failed),
      .o_record_stamp (record_stamp),
      .o_mask_busy    (mask_busy)
  );

  function automatic logic [5:0] word_count(input logic [10:0] count);
    return 6'((12'(count) + 12'd63) >> 6);
  endfunction

  // ===========================================================================
  // Reset and the window side: the guarantee proven at the tol_window cut
  // ===========================================================================
  // A header is held until taken, and the words of the taken header arrive
  // while it is collected, with indices inside the geometry.
  logic                 init_r = 1'b1;
  logic                 hdr_fire;
  logic                 beat_fire;
  logic                 hdr_wait_r;
  tol_pkg::commit_hdr_t hdr_held_r;
  logic [11:0]          words_r;
  logic [5:0]           nx_r;
  logic [1:0][5:0]      mw_r;
  logic [5:0]           word_limit;

  assign hdr_fire  = i_hdr_valid && hdr_ready;
  assign beat_fire = m_tvalid && i_m_tready;
  assign word_limit = i_word.meas ? mw_r[i_word.typ] : nx_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || !i_run) begin
      hdr_wait_r <= 1'b0;
    end else begin
      hdr_wait_r <= i_hdr_valid && !hdr_ready;
    end
    hdr_held_r <= i_hdr;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ((i_cfg.n >= 1) && (32'(i_cfg.n) <= N_MAX));
    assume (32'(i_cfg.m_x) <= M_MAX);
    assume (32'(i_cfg.m_z) <= M_MAX);
    assume (32'(i_cfg.k_x) <= K_MAX);
    assume (32'(i_cfg.k_z) <= K_MAX);
    assume ((i_hdr.committed >= 1) && (i_hdr.committed <= i_hdr.length)
            && (i_hdr.length <= 4'd3));
    if (hdr_wait_r) begin
      assume (i_hdr_valid && (i_hdr == hdr_held_r));
    end
    if (i_word_valid) begin
      assume (i_run && (words_r != '0) && mask_busy);
      assume (6'(i_word.index) < word_limit);
    end
    // table traffic and correction bits never steer the record sequence
    assume (!i_tab_valid);
    assume (i_word.bits == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r <= '0;
    end else if (hdr_fire) begin
      words_r <= 12'(2 * 32'(i_hdr.committed) * 32'(word_count(i_cfg.n)))
          + 12'(word_count(11'(i_cfg.m_x))) + 12'(word_count(11'(i_cfg.m_z)));
      nx_r    <= word_count(i_cfg.n);
      mw_r[0] <= word_count(11'(i_cfg.m_x));
      mw_r[1] <= word_count(11'(i_cfg.m_z));
    end else if (!i_run) begin
      words_r <= '0;
    end else if (i_word_valid) begin
      words_r <= words_r - 1'b1;
    end
  end

  // ===========================================================================
  // Expected records
  // ===========================================================================
  // pending_r is set by a taken header and cleared by the last beat of its
  // record, or by a flush before the record has started (the window is then
  // abandoned). beats_r counts the beats of the record in flight.
  logic                 pending_r;
  tol_pkg::commit_hdr_t expect_r;
  logic [5:0]           length_r;
  logic [5:0]           beats_r;
  logic                 last_r;
  logic [1:0]           records_r;
  logic                 first_beat;
  logic [63:0]          beat0;
  logic                 last_beat;

  assign first_beat = beat_fire && (beats_r == '0);
  assign beat0 = 64'({
      7'b0,
      expect_r.final_window,
      expect_r.length,
      expect_r.committed,
      expect_r.first_tag,
      expect_r.window
  });
  assign last_beat  = beats_r + 1'b1 == length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      beats_r   <= '0;
      last_r    <= 1'b0;
      records_r <= '0;
    end else begin
      last_r <= beat_fire && m_tlast;
      if (beat_fire && m_tlast && (records_r != '1)) begin
        records_r <= records_r + 1'b1;
      end
      if (hdr_fire) begin
        pending_r <= 1'b1;
        expect_r  <= i_hdr;
        beats_r   <= '0;
        length_r  <= 6'(2 + 4) + 6'(2 * word_count(i_cfg.n)) + word_count(11'(i_cfg.m_x))
            + word_count(11'(i_cfg.m_z));
      end else if (beat_fire) begin
        beats_r <= beats_r + 1'b1;
        if (m_tlast) begin
          pending_r <= 1'b0;
          beats_r   <= '0;
        end
      end else if (!i_run && mask_busy) begin
        pending_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
`ifdef CHECK_ORDER
      // a record only for a taken header, and no header taken over one
      if (beat_fire) begin
        a_pending : assert (pending_r);
      end
      if (hdr_fire) begin
        a_one_open : assert (!pending_r);
      end
      // the first beat names the window, its first round and its commit
      if (first_beat) begin
        a_beat0 : assert (m_tdata == beat0);
      end
`endif
`ifdef CHECK_RECORD
      // one record: the last beat is the last of the geometry, and is
      // reported done once
      if (beat_fire) begin
        a_last : assert (m_tlast == last_beat);
      end
      a_done : assert (record_done == last_r);
`endif
`ifdef COVER_RECORD
      c_first : cover (beat_fire && m_tlast);
      c_second : cover (beat_fire && m_tlast && (records_r == 2'd1));

`endif
    end
  end

endmodule
