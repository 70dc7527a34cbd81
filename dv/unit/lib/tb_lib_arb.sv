// =============================================================================
// tb_lib_arb.sv : eu_rr_arb against a pointer model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// One arbiter width under random requests
// -----------------------------------------------------------------------------
module tb_lib_arb_case #(
    parameter int          N      = 4,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

  logic        [    N-1:0] req;
  logic                    take;
  logic        [    N-1:0] gnt;
  logic        [IDX_W-1:0] gnt_idx;
  logic                    any;

  int unsigned             rng;
  int                      ptr;
  int                      expect_idx;
  int                      density;

  eu_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .take   (take),
      .gnt    (gnt),
      .gnt_idx(gnt_idx),
      .any    (any)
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
      $display("FAIL N %0d t=%0t: %s", N, $time, what);
    end
  endtask

  initial begin
    rng      = SEED;
    passed   = 0;
    failed   = 0;
    finished = 1'b0;
    req      = '0;
    take     = 1'b0;
    ptr      = 0;
    @(posedge rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      density = ((cycle / 300) % 3 + 1) * 25;
      for (int i = 0; i < N; i++) begin
        req[i] = (next_rand() % 100) < density;
      end
      take = (next_rand() % 4) != 0;
      #1;

      // First requester at or after the pointer, cyclically
      expect_idx = -1;
      for (int k = 0; k < N; k++) begin
        if (expect_idx < 0 && req[(ptr+k)%N]) begin
          expect_idx = (ptr + k) % N;
        end
      end

      check(any == (expect_idx >= 0), "any");
      if (expect_idx >= 0) begin
        check(gnt == N'(1) << expect_idx, $sformatf("gnt %b expected index %0d", gnt, expect_idx));
        check(int'(gnt_idx) == expect_idx, $sformatf("gnt_idx %0d expected %0d", gnt_idx, expect_idx
              ));
      end else begin
        check(gnt == '0, "gnt with no request");
      end

      // The checker requires take only with a grant
      take = take && any;
      if (take) begin
        ptr = (expect_idx + 1) % N;
      end
    end
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_arb;

  localparam int CASES = 5;
  localparam int WATCHDOG_PS = 200_000;

  logic             clk;
  logic             rst_n;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_arb_case #(
      .N(1),
      .SEED(5)
  ) u_arb_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_arb_case #(
      .N(2),
      .SEED(6)
  ) u_arb_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_arb_case #(
      .N(3),
      .SEED(7)
  ) u_arb_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_arb_case #(
      .N(8),
      .SEED(8)
  ) u_arb_8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_arb_case #(
      .N(11),
      .SEED(9)
  ) u_arb_11 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );

  `EU_UNIT_CLOCK(clk)

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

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
    `EU_UNIT_SUMMARY("tb_lib_arb", total_passed, total_failed)
  end

endmodule
