// =============================================================================
// tb_lib_ram.sv : RAM wrappers against an associative-array model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// One RAM shape under random accesses
// -----------------------------------------------------------------------------
module tb_lib_ram_case #(
    parameter int          DEPTH  = 64,
    parameter int          WIDTH  = 32,
    parameter bit          DUAL   = 1'b0,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 3000
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int ADDR_W = $clog2(DEPTH);

`ifdef EU_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  logic        [ADDR_W-1:0] waddr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model        [int];
  logic        [ WIDTH-1:0] expect_rdata;
  logic                     expect_known;
  int unsigned              rng;
  int                       reads;

  if (DUAL) begin : g_dual
    eu_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_single
    eu_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 16) begin
      word = (word << 16) | WIDTH'(next_rand() & 32'hFFFF);
    end
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL DEPTH %0d WIDTH %0d DUAL %0d t=%0t: %s", DEPTH, WIDTH, DUAL, $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Macro tiling, present only when the wrapper maps to macros
  // ---------------------------------------------------------------------------
  if (MACROS && DEPTH * WIDTH > 4096) begin : g_tiles
    int tile_depth;
    int tile_width;
    int rows;
    int cols;

    if (DUAL) begin : g_dual_tiles
      initial begin
        tile_depth = g_dual.u_dut.g_macro.u_macro.TILE_DEPTH;
        tile_width = g_dual.u_dut.g_macro.u_macro.TILE_WIDTH;
        rows       = g_dual.u_dut.g_macro.u_macro.ROWS;
        cols       = g_dual.u_dut.g_macro.u_macro.COLS;
      end
    end else begin : g_single_tiles
      initial begin
        tile_depth = g_single.u_dut.g_macro.u_macro.TILE_DEPTH;
        tile_width = g_single.u_dut.g_macro.u_macro.TILE_WIDTH;
        rows       = g_single.u_dut.g_macro.u_macro.ROWS;
        cols       = g_single.u_dut.g_macro.u_macro.COLS;
      end
    end

    initial begin
      #2;
      $display("%0d x %0d %s: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH, DUAL ? "1r1w" : "1rw",
               rows, cols, tile_depth, tile_width);
      check(rows * tile_depth >= DEPTH && (rows - 1) * tile_depth < DEPTH, "tile rows");
      check(cols * tile_width >= WIDTH && (cols - 1) * tile_width < WIDTH, "tile columns");
    end
  end

  initial begin
    rng          = SEED;
    passed       = 0;
    failed       = 0;
    finished     = 1'b0;
    reads        = 0;
    en           = 1'b0;
    we           = 1'b0;
    re           = 1'b0;
    addr         = '0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    expect_rdata = '0;
    expect_known = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Fill every word first, then mix reads and writes
      if (cycle < DEPTH) begin
        en    = 1'b1;
        we    = 1'b1;
        re    = 1'b0;
        addr  = ADDR_W'(cycle);
        waddr = ADDR_W'(cycle);
      end else begin
        en    = (next_rand() % 100) < 75;
        we    = (next_rand() % 100) < 45;
        re    = (next_rand() % 100) < 60;
        addr  = ADDR_W'(next_rand() % DEPTH);
        raddr = ADDR_W'(next_rand() % DEPTH);
        waddr = ADDR_W'(next_rand() % DEPTH);
        if (DUAL && re && we && raddr == waddr) begin
          waddr = ADDR_W'((int'(raddr) + 1) % DEPTH);
        end
      end
      wdata = random_word();
      #1;

      // Result of the previous cycle, a held word when it did not read
      if (expect_known) begin
        check(rdata == expect_rdata, $sformatf("rdata %h expected %h", rdata, expect_rdata));
      end

      // Model the coming edge
      if (DUAL) begin
        if (re) begin
          expect_rdata = model[int'(raddr)];
          expect_known = 1'b1;
          reads++;
        end
        if (we) begin
          model[int'(waddr)] = wdata;
        end
      end else if (en) begin
        if (we) begin
          model[int'(addr)] = wdata;
        end else begin
          expect_rdata = model[int'(addr)];
          expect_known = 1'b1;
          reads++;
        end
      end
    end

    check(reads > CYCLES / 4, $sformatf("only %0d reads", reads));
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_ram;

  localparam int CASES = 9;
  localparam int WATCHDOG_PS = 200_000;

  logic             clk;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_ram_case #(
      .DEPTH(64),
      .WIDTH(32),
      .SEED (1)
  ) u_1rw_64x32 (
      .clk     (clk),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_ram_case #(
      .DEPTH(73),
      .WIDTH(512),
      .SEED (2)
  ) u_1rw_73x512 (
      .clk     (clk),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_ram_case #(
      .DEPTH(300),
      .WIDTH(21),
      .SEED (3)
  ) u_1rw_300x21 (
      .clk     (clk),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_ram_case #(
      .DEPTH(1000),
      .WIDTH(40),
      .SEED (4)
  ) u_1rw_1000x40 (
      .clk     (clk),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_ram_case #(
      .DEPTH(256),
      .WIDTH(256),
      .SEED (5)
  ) u_1rw_256x256 (
      .clk     (clk),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );
  tb_lib_ram_case #(
      .DEPTH(64),
      .WIDTH(32),
      .DUAL (1'b1),
      .SEED (6)
  ) u_1r1w_64x32 (
      .clk     (clk),
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
  );
  tb_lib_ram_case #(
      .DEPTH(200),
      .WIDTH(100),
      .DUAL (1'b1),
      .SEED (7)
  ) u_1r1w_200x100 (
      .clk     (clk),
      .finished(finished[6]),
      .passed  (passed[6]),
      .failed  (failed[6])
  );
  tb_lib_ram_case #(
      .DEPTH(96),
      .WIDTH(46),
      .DUAL (1'b1),
      .SEED (8)
  ) u_1r1w_96x46 (
      .clk     (clk),
      .finished(finished[7]),
      .passed  (passed[7]),
      .failed  (failed[7])
  );
  tb_lib_ram_case #(
      .DEPTH(64),
      .WIDTH(65),
      .DUAL (1'b1),
      .SEED (9)
  ) u_1r1w_64x65 (
      .clk     (clk),
      .finished(finished[8]),
      .passed  (passed[8]),
      .failed  (failed[8])
  );

  `EU_UNIT_CLOCK(clk)

  initial begin
    fork
      wait (&finished);
      #(WATCHDOG_PS);
    join_any
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < CASES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    if (!(&finished)) begin
      $display("watchdog expired");
      total_failed++;
    end
    `EU_UNIT_SUMMARY("tb_lib_ram", total_passed, total_failed)
  end

endmodule
