// =============================================================================
// tol_msgmem_bank.sv : posterior banks with read and write crossbars
// =============================================================================

module tol_msgmem_bank #(
    parameter int unsigned NLANE = tol_pkg::NLANE,
    parameter int unsigned NBANK = NLANE,
    parameter int unsigned DEPTH = 432,
    parameter int unsigned LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1,
    parameter int unsigned BANK_BITS = $clog2(NBANK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read, one cycle after the issue
    input logic [NBANK-1:0]                         i_rd_bank_en,
    input logic [NBANK-1:0][            LANE_W-1:0] i_rd_bank_lane,
    input logic [NLANE-1:0][tol_pkg::BANKADR_W-1:0] i_rd_addr,
    input logic [NLANE-1:0][         BANK_BITS-1:0] i_rd_lane_bank,

    // words, RD_LATENCY after the issue
    output tol_pkg::post_word_t [NLANE-1:0] o_rd_word,

    // write, one cycle before the bank
    input logic                       [NLANE-1:0] i_wr_valid,
    input tol_msgmem_pkg::bank_addr_t [NLANE-1:0] i_wr_addr,
    input tol_pkg::post_word_t        [NLANE-1:0] i_wr_word
);

  localparam int unsigned WORD_W = $bits(tol_pkg::post_word_t);
  localparam int unsigned ADDR_W = tol_pkg::BANKADR_W;
  localparam int unsigned RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ===========================================================================
  // Read crossbar, two stages
  // ===========================================================================
  logic [NBANK-1:0]                rd_en1_r;
  logic [NBANK-1:0][   ADDR_W-1:0] rd_addr1_r;
  logic [NBANK-1:0]                rd_en2_r;
  logic [NBANK-1:0][   ADDR_W-1:0] rd_addr2_r;
  logic [NLANE-1:0][BANK_BITS-1:0] lane_bank1_r;
  logic [NLANE-1:0][BANK_BITS-1:0] lane_bank2_r;
  logic [NLANE-1:0][BANK_BITS-1:0] lane_bank3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en1_r <= '0;
      rd_en2_r <= '0;
    end else begin
      rd_en1_r <= i_rd_bank_en;
      rd_en2_r <= rd_en1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      rd_addr1_r[b] <= i_rd_addr[i_rd_bank_lane[b]];
    end
    rd_addr2_r   <= rd_addr1_r;
    lane_bank1_r <= i_rd_lane_bank;
    lane_bank2_r <= lane_bank1_r;
    lane_bank3_r <= lane_bank2_r;
  end

  // ===========================================================================
  // Write crossbar, one stage
  // ===========================================================================
  // A replayed word must reach its bank by the end of the cycle after it
  // leaves tol_vnp, because a dependent layer may issue its first read one
  // cycle after the layer's last replay cycle.
  logic                [NBANK-1:0]             wr_en_r;
  logic                [NBANK-1:0][ADDR_W-1:0] wr_addr_r;
  tol_pkg::post_word_t [NBANK-1:0]             wr_word_r;
  logic                [NBANK-1:0][ NLANE-1:0] wr_select;

  always_comb begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned l = 0; l < NLANE; l++) begin
        wr_select[b][l] = i_wr_valid[l] && (32'(i_wr_addr[l].bank) == b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      for (int unsigned b = 0; b < NBANK; b++) begin
        wr_en_r[b] <= (wr_select[b] != '0);
      end
    end
  end

  logic [NBANK-1:0][ADDR_W-1:0] wr_addr;
  tol_pkg::post_word_t [NBANK-1:0] wr_word;

  always_comb begin
    wr_addr = '0;
    wr_word = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned l = 0; l < NLANE; l++) begin
        if (wr_select[b][l]) begin
          wr_addr[b] = wr_addr[b] | i_wr_addr[l].addr;
          wr_word[b] = wr_word[b] | i_wr_word[l];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= wr_addr;
    wr_word_r <= wr_word;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  // The enables are gated with the reset because the first clock edge of the
  // reset still sees the power-up state of the enable registers.
  logic [NBANK-1:0][WORD_W-1:0] bank_data;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    tol_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en2_r[b] && i_rst_n),
        .i_rd_addr(RAM_ADDR_W'(rd_addr2_r[b])),
        .o_rd_data(bank_data[b]),
        .i_wr_en  (wr_en_r[b] && i_rst_n),
        .i_wr_addr(RAM_ADDR_W'(wr_addr_r[b])),
        .i_wr_data(wr_word_r[b])
    );
  end

  // ===========================================================================
  // Return crossbar, two stages
  // ===========================================================================
  tol_pkg::post_word_t [NLANE-1:0] word4_r;
  tol_pkg::post_word_t [NLANE-1:0] word5_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      word4_r[l] <= bank_data[lane_bank3_r[l]];
    end
    word5_r <= word4_r;
  end

  assign o_rd_word = word5_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar b = 0; b < NBANK; b++) begin : g_check
    property p_one_write;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          wr_select[b]
      );
    endproperty
    property p_read_addr;
      @(posedge i_clk) disable iff (!i_rst_n) rd_en2_r[b] |-> (32'(rd_addr2_r[b]) < DEPTH);
    endproperty
    a_one_write :
    assert property (p_one_write);
    a_read_addr :
    assert property (p_read_addr);
  end
`endif

endmodule
