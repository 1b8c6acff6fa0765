// =============================================================================
// tol_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module tol_ram_1p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Arrays above FLOP_BITS_MAX use the platform's one-port macros. The macro
  // that needs the fewest tiles is taken, then the least total area.
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;

  localparam int unsigned MACRO_256X256 = 0;
  localparam int unsigned MACRO_64X256 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_256X32 = 3;
  localparam int unsigned MACRO_KINDS = 4;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_128X64:  return 128;
      default:       return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_128X64:  return 64;
      default:       return 32;
    endcase
  endfunction

  // Liberty area in thousandths of a square micrometre
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      MACRO_256X256: return 2751883;
      MACRO_64X256:  return 1517411;
      MACRO_128X64:  return 343985;
      default:       return 343985;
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
    if (tiles(kind) != tiles(best)) begin
      return tiles(kind) < tiles(best);
    end
    return 64'(tiles(kind)) * 64'(macro_area(kind)) < 64'(tiles(best)) * 64'(macro_area(best));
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

    // One access per cycle, read or write. A read returns its data the next
    // cycle and the output holds until the next read. Contents are never
    // reset.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_data_r <= mem_r[i_addr];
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

    logic                   rd_en;
    logic [TILE_ADDR_W-1:0] addr;
    logic [      ROW_W-1:0] row_sel;
    logic [TILE_DATA_W-1:0] wr_data;
    logic [TILE_DATA_W-1:0] row_data   [ROWS];
    logic [TILE_DATA_W-1:0] tile_data;
    logic                   rd_valid_r;
    logic [      WIDTH-1:0] rd_data;
    logic [      WIDTH-1:0] hold_r;

    // -------------------------------------------------------------------------
    // Tile addresses
    // -------------------------------------------------------------------------
    assign rd_en   = i_en && !i_we;
    assign addr    = TILE_ADDR_W'(i_addr);
    assign row_sel = (ROWS > 1) ? addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wr_data = TILE_DATA_W'(i_wr_data);

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic enable;

      assign enable = i_en && (row_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column

        if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end

      end

    end

    // -------------------------------------------------------------------------
    // Read data
    // -------------------------------------------------------------------------
    // The macros register the address and return the word after the edge,
    // so the row select is registered alongside. Their output is undefined
    // after a write or an idle cycle, so the last word read is held in
    // hold_r. rd_valid_r has no reset because the output is undefined until
    // the first read anyway.
    always_ff @(posedge i_clk) begin
      rd_valid_r <= rd_en;
    end

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (rd_en) begin
          rd_row_r <= row_sel;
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

  property p_addr_range;
    @(posedge i_clk) (checks_armed && i_en) |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_range :
  assert property (p_addr_range);
`endif

endmodule
