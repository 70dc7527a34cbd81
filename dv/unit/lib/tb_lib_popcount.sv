// =============================================================================
// tb_lib_popcount.sv : eu_popcount and eu_or_tree against $countones
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// One reduction shape, new word every cycle
// -----------------------------------------------------------------------------
module tb_lib_popcount_case #(
    parameter int          WIDTH  = 64,
    parameter int          PIPE   = 1,
    parameter bit          OR     = 1'b0,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 500
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int OUT_W = OR ? 1 : $clog2(WIDTH + 1);

  logic        [WIDTH-1:0] in;
  logic        [OUT_W-1:0] out;
  int                      history [$];
  int unsigned             rng;
  int                      density;

  if (OR) begin : g_or
    eu_or_tree #(
        .WIDTH(WIDTH),
        .PIPE (PIPE)
    ) u_dut (
        .clk(clk),
        .in (in),
        .out(out)
    );
  end else begin : g_count
    eu_popcount #(
        .WIDTH(WIDTH),
        .PIPE (PIPE)
    ) u_dut (
        .clk(clk),
        .in (in),
        .out(out)
    );
  end

  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL WIDTH %0d PIPE %0d OR %0d t=%0t: %s", WIDTH, PIPE, OR, $time, what);
    end
  endtask

  initial begin
    rng      = SEED;
    passed   = 0;
    failed   = 0;
    finished = 1'b0;
    in       = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Densities from empty to full, single bits for the OR tree
      case (cycle % 6)
        0: in = '0;
        1: in = '1;
        2: begin
          in = '0;
          in[next_rand()%WIDTH] = 1'b1;
        end
        default: begin
          density = int'(next_rand() % 101);
          for (int j = 0; j < WIDTH; j++) begin
            in[j] = (next_rand() % 100) < density;
          end
        end
      endcase
      history.push_back(OR ? int'(in != '0) : $countones(in));
      #1;

      if (cycle >= PIPE) begin
        check(int'(out) == history[0], $sformatf("out %0d expected %0d", out, history[0]));
        void'(history.pop_front());
      end
    end
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_popcount;

  localparam int CASES = 10;
  localparam int WATCHDOG_PS = 100_000;

  logic             clk;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_popcount_case #(
      .WIDTH(4096),
      .PIPE (4),
      .SEED (1)
  ) u_pc_4096_p4 (
      .clk     (clk),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_popcount_case #(
      .WIDTH(4096),
      .PIPE (12),
      .SEED (2)
  ) u_pc_4096_p12 (
      .clk     (clk),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_popcount_case #(
      .WIDTH(100),
      .PIPE (2),
      .SEED (3)
  ) u_pc_100_p2 (
      .clk     (clk),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_popcount_case #(
      .WIDTH(37),
      .PIPE (0),
      .SEED (4)
  ) u_pc_37_p0 (
      .clk     (clk),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_popcount_case #(
      .WIDTH(2),
      .PIPE (1),
      .SEED (5)
  ) u_pc_2_p1 (
      .clk     (clk),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );
  tb_lib_popcount_case #(
      .WIDTH(256),
      .PIPE (1),
      .SEED (6)
  ) u_pc_256_p1 (
      .clk     (clk),
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
  );
  tb_lib_popcount_case #(
      .WIDTH(4096),
      .PIPE(3),
      .OR(1'b1),
      .SEED(7)
  ) u_or_4096_p3 (
      .clk     (clk),
      .finished(finished[6]),
      .passed  (passed[6]),
      .failed  (failed[6])
  );
  tb_lib_popcount_case #(
      .WIDTH(5),
      .PIPE(0),
      .OR(1'b1),
      .SEED(8)
  ) u_or_5_p0 (
      .clk     (clk),
      .finished(finished[7]),
      .passed  (passed[7]),
      .failed  (failed[7])
  );
  tb_lib_popcount_case #(
      .WIDTH(64),
      .PIPE(6),
      .OR(1'b1),
      .SEED(9)
  ) u_or_64_p6 (
      .clk     (clk),
      .finished(finished[8]),
      .passed  (passed[8]),
      .failed  (failed[8])
  );
  tb_lib_popcount_case #(
      .WIDTH(2),
      .PIPE(1),
      .OR(1'b1),
      .SEED(10)
  ) u_or_2_p1 (
      .clk     (clk),
      .finished(finished[9]),
      .passed  (passed[9]),
      .failed  (failed[9])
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
    `EU_UNIT_SUMMARY("tb_lib_popcount", total_passed, total_failed)
  end

endmodule
