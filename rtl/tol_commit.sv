// =============================================================================
// tol_commit.sv : Pauli frame, logical masks and output records
// =============================================================================

module tol_commit #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned M_MAX = tol_pkg::M_MAX,
    parameter int unsigned K_MAX = tol_pkg::K_MAX
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_run,
    input  logic                  [    tol_pkg::CYCLE_W-1:0] i_cycle,
    // only the geometry fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::dec_cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             i_active_copy,
    input  logic                                             i_hdr_valid,
    output logic                                             o_hdr_ready,
    input  tol_pkg::commit_hdr_t                             i_hdr,
    input  logic                                             i_word_valid,
    input  tol_pkg::commit_word_t                            i_word,
    input  logic                                             i_tab_valid,
    input  tol_pkg::tab_req_t                                i_tab,
    output logic                                             o_tab_ready,
    output logic                                             o_tab_rvalid,
    output logic                  [ tol_pkg::AXI_DATA_W-1:0] o_tab_rdata,
    output logic                                             o_m_tvalid,
    input  logic                                             i_m_tready,
    output logic                  [tol_pkg::TDATA_OUT_W-1:0] o_m_tdata,
    output logic                                             o_m_tlast,
    output logic                                             o_latency_valid,
    output logic                  [    tol_pkg::CYCLE_W-1:0] o_latency,
    output logic                                             o_record_done,
    output logic                                             o_unconverged,
    output logic                                             o_osd_corrected,
    output logic                                             o_osd_failed,
    output logic                  [    tol_pkg::CYCLE_W-1:0] o_record_stamp,
    output logic                                             o_mask_busy
);

  import tol_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NXW = (N_MAX + 63) / 64;
  localparam int unsigned MXW = (M_MAX + 63) / 64;
  localparam int unsigned MASK_WORDS = K_MAX * NXW;
  localparam int unsigned MASK_ADDR_W = $clog2(2 * MASK_WORDS);
  localparam int unsigned WIDX_W = 6;
  localparam logic [WIDX_W-1:0] ONE_WORD = WIDX_W'(1);
  localparam int unsigned KIDX_W = 7;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned BEAT_W64 = 64;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COLLECT,
    ST_LOGIC,
    ST_SEND
  } state_e;

  typedef enum logic [3:0] {
    SEC_HDR0,
    SEC_HDR1,
    SEC_NET_X,
    SEC_NET_Z,
    SEC_BND_X,
    SEC_BND_Z,
    SEC_FLIP_X,
    SEC_FLIP_Z,
    SEC_FRAME_X,
    SEC_FRAME_Z
  } section_e;

  function automatic logic [WIDX_W-1:0] word_count(input logic [QUBIT_W-1:0] count);
    logic [QUBIT_W:0] rounded;
    rounded = (QUBIT_W + 1)'(count) + (QUBIT_W + 1)'(6'd63);
    return WIDX_W'(rounded >> 6);
  endfunction

  // bits of the last word below count, every bit when count is a multiple of 64
  function automatic logic [BEAT_W64-1:0] tail_mask(input logic [5:0] count);
    if (count == 6'd0) begin
      return '1;
    end
    return (BEAT_W64'(1'b1) << count) - BEAT_W64'(1'b1);
  endfunction

  // ===========================================================================
  // Window state
  // ===========================================================================
  state_e                                   state_r;
  state_e                                   state_nxt;
  commit_hdr_t                              hdr_r;
  logic                                     copy_r;
  logic        [  WIDX_W-1:0]               nx_r;
  logic        [         1:0][  WIDX_W-1:0] mw_r;
  logic        [         1:0][  KIDX_W-1:0] k_r;
  logic        [  KIDX_W-1:0]               k_top_r;
  logic        [BEAT_W64-1:0]               n_tail_r;
  logic        [         1:0][BEAT_W64-1:0] m_tail_r;
  logic        [ COUNT_W-1:0]               words_left_r;
  logic                                     hdr_fire;
  logic                                     word_fire;
  logic                                     logic_done;
  logic                                     send_done;

  assign o_hdr_ready = i_rst_n && (state_r == ST_IDLE) && i_run;
  assign hdr_fire    = i_hdr_valid && o_hdr_ready;
  assign word_fire   = i_word_valid && (state_r == ST_COLLECT) && i_run;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (hdr_fire) begin
          state_nxt = ST_COLLECT;
        end
      end
      ST_COLLECT: begin
        if (!i_run) begin
          state_nxt = ST_IDLE;
        end else if (words_left_r == '0) begin
          state_nxt = ST_LOGIC;
        end
      end
      ST_LOGIC: begin
        if (!i_run) begin
          state_nxt = ST_IDLE;
        end else if (logic_done) begin
          state_nxt = ST_SEND;
        end
      end
      ST_SEND: begin
        if (send_done) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // the data words of every committed round of both types, then the boundary words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_r        <= '0;
      copy_r       <= 1'b0;
      nx_r         <= '0;
      mw_r         <= '0;
      k_r          <= '0;
      k_top_r      <= '0;
      n_tail_r     <= '0;
      m_tail_r     <= '0;
      words_left_r <= '0;
    end else if (hdr_fire) begin
      hdr_r <= i_hdr;
      copy_r <= i_active_copy;
      nx_r <= word_count(i_cfg.n);
      mw_r[0] <= word_count(i_cfg.m_x);
      mw_r[1] <= word_count(i_cfg.m_z);
      k_r[0] <= i_cfg.k_x;
      k_r[1] <= i_cfg.k_z;
      k_top_r <= (i_cfg.k_x > i_cfg.k_z) ? i_cfg.k_x : i_cfg.k_z;
      n_tail_r <= tail_mask(i_cfg.n[5:0]);
      m_tail_r[0] <= tail_mask(i_cfg.m_x[5:0]);
      m_tail_r[1] <= tail_mask(i_cfg.m_z[5:0]);
      words_left_r <= COUNT_W'(2 * 32'(i_hdr.committed) * 32'(word_count(
          i_cfg.n
      ))) + COUNT_W'(word_count(
          i_cfg.m_x
      )) + COUNT_W'(word_count(
          i_cfg.m_z
      ));
    end else if (word_fire) begin
      words_left_r <= words_left_r - 1'b1;
    end
  end

  // ===========================================================================
  // Net correction, boundary flips and Pauli frame
  // ===========================================================================
  logic [         1:0][NXW-1:0][BEAT_W64-1:0] net_r;
  logic [         1:0][NXW-1:0][BEAT_W64-1:0] frame_r;
  logic [         1:0][MXW-1:0][BEAT_W64-1:0] bnd_r;
  logic [BEAT_W64-1:0]                        word_bits;
  logic [  WIDX_W-1:0]                        word_index;
  logic [  WIDX_W-1:0]                        word_limit;
  logic [BEAT_W64-1:0]                        word_tail;

  // bits beyond N or M of the type are dropped
  always_comb begin
    word_index = WIDX_W'(i_word.index);
    word_limit = i_word.meas ? mw_r[i_word.typ] : nx_r;
    word_tail  = i_word.meas ? m_tail_r[i_word.typ] : n_tail_r;
    if (word_index + 1'b1 < word_limit) begin
      word_bits = i_word.bits;
    end else if (word_index + 1'b1 == word_limit) begin
      word_bits = i_word.bits & word_tail;
    end else begin
      word_bits = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hdr_fire) begin
      net_r <= '0;
      bnd_r <= '0;
    end else if (word_fire) begin
      for (int unsigned typ = 0; typ < 2; typ++) begin
        for (int unsigned word = 0; word < NXW; word++) begin
          if (!i_word.meas && (32'(i_word.typ) == typ) && (32'(i_word.index) == word)) begin
            net_r[typ][word] <= net_r[typ][word] ^ word_bits;
          end
        end
        for (int unsigned word = 0; word < MXW; word++) begin
          if (i_word.meas && (32'(i_word.typ) == typ) && (32'(i_word.index) == word)) begin
            bnd_r[typ][word] <= word_bits;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      frame_r <= '0;
    end else if (word_fire) begin
      for (int unsigned typ = 0; typ < 2; typ++) begin
        for (int unsigned word = 0; word < NXW; word++) begin
          if (!i_word.meas && (32'(i_word.typ) == typ) && (32'(i_word.index) == word)) begin
            frame_r[typ][word] <= frame_r[typ][word] ^ word_bits;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Mask RAMs
  // ===========================================================================
  logic                                 logic_issue;
  logic [MASK_ADDR_W-1:0]               logic_index_r;
  logic                                 fold_valid;
  logic [            1:0][BEAT_W64-1:0] mask_word;

  tol_commit_mask #(
      .N_MAX      (N_MAX),
      .K_MAX      (K_MAX),
      .MASK_WORDS (MASK_WORDS),
      .MASK_ADDR_W(MASK_ADDR_W)
  ) u_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tab_valid (i_tab_valid),
      .i_tab       (i_tab),
      .o_tab_ready (o_tab_ready),
      .o_tab_rvalid(o_tab_rvalid),
      .o_tab_rdata (o_tab_rdata),
      .i_fold_busy (state_r == ST_LOGIC),
      .i_fold_read (logic_issue),
      .i_fold_copy (copy_r),
      .i_fold_index(logic_index_r),
      .o_fold_valid(fold_valid),
      .o_fold_word (mask_word)
  );

  // ===========================================================================
  // Logical flips and logical frame
  // ===========================================================================
  // Mask k is read one 64-bit word per cycle for both types at once. The frame
  // has already taken this window's correction, so the same pass gives the
  // logical frame with the masks in force, even after a table swap. A mask
  // word arrives two cycles after its read is issued, and the correction words
  // follow it through issue_*_r and stage_*_r.
  logic                            issuing_r;
  logic [KIDX_W-1:0]               logic_k_r;
  logic [WIDX_W-1:0]               logic_w_r;
  logic                            issue_valid_r;
  logic [KIDX_W-1:0]               issue_k_r;
  logic [WIDX_W-1:0]               issue_w_r;
  logic                            issue_first_r;
  logic                            issue_last_r;
  logic                            stage_valid_r;
  logic [KIDX_W-1:0]               stage_k_r;
  logic                            stage_first_r;
  logic                            stage_last_r;
  logic [       1:0][BEAT_W64-1:0] stage_net_r;
  logic [       1:0][BEAT_W64-1:0] stage_frame_r;
  logic [       1:0]               acc_flip_r;
  logic [       1:0]               acc_frame_r;
  logic [       1:0]               flip_bit;
  logic [       1:0]               frame_bit;
  logic [       1:0][   K_MAX-1:0] flips_r;
  logic [       1:0][   K_MAX-1:0] lframe_r;
  logic                            last_word;
  logic                            last_mask;

  assign logic_issue = (state_r == ST_LOGIC) && issuing_r && i_run;
  assign last_word   = (logic_w_r + 1'b1 == nx_r);
  assign last_mask   = (logic_k_r + 1'b1 == k_top_r);
  assign logic_done  = !issuing_r && !issue_valid_r && !stage_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r     <= 1'b0;
      logic_k_r     <= '0;
      logic_w_r     <= '0;
      logic_index_r <= '0;
    end else if (state_r == ST_COLLECT) begin
      issuing_r     <= (k_top_r != '0);
      logic_k_r     <= '0;
      logic_w_r     <= '0;
      logic_index_r <= '0;
    end else if (logic_issue) begin
      if (last_word) begin
        logic_w_r     <= '0;
        logic_k_r     <= logic_k_r + 1'b1;
        logic_index_r <= logic_index_r + MASK_ADDR_W'(NXW) - MASK_ADDR_W'(logic_w_r);
        issuing_r     <= !last_mask;
      end else begin
        logic_w_r     <= logic_w_r + 1'b1;
        logic_index_r <= logic_index_r + 1'b1;
      end
    end
  end

  // issue and stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      stage_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= logic_issue;
      stage_valid_r <= issue_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (logic_issue) begin
      issue_k_r     <= logic_k_r;
      issue_w_r     <= logic_w_r;
      issue_first_r <= (logic_w_r == '0);
      issue_last_r  <= last_word;
    end
    if (issue_valid_r) begin
      stage_k_r     <= issue_k_r;
      stage_first_r <= issue_first_r;
      stage_last_r  <= issue_last_r;
      for (int unsigned typ = 0; typ < 2; typ++) begin
        stage_net_r[typ]   <= net_r[typ][issue_w_r];
        stage_frame_r[typ] <= frame_r[typ][issue_w_r];
      end
    end
  end

  // fold
  always_comb begin
    for (int unsigned typ = 0; typ < 2; typ++) begin
      flip_bit[typ] = (^(mask_word[typ] & stage_net_r[typ])) ^ (acc_flip_r[typ] && !stage_first_r);
      frame_bit[typ] = (^(mask_word[typ] & stage_frame_r[typ]))
          ^ (acc_frame_r[typ] && !stage_first_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hdr_fire) begin
      acc_flip_r  <= '0;
      acc_frame_r <= '0;
      flips_r     <= '0;
      lframe_r    <= '0;
    end else if (stage_valid_r) begin
      acc_flip_r  <= flip_bit;
      acc_frame_r <= frame_bit;
      if (stage_last_r) begin
        for (int unsigned typ = 0; typ < 2; typ++) begin
          if (stage_k_r < k_r[typ]) begin
            flips_r[typ][stage_k_r[$clog2(K_MAX)-1:0]]  <= flip_bit[typ];
            lframe_r[typ][stage_k_r[$clog2(K_MAX)-1:0]] <= frame_bit[typ];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================
  section_e                section_r;
  logic     [  WIDX_W-1:0] index_r;
  logic                    gen_active_r;
  logic                    out_valid_r;
  logic     [BEAT_W64-1:0] out_data_r;
  logic                    out_last_r;
  logic                    out_load;
  logic     [BEAT_W64-1:0] beat;
  section_e                next_section;
  logic                    section_end;
  logic     [  WIDX_W-1:0] section_words;

  always_comb begin
    beat = '0;
    case (section_r)
      SEC_HDR0: begin
        beat[HDR0_WINDOW_LSB+:32]      = hdr_r.window;
        beat[HDR0_TAG_LSB+:TAG_W]      = hdr_r.first_tag;
        beat[HDR0_COMMIT_LSB+:ROUND_W] = hdr_r.committed;
        beat[HDR0_LENGTH_LSB+:ROUND_W] = hdr_r.length;
        beat[HDR0_FINAL_BIT]           = hdr_r.final_window;
      end
      SEC_HDR1: begin
        beat[HDR1_ITER_X_LSB+:ITER_W]              = hdr_r.iter_x;
        beat[HDR1_ITER_Z_LSB+:ITER_W]              = hdr_r.iter_z;
        beat[HDR1_RESTART_X_LSB+:RESTART_W]        = hdr_r.restart_x;
        beat[HDR1_RESTART_Z_LSB+:RESTART_W]        = hdr_r.restart_z;
        beat[HDR1_ERASED_LSB+:ROUND_W]             = hdr_r.erased;
        beat[HDR1_CONV_X_BIT]                      = hdr_r.conv_x;
        beat[HDR1_CONV_Z_BIT]                      = hdr_r.conv_z;
        beat[HDR1_UNCONV_X_BIT]                    = !hdr_r.conv_x;
        beat[HDR1_UNCONV_Z_BIT]                    = !hdr_r.conv_z;
        beat[HDR1_BUDGET_X_BIT]                    = hdr_r.budget_x;
        beat[HDR1_BUDGET_Z_BIT]                    = hdr_r.budget_z;
        beat[HDR1_CORRECTED_X_BIT]                 = hdr_r.osd_x.corrected;
        beat[HDR1_CORRECTED_Z_BIT]                 = hdr_r.osd_z.corrected;
        beat[HDR1_FAILED_X_BIT]                    = hdr_r.osd_x.failed;
        beat[HDR1_FAILED_Z_BIT]                    = hdr_r.osd_z.failed;
        beat[HDR1_REASON_X_LSB+:$bits(osd_fail_e)] = hdr_r.osd_x.reason;
        beat[HDR1_REASON_Z_LSB+:$bits(osd_fail_e)] = hdr_r.osd_z.reason;
        beat[HDR1_SATISFIED_X_BIT]                 = hdr_r.osd_x.satisfied;
        beat[HDR1_SATISFIED_Z_BIT]                 = hdr_r.osd_z.satisfied;
      end
      SEC_NET_X:   beat = net_r[0][index_r];
      SEC_NET_Z:   beat = net_r[1][index_r];
      SEC_BND_X:   beat = bnd_r[0][index_r];
      SEC_BND_Z:   beat = bnd_r[1][index_r];
      SEC_FLIP_X:  beat[K_MAX-1:0] = flips_r[0];
      SEC_FLIP_Z:  beat[K_MAX-1:0] = flips_r[1];
      SEC_FRAME_X: beat[K_MAX-1:0] = lframe_r[0];
      SEC_FRAME_Z: beat[K_MAX-1:0] = lframe_r[1];
      default:     beat = '0;
    endcase
  end

  // empty boundary sections (M = 0) are skipped
  always_comb begin
    case (section_r)
      SEC_NET_X, SEC_NET_Z: section_words = nx_r;
      SEC_BND_X: section_words = mw_r[0];
      SEC_BND_Z: section_words = mw_r[1];
      SEC_HDR0, SEC_HDR1, SEC_FLIP_X, SEC_FLIP_Z, SEC_FRAME_X, SEC_FRAME_Z:
      section_words = ONE_WORD;
      default: section_words = ONE_WORD;
    endcase
    section_end = (index_r + 1'b1 >= section_words);
    case (section_r)
      SEC_HDR0:    next_section = SEC_HDR1;
      SEC_HDR1:    next_section = SEC_NET_X;
      SEC_NET_X:   next_section = SEC_NET_Z;
      SEC_NET_Z: begin
        if (mw_r[0] != '0) begin
          next_section = SEC_BND_X;
        end else if (mw_r[1] != '0) begin
          next_section = SEC_BND_Z;
        end else begin
          next_section = SEC_FLIP_X;
        end
      end
      SEC_BND_X:   next_section = (mw_r[1] != '0) ? SEC_BND_Z : SEC_FLIP_X;
      SEC_BND_Z:   next_section = SEC_FLIP_X;
      SEC_FLIP_X:  next_section = SEC_FLIP_Z;
      SEC_FLIP_Z:  next_section = SEC_FRAME_X;
      SEC_FRAME_X: next_section = SEC_FRAME_Z;
      SEC_FRAME_Z: next_section = SEC_FRAME_Z;
      default:     next_section = SEC_FRAME_Z;
    endcase
  end

  assign out_load  = gen_active_r && (!out_valid_r || i_m_tready);
  assign send_done = out_valid_r && i_m_tready && out_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      section_r    <= SEC_HDR0;
      index_r      <= '0;
      gen_active_r <= 1'b0;
    end else if ((state_r == ST_LOGIC) && (state_nxt == ST_SEND)) begin
      section_r    <= SEC_HDR0;
      index_r      <= '0;
      gen_active_r <= 1'b1;
    end else if (out_load) begin
      if (section_r == SEC_FRAME_Z) begin
        gen_active_r <= 1'b0;
      end else if (section_end) begin
        section_r <= next_section;
        index_r   <= '0;
      end else begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r  <= '0;
      out_last_r  <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
      out_data_r  <= beat;
      out_last_r  <= (section_r == SEC_FRAME_Z);
    end else if (i_m_tready) begin
      out_valid_r <= 1'b0;
    end
  end

  assign o_m_tvalid = i_rst_n && out_valid_r;
  assign o_m_tdata  = out_data_r;
  assign o_m_tlast  = out_last_r;

  // ===========================================================================
  // Window results
  // ===========================================================================
  logic               done_r;
  logic               unconverged_r;
  logic               osd_corrected_r;
  logic               osd_failed_r;
  logic [CYCLE_W-1:0] latency_r;
  logic [CYCLE_W-1:0] stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r          <= 1'b0;
      unconverged_r   <= 1'b0;
      osd_corrected_r <= 1'b0;
      osd_failed_r    <= 1'b0;
      latency_r       <= '0;
      stamp_r         <= '0;
    end else begin
      done_r          <= send_done;
      unconverged_r   <= send_done && !(hdr_r.conv_x && hdr_r.conv_z);
      osd_corrected_r <= send_done && (hdr_r.osd_x.corrected || hdr_r.osd_z.corrected);
      osd_failed_r    <= send_done && (hdr_r.osd_x.failed || hdr_r.osd_z.failed);
      if (send_done) begin
        latency_r <= i_cycle - hdr_r.start_stamp;
        stamp_r   <= i_cycle;
      end
    end
  end

  assign o_record_done   = done_r;
  assign o_latency_valid = done_r;
  assign o_latency       = latency_r;
  assign o_unconverged   = unconverged_r;
  assign o_osd_corrected = osd_corrected_r;
  assign o_osd_failed    = osd_failed_r;
  assign o_record_stamp  = stamp_r;
  assign o_mask_busy     = (state_r == ST_COLLECT) || (state_r == ST_LOGIC);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (K_MAX > BEAT_W64) begin : g_k_max_check
    $error("tol_commit: K_MAX must fit one record beat");
  end

`ifndef SYNTHESIS
  // header taken and beats sent of the record in flight, for the order checks
  logic        sva_pending_r;
  logic [56:0] sva_head_r;
  logic [ 7:0] sva_length_r;
  logic [ 7:0] sva_beats_r;
  logic        sva_last_r;
  logic        beat_fire;

  assign beat_fire = o_m_tvalid && i_m_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_pending_r <= 1'b0;
      sva_beats_r   <= '0;
      sva_last_r    <= 1'b0;
    end else begin
      sva_last_r <= beat_fire && o_m_tlast;
      if (hdr_fire) begin
        sva_pending_r <= 1'b1;
        sva_head_r <= {
          i_hdr.final_window, i_hdr.length, i_hdr.committed, i_hdr.first_tag, i_hdr.window
        };
        sva_beats_r <= '0;
        sva_length_r <= 8'd6 + 8'(2 * 32'(word_count(
            i_cfg.n
        ))) + 8'(word_count(
            QUBIT_W'(i_cfg.m_x)
        )) + 8'(word_count(
            QUBIT_W'(i_cfg.m_z)
        ));
      end else if (beat_fire) begin
        sva_beats_r <= o_m_tlast ? '0 : sva_beats_r + 1'b1;
        if (o_m_tlast) begin
          sva_pending_r <= 1'b0;
        end
      end else if (!i_run && o_mask_busy) begin
        sva_pending_r <= 1'b0;
      end
    end
  end

  property p_record_pending;
    @(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> sva_pending_r;
  endproperty
  property p_record_one_open;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_fire |-> !sva_pending_r;
  endproperty
  property p_record_first;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_fire && (sva_beats_r == '0) |-> (o_m_tdata == BEAT_W64'(sva_head_r));
  endproperty
  property p_record_last;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_fire |-> (o_m_tlast == (sva_beats_r + 1'b1 == sva_length_r));
  endproperty
  property p_record_done;
    @(posedge i_clk) disable iff (!i_rst_n) o_record_done == sva_last_r;
  endproperty
  a_record_pending :
  assert property (p_record_pending);
  a_record_one_open :
  assert property (p_record_one_open);
  a_record_first :
  assert property (p_record_first);
  a_record_last :
  assert property (p_record_last);
  a_record_done :
  assert property (p_record_done);

  property p_hdr_stable;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (i_hdr_valid && !o_hdr_ready) |=> (i_hdr_valid && $stable(
        i_hdr
    ));
  endproperty
  property p_word_expected;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      i_word_valid |-> ((state_r == ST_COLLECT) && (words_left_r != '0));
  endproperty
  property p_word_index;
    @(posedge i_clk) disable iff (!i_rst_n) word_fire |-> (word_index < word_limit);
  endproperty
  property p_out_hold;
    @(posedge i_clk) disable iff (!i_rst_n) (o_m_tvalid && !i_m_tready) |=> (o_m_tvalid && $stable(
        o_m_tdata
    ) && $stable(
        o_m_tlast
    ));
  endproperty
  property p_tab_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_tab_valid |-> (32'(i_tab.index) < MASK_WORDS);
  endproperty
  property p_k_limit;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_fire |-> (32'(i_cfg.k_x) <= K_MAX)
      && (32'(i_cfg.k_z) <= K_MAX);
  endproperty
  property p_word_round;
    @(posedge i_clk) disable iff (!i_rst_n)
      word_fire |-> (i_word.meas ? (i_word.round + 1'b1 == hdr_r.committed)
          : (i_word.round < hdr_r.committed));
  endproperty
  property p_tab_masks_only;
    @(posedge i_clk) disable iff (!i_rst_n) i_tab_valid |-> (i_tab.sel == TAB_MASK);
  endproperty
  a_word_round :
  assert property (p_word_round);
  a_tab_masks_only :
  assert property (p_tab_masks_only);
  a_hdr_stable :
  assert property (p_hdr_stable);
  a_word_expected :
  assert property (p_word_expected);
  a_word_index :
  assert property (p_word_index);
  a_out_hold :
  assert property (p_out_hold);
  a_tab_index :
  assert property (p_tab_index);
  property p_fold_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) fold_valid == stage_valid_r;
  endproperty
  property p_osd_events_with_record;
    @(posedge i_clk) disable iff (!i_rst_n) (o_osd_corrected || o_osd_failed) |-> o_record_done;
  endproperty
  a_k_limit :
  assert property (p_k_limit);
  a_osd_events_with_record :
  assert property (p_osd_events_with_record);
  a_fold_aligned :
  assert property (p_fold_aligned);
`endif

endmodule
