// =============================================================================
// tol_commit_mask.sv : logical mask RAMs and their table port
// =============================================================================

module tol_commit_mask #(
    parameter int unsigned N_MAX = tol_pkg::N_MAX,
    parameter int unsigned K_MAX = tol_pkg::K_MAX,
    parameter int unsigned MASK_WORDS = K_MAX * ((N_MAX + 63) / 64),
    parameter int unsigned MASK_ADDR_W = $clog2(2 * MASK_WORDS)
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_tab_valid,
    // sel was resolved by tol_csr and the index is range-checked by tol_commit
    /* verilator lint_off UNUSEDSIGNAL */
    input  tol_pkg::tab_req_t                                                    i_tab,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                                 o_tab_ready,
    output logic                                                                 o_tab_rvalid,
    output logic              [tol_pkg::AXI_DATA_W-1:0]                          o_tab_rdata,
    input  logic                                                                 i_fold_busy,
    input  logic                                                                 i_fold_read,
    input  logic                                                                 i_fold_copy,
    input  logic              [        MASK_ADDR_W-1:0]                          i_fold_index,
    output logic                                                                 o_fold_valid,
    output logic              [                    1:0][tol_pkg::AXI_DATA_W-1:0] o_fold_word
);

  import tol_pkg::*;

  localparam int unsigned MASK_DEPTH = 2 * MASK_WORDS;
  localparam int unsigned WORD_W = AXI_DATA_W;
  localparam int unsigned LANES = WORD_W / 8;

  function automatic logic [MASK_ADDR_W-1:0] mask_address(input logic copy,
                                                          input logic [MASK_ADDR_W-1:0] index);
    return index + (copy ? MASK_ADDR_W'(MASK_WORDS) : '0);
  endfunction

  // ===========================================================================
  // Table requests
  // ===========================================================================
  // Full-strobe writes go straight to the write port. Reads and partial writes
  // need the read port, which the fold owns while a window is in its logic
  // step, so they wait for it. A partial write holds the port for the two
  // cycles of its read and merge, so that the next request sees the merged
  // word.
  logic                   tab_full;
  logic                   tab_empty;
  logic                   tab_go;
  logic                   tab_read;
  logic                   tab_merge;
  logic                   tab_direct;
  logic [MASK_ADDR_W-1:0] tab_addr;
  logic                   merge_busy;

  assign tab_full = &i_tab.wstrb;
  assign tab_empty = (i_tab.wstrb == '0);
  assign tab_addr = mask_address(i_tab.copy, i_tab.index[MASK_ADDR_W-1:0]);
  assign o_tab_ready = i_rst_n && !merge_busy
      && ((i_tab.write && (tab_full || tab_empty)) || !i_fold_busy);
  assign tab_go = i_tab_valid && o_tab_ready;
  assign tab_read = tab_go && !i_tab.write;
  assign tab_merge = tab_go && i_tab.write && !tab_full && !tab_empty;
  assign tab_direct = tab_go && i_tab.write && tab_full;

  // ===========================================================================
  // RAM ports
  // ===========================================================================
  // Every macro pin is driven from a flop, because a request address fans out
  // to every tile of both types.
  logic [            1:0]             rd_en_r;
  logic [MASK_ADDR_W-1:0]             rd_addr_r;
  logic                               rd_answer_r;
  logic                               rd_merge_r;
  logic                               rd_fold_r;
  logic                               rd_typ_r;
  logic [            1:0]             wr_en_r;
  logic [MASK_ADDR_W-1:0]             wr_addr_r;
  logic [     WORD_W-1:0]             wr_data_r;
  logic [            1:0][WORD_W-1:0] ram_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r     <= '0;
      rd_answer_r <= 1'b0;
      rd_merge_r  <= 1'b0;
      rd_fold_r   <= 1'b0;
    end else begin
      rd_answer_r <= tab_read;
      rd_merge_r  <= tab_merge;
      rd_fold_r   <= i_fold_read;
      for (int unsigned typ = 0; typ < 2; typ++) begin
        rd_en_r[typ] <= i_fold_read || ((tab_read || tab_merge) && (32'(i_tab.typ) == typ));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fold_read) begin
      rd_addr_r <= mask_address(i_fold_copy, i_fold_index);
    end else if (tab_read || tab_merge) begin
      rd_addr_r <= tab_addr;
      rd_typ_r  <= i_tab.typ;
    end
  end

  for (genvar typ = 0; typ < 2; typ++) begin : g_mask_type
    tol_ram_1r1w #(
        .DEPTH(MASK_DEPTH),
        .WIDTH(WORD_W)
    ) u_mask_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en_r[typ]),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(ram_word[typ]),
        .i_wr_en  (wr_en_r[typ]),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_data_r)
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic              data_answer_r;
  logic              data_merge_r;
  logic              data_fold_r;
  logic              data_typ_r;
  logic              answer_valid_r;
  logic [WORD_W-1:0] answer_data_r;
  logic [WORD_W-1:0] data_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_answer_r  <= 1'b0;
      data_merge_r   <= 1'b0;
      data_fold_r    <= 1'b0;
      answer_valid_r <= 1'b0;
    end else begin
      data_answer_r  <= rd_answer_r;
      data_merge_r   <= rd_merge_r;
      data_fold_r    <= rd_fold_r;
      answer_valid_r <= data_answer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_answer_r || rd_merge_r) begin
      data_typ_r <= rd_typ_r;
    end
    if (data_answer_r) begin
      answer_data_r <= data_word;
    end
  end

  assign data_word    = ram_word[data_typ_r];
  assign o_tab_rvalid = answer_valid_r;
  assign o_tab_rdata  = answer_data_r;
  assign o_fold_valid = data_fold_r;
  assign o_fold_word  = ram_word;

  // ===========================================================================
  // Writes
  // ===========================================================================
  logic [            1:0] merge_typ_r;
  logic [MASK_ADDR_W-1:0] merge_addr_r;
  logic [     WORD_W-1:0] merge_data_r;
  logic [     WORD_W-1:0] merge_keep_r;
  logic [     WORD_W-1:0] strobe_bits;

  assign merge_busy = rd_merge_r || data_merge_r;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      strobe_bits[8*lane+:8] = {8{i_tab.wstrb[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (tab_merge) begin
      merge_typ_r[0] <= !i_tab.typ;
      merge_typ_r[1] <= i_tab.typ;
      merge_addr_r   <= tab_addr;
      merge_data_r   <= i_tab.wdata & strobe_bits;
      merge_keep_r   <= ~strobe_bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else if (data_merge_r) begin
      wr_en_r <= merge_typ_r;
    end else begin
      wr_en_r[0] <= tab_direct && !i_tab.typ;
      wr_en_r[1] <= tab_direct && i_tab.typ;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_merge_r) begin
      wr_addr_r <= merge_addr_r;
      wr_data_r <= (data_word & merge_keep_r) | merge_data_r;
    end else if (tab_direct) begin
      wr_addr_r <= tab_addr;
      wr_data_r <= i_tab.wdata;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_read_owner;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {rd_answer_r, rd_merge_r, rd_fold_r}
    );
  endproperty
  property p_fold_in_logic;
    @(posedge i_clk) disable iff (!i_rst_n) i_fold_read |-> i_fold_busy;
  endproperty
  property p_fold_port_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_fold_read |-> !(tab_read || tab_merge);
  endproperty
  property p_merge_alone;
    @(posedge i_clk) disable iff (!i_rst_n) merge_busy |-> !tab_go;
  endproperty
  property p_write_one_type;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        wr_en_r
    );
  endproperty
  property p_answer_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) tab_read |=> ##1 data_answer_r ##1 o_tab_rvalid;
  endproperty
  property p_merge_written;
    @(posedge i_clk) disable iff (!i_rst_n) tab_merge |=> ##1 data_merge_r ##1 (wr_en_r != '0);
  endproperty
  a_read_owner :
  assert property (p_read_owner);
  a_fold_in_logic :
  assert property (p_fold_in_logic);
  a_fold_port_free :
  assert property (p_fold_port_free);
  a_merge_alone :
  assert property (p_merge_alone);
  a_write_one_type :
  assert property (p_write_one_type);
  a_answer_in_order :
  assert property (p_answer_in_order);
  a_merge_written :
  assert property (p_merge_written);
`endif

endmodule
