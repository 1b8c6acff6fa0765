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
  // The address mux of every bank holds the first stage register.
  logic [NBANK-1:0]                rd_en1_r;
  logic [NBANK-1:0][   ADDR_W-1:0] rd_addr1;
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

  for (genvar b = 0; b < NBANK; b++) begin : g_read
    tol_msgmem_read_mux #(
        .NLANE (NLANE),
        .LANE_W(LANE_W)
    ) u_read (
        .i_clk (i_clk),
        .i_lane(i_rd_bank_lane[b]),
        .i_addr(i_rd_addr),
        .o_addr(rd_addr1[b])
    );
  end

  always_ff @(posedge i_clk) begin
    rd_addr2_r   <= rd_addr1;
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
  logic [NLANE-1:0][ NBANK-1:0] lane_hit;
  logic [NBANK-1:0][ NLANE-1:0] wr_select;
  logic [NLANE-1:0][ADDR_W-1:0] wr_lane_addr;

  // bank decode, once per lane
  always_comb begin
    for (int unsigned l = 0; l < NLANE; l++) begin
      for (int unsigned b = 0; b < NBANK; b++) begin
        lane_hit[l][b] = i_wr_valid[l] && (32'(i_wr_addr[l].bank) == b);
      end
      wr_lane_addr[l] = i_wr_addr[l].addr;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned l = 0; l < NLANE; l++) begin
        wr_select[b][l] = lane_hit[l][b];
      end
    end
  end

  logic                [NBANK-1:0]             wr_en;
  logic                [NBANK-1:0][ADDR_W-1:0] wr_addr;
  tol_pkg::post_word_t [NBANK-1:0]             wr_word;

  for (genvar b = 0; b < NBANK; b++) begin : g_write
    tol_msgmem_write_mux #(
        .NLANE(NLANE)
    ) u_write (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_select(wr_select[b]),
        .i_addr  (wr_lane_addr),
        .i_word  (i_wr_word),
        .o_valid (wr_en[b]),
        .o_addr  (wr_addr[b]),
        .o_word  (wr_word[b])
    );
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  // The enables are gated with the reset because the first clock edge of the
  // reset still sees the power-up state of the enable registers.
  tol_pkg::post_word_t [NBANK-1:0] bank_data;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    tol_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en2_r[b] && i_rst_n),
        .i_rd_addr(RAM_ADDR_W'(rd_addr2_r[b])),
        .o_rd_data(bank_data[b]),
        .i_wr_en  (wr_en[b] && i_rst_n),
        .i_wr_addr(RAM_ADDR_W'(wr_addr[b])),
        .i_wr_data(wr_word[b])
    );
  end

  // ===========================================================================
  // Return crossbar, two stages
  // ===========================================================================
  // The word mux of every lane holds the first stage register.
  tol_pkg::post_word_t [NLANE-1:0] word4;
  tol_pkg::post_word_t [NLANE-1:0] word5_r;

  for (genvar l = 0; l < NLANE; l++) begin : g_return
    tol_msgmem_return_mux #(
        .NBANK    (NBANK),
        .BANK_BITS(BANK_BITS)
    ) u_return (
        .i_clk (i_clk),
        .i_bank(lane_bank3_r[l]),
        .i_word(bank_data),
        .o_word(word4[l])
    );
  end

  always_ff @(posedge i_clk) begin
    word5_r <= word4;
  end

  assign o_rd_word = word5_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar b = 0; b < NBANK; b++) begin : g_check
    property p_read_addr;
      @(posedge i_clk) disable iff (!i_rst_n) rd_en2_r[b] |-> (32'(rd_addr2_r[b]) < DEPTH);
    endproperty
    property p_read_lane;
      @(posedge i_clk) disable iff (!i_rst_n) i_rd_bank_en[b] |-> (32'(i_rd_bank_lane[b]) < NLANE);
    endproperty
    property p_write_addr;
      @(posedge i_clk) disable iff (!i_rst_n) wr_en[b] |-> (32'(wr_addr[b]) < DEPTH);
    endproperty
    a_read_addr :
    assert property (p_read_addr);
    a_read_lane :
    assert property (p_read_lane);
    a_write_addr :
    assert property (p_write_addr);
  end

  // a valid write lane names an existing bank
  for (genvar l = 0; l < NLANE; l++) begin : g_lane_check
    property p_write_bank;
      @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[l] |-> (32'(i_wr_addr[l].bank) < NBANK);
    endproperty
    a_write_bank :
    assert property (p_write_bank);
  end
`endif

endmodule
