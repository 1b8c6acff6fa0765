// =============================================================================
// tb_ram.sv : RAM wrapper testbench against a flop reference
// =============================================================================

module tb_ram;

  // ===========================================================================
  // Clock and wrapper shapes
  // ===========================================================================
  // Each checker drives one wrapper and a flop reference of the same shape
  // with the same random accesses, and compares the read data every cycle.
  localparam int CYCLES = 20000;

  logic clk;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // one-read one-write: flops, 64x64 columns, 128x64 rows, 32x46 columns,
  // small 32x46 tiles
  tb_ram_1r1w_check #(
      .DEPTH (8),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_1r1w_flops (
      .i_clk(clk)
  );
  tb_ram_1r1w_check #(
      .DEPTH (64),
      .WIDTH (101),
      .CYCLES(CYCLES)
  ) u_1r1w_columns (
      .i_clk(clk)
  );
  tb_ram_1r1w_check #(
      .DEPTH (300),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_1r1w_rows (
      .i_clk(clk)
  );
  tb_ram_1r1w_check #(
      .DEPTH (16),
      .WIDTH (300),
      .CYCLES(CYCLES)
  ) u_1r1w_wide (
      .i_clk(clk)
  );
  tb_ram_1r1w_check #(
      .DEPTH (32),
      .WIDTH (138),
      .CYCLES(CYCLES)
  ) u_1r1w_small_tiles (
      .i_clk(clk)
  );

  // one-port: flops, 256x256 tiles, 256x32 rows, 64x256, 128x64
  tb_ram_1p_check #(
      .DEPTH (16),
      .WIDTH (32),
      .CYCLES(CYCLES)
  ) u_1p_flops (
      .i_clk(clk)
  );
  tb_ram_1p_check #(
      .DEPTH (600),
      .WIDTH (520),
      .CYCLES(CYCLES)
  ) u_1p_tiles (
      .i_clk(clk)
  );
  tb_ram_1p_check #(
      .DEPTH (300),
      .WIDTH (20),
      .CYCLES(CYCLES)
  ) u_1p_rows (
      .i_clk(clk)
  );
  tb_ram_1p_check #(
      .DEPTH (64),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_1p_wide (
      .i_clk(clk)
  );
  tb_ram_1p_check #(
      .DEPTH (128),
      .WIDTH (60),
      .CYCLES(CYCLES)
  ) u_1p_narrow (
      .i_clk(clk)
  );

  initial begin
    cycle = 0;
    while (cycle < 2 * CYCLES + 1200) begin
      @(posedge clk);
      cycle++;
    end
    $display("RESULT done");
    $finish;
  end

endmodule

// =============================================================================
// One-read one-write checker
// =============================================================================
module tb_ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 1000
) (
    input logic i_clk
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] ref_mem    [DEPTH];
  logic [ WIDTH-1:0] ref_data;
  logic              checking;
  int                errors;
  int                reads;
  int                collisions;
  int                holds;

  tol_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // reference: registered read, old word on a same-address write, held
  always_ff @(posedge i_clk) begin
    if (wr_en) begin
      ref_mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      ref_data <= ref_mem[rd_addr];
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // stimulus: fill every address, then random reads and writes
  initial begin
    rd_en    = 1'b0;
    wr_en    = 1'b0;
    rd_addr  = '0;
    wr_addr  = '0;
    wr_data  = '0;
    checking = 1'b0;
    // out of range at the first edge, as from flops not yet reset
    if ($test$plusargs("early_range") && (1 << ADDR_W) > DEPTH) begin
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(DEPTH);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(DEPTH);
    end
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      rd_en   = 1'b0;
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(address);
      wr_data = random_word();
    end
    @(negedge i_clk);
    wr_en   = 1'b0;
    rd_en   = 1'b1;
    rd_addr = '0;
    // out of range later, which the wrapper must flag
    if ($test$plusargs("late_range") && (1 << ADDR_W) > DEPTH) begin
      rd_addr = ADDR_W'(DEPTH);
    end
    @(negedge i_clk);
    checking = 1'b1;
    for (int step = 0; step < CYCLES; step++) begin
      rd_en   = ($urandom_range(0, 2) != 0);
      wr_en   = ($urandom_range(0, 1) != 0);
      rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_addr = ($urandom_range(0, 3) == 0) ? rd_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      @(negedge i_clk);
    end
    checking = 1'b0;
    $display("RESULT 1r1w %0dx%0d errors=%0d reads=%0d collisions=%0d holds=%0d", DEPTH, WIDTH,
             errors, reads, collisions, holds);
  end

  // compare, count reads, same-address collisions and held cycles
  initial begin
    errors     = 0;
    reads      = 0;
    collisions = 0;
    holds      = 0;
  end

  always @(posedge i_clk) begin
    if (checking) begin
      if (rd_data !== ref_data) begin
        if (errors < 5) begin
          $display("ERROR 1r1w %0dx%0d read data %h, expected %h", DEPTH, WIDTH, rd_data, ref_data);
        end
        errors <= errors + 1;
      end
      if (rd_en) begin
        reads <= reads + 1;
      end else begin
        holds <= holds + 1;
      end
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        collisions <= collisions + 1;
      end
    end
  end

endmodule

// =============================================================================
// One-port checker
// =============================================================================
module tb_ram_1p_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 1000
) (
    input logic i_clk
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] ref_mem  [DEPTH];
  logic [ WIDTH-1:0] ref_data;
  logic              checking;
  int                errors;
  int                reads;
  int                writes;
  int                holds;

  tol_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_en     (enable),
      .i_we     (write),
      .i_addr   (addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  // reference: registered read, held over writes and idle cycles
  always_ff @(posedge i_clk) begin
    if (enable && write) begin
      ref_mem[addr] <= wr_data;
    end
    if (enable && !write) begin
      ref_data <= ref_mem[addr];
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    enable   = 1'b0;
    write    = 1'b0;
    addr     = '0;
    wr_data  = '0;
    checking = 1'b0;
    if ($test$plusargs("early_range") && (1 << ADDR_W) > DEPTH) begin
      enable = 1'b1;
      addr   = ADDR_W'(DEPTH);
    end
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      enable  = 1'b1;
      write   = 1'b1;
      addr    = ADDR_W'(address);
      wr_data = random_word();
    end
    @(negedge i_clk);
    write = 1'b0;
    if ($test$plusargs("late_range") && (1 << ADDR_W) > DEPTH) begin
      addr = ADDR_W'(DEPTH);
    end
    @(negedge i_clk);
    checking = 1'b1;
    for (int step = 0; step < CYCLES; step++) begin
      enable  = ($urandom_range(0, 4) != 0);
      write   = ($urandom_range(0, 2) == 0);
      addr    = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      @(negedge i_clk);
    end
    checking = 1'b0;
    $display("RESULT 1p %0dx%0d errors=%0d reads=%0d writes=%0d holds=%0d", DEPTH, WIDTH, errors,
             reads, writes, holds);
  end

  initial begin
    errors = 0;
    reads  = 0;
    writes = 0;
    holds  = 0;
  end

  always @(posedge i_clk) begin
    if (checking) begin
      if (rd_data !== ref_data) begin
        if (errors < 5) begin
          $display("ERROR 1p %0dx%0d read data %h, expected %h", DEPTH, WIDTH, rd_data, ref_data);
        end
        errors <= errors + 1;
      end
      if (enable && !write) begin
        reads <= reads + 1;
      end else begin
        holds <= holds + 1;
      end
      if (enable && write) begin
        writes <= writes + 1;
      end
    end
  end

endmodule
