// =============================================================================
// tb_lib_rotator.sv : eu_rotator against modulo indexing
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// One rotator shape, new word every cycle
// -----------------------------------------------------------------------------
module tb_lib_rotator_case #(
    parameter int          WIDTH  = 256,
    parameter int          PIPE   = 1,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 600
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int SHIFT_W = $clog2(WIDTH);

  logic        [  WIDTH-1:0] in;
  logic        [SHIFT_W-1:0] shift;
  logic        [  WIDTH-1:0] out;
  logic        [  WIDTH-1:0] expected;
  logic        [  WIDTH-1:0] history  [$];
  int unsigned               rng;

  eu_rotator #(
      .WIDTH(WIDTH),
      .PIPE (PIPE)
  ) u_dut (
      .clk  (clk),
      .in   (in),
      .shift(shift),
      .out  (out)
  );

  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL WIDTH %0d PIPE %0d t=%0t: %s", WIDTH, PIPE, $time, what);
    end
  endtask

  initial begin
    rng      = SEED;
    passed   = 0;
    failed   = 0;
    finished = 1'b0;
    in       = '0;
    shift    = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int j = 0; j < WIDTH; j++) begin
        in[j] = next_rand() % 2 == 1;
      end
      // Single-bit words make a wrong index easy to see
      if (cycle % 7 == 3) begin
        in = '0;
        in[next_rand()%WIDTH] = 1'b1;
      end
      shift = SHIFT_W'(next_rand());
      if (cycle < 4) begin
        shift = SHIFT_W'(cycle == 0 ? 0 : WIDTH - cycle);
      end

      for (int j = 0; j < WIDTH; j++) begin
        expected[j] = in[(j+int'(shift))%WIDTH];
      end
      history.push_back(expected);
      #1;

      if (cycle >= PIPE) begin
        check(out == history[0], $sformatf("out %h expected %h", out, history[0]));
        void'(history.pop_front());
      end
    end
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_rotator;

  localparam int CASES = 7;
  localparam int WATCHDOG_PS = 100_000;

  logic             clk;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_rotator_case #(
      .WIDTH(256),
      .PIPE (0),
      .SEED (1)
  ) u_256_p0 (
      .clk     (clk),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_rotator_case #(
      .WIDTH(256),
      .PIPE (1),
      .SEED (2)
  ) u_256_p1 (
      .clk     (clk),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_rotator_case #(
      .WIDTH(256),
      .PIPE (2),
      .SEED (3)
  ) u_256_p2 (
      .clk     (clk),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_rotator_case #(
      .WIDTH(256),
      .PIPE (8),
      .SEED (4)
  ) u_256_p8 (
      .clk     (clk),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_rotator_case #(
      .WIDTH(7),
      .PIPE (1),
      .SEED (5)
  ) u_7_p1 (
      .clk     (clk),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );
  tb_lib_rotator_case #(
      .WIDTH(12),
      .PIPE (3),
      .SEED (6)
  ) u_12_p3 (
      .clk     (clk),
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
  );
  tb_lib_rotator_case #(
      .WIDTH(2),
      .PIPE (1),
      .SEED (7)
  ) u_2_p1 (
      .clk     (clk),
      .finished(finished[6]),
      .passed  (passed[6]),
      .failed  (failed[6])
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
    `EU_UNIT_SUMMARY("tb_lib_rotator", total_passed, total_failed)
  end

endmodule
