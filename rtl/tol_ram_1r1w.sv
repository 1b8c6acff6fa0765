// =============================================================================
// tol_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module tol_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Arrays above FLOP_BITS_MAX use the platform's register-file macros. The
  // macro of least total footprint is taken, each tile counted with the 2 um
  // placement halo of the layout, then the one of fewest tiles. A choice by
  // tile count first left shallow arrays (tol_cnp results, tol_graph column
  // map) on under half of their macro bits. The halo keeps a much larger
  // number of small tiles from winning by a fraction of a square micrometre.
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;

  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_KINDS = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      MACRO_128X64: return 128;
      MACRO_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      MACRO_128X64: return 64;
      MACRO_64X64:  return 64;
      default:      return 46;
    endcase
  endfunction

  // LEF outline grown by the halo, in thousandths of a square micrometre
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      MACRO_128X64: return 464736;
      MACRO_64X64:  return 395520;
      default:      return 209664;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    int unsigned rows;
    int unsigned columns;
    rows    = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return rows * columns;
  endfunction

  function automatic bit better_macro(int unsigned kind, int unsigned best);
    logic [63:0] kind_area;
    logic [63:0] best_area;
    kind_area = 64'(tiles(kind)) * 64'(macro_area(kind));
    best_area = 64'(tiles(best)) * 64'(macro_area(best));
    if (kind_area != best_area) begin
      return kind_area < best_area;
    end
    return tiles(kind) < tiles(best);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (better_macro(kind, best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================
  if (!USE_MACRO) begin : g_flops

    // Contents are never reset.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // read before write on the same address
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILE_ADDR_W = ROW_W + MACRO_ADDR_W;
    localparam int unsigned TILE_DATA_W = COLUMNS * MACRO_WIDTH;

    logic [TILE_ADDR_W-1:0] rd_addr;
    logic [TILE_ADDR_W-1:0] wr_addr;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [TILE_DATA_W-1:0] wr_data;
    logic [TILE_DATA_W-1:0] row_data   [ROWS];
    logic [TILE_DATA_W-1:0] tile_data;
    logic                   rd_valid_r;
    logic [      WIDTH-1:0] rd_data;
    logic [      WIDTH-1:0] hold_r;

    // -------------------------------------------------------------------------
    // Tile addresses
    // -------------------------------------------------------------------------
    assign rd_addr = TILE_ADDR_W'(i_rd_addr);
    assign wr_addr = TILE_ADDR_W'(i_wr_addr);
    assign rd_row  = (ROWS > 1) ? rd_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wr_row  = (ROWS > 1) ? wr_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wr_data = TILE_DATA_W'(i_wr_data);

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic rd_en;
      logic wr_en;

      assign rd_en = i_rd_en && (rd_row == ROW_W'(row));
      assign wr_en = i_wr_en && (wr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column

        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_en),
              .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_en),
              .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_en),
              .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end

      end

    end

    // -------------------------------------------------------------------------
    // Read data
    // -------------------------------------------------------------------------
    // The macros register the read address and return the word after the
    // edge, old contents on a same-address write, so the row select is
    // registered alongside. Their output is undefined after a cycle without
    // a read, so the last word read is held in hold_r. rd_valid_r has no
    // reset because the output is undefined until the first read anyway.
    always_ff @(posedge i_clk) begin
      rd_valid_r <= i_rd_en;
    end

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign tile_data = row_data[rd_row_r];
    end else begin : g_one_row
      assign tile_data = row_data[0];
    end

    assign rd_data = WIDTH'(tile_data);

    always_ff @(posedge i_clk) begin
      if (rd_valid_r) begin
        hold_r <= rd_data;
      end
    end

    assign o_rd_data = rd_valid_r ? rd_data : hold_r;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The enables come from flops that hold random values until the first
  // clock edge of reset, so the range checks start one edge later.
  logic checks_armed;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) begin
    checks_armed <= 1'b1;
  end

  property p_rd_addr_range;
    @(posedge i_clk) (checks_armed && i_rd_en) |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  property p_wr_addr_range;
    @(posedge i_clk) (checks_armed && i_wr_en) |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_rd_addr_range :
  assert property (p_rd_addr_range);
  a_wr_addr_range :
  assert property (p_wr_addr_range);
`endif

endmodule
