// =============================================================================
// tb_lib_fifo.sv : eu_fifo, eu_fifo_head and eu_skid against a queue model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// One handshake buffer under random traffic
// -----------------------------------------------------------------------------
module tb_lib_fifo_case #(
    parameter int          DEPTH  = 4,
    parameter int          WIDTH  = 16,
    parameter bit          SKID   = 1'b0,
    parameter bit          HEAD   = 1'b0,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int CAPACITY = SKID ? 2 : DEPTH;
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;
  logic        [CNT_W-1:0] count;
  logic                    next_valid;
  logic        [WIDTH-1:0] next_data;

  logic        [WIDTH-1:0] model     [$];
  int unsigned             rng;
  int                      in_pct;
  int                      out_pct;
  int                      pops;

  if (SKID) begin : g_skid
    eu_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count      = '0;
    assign next_valid = 1'b0;
    assign next_data  = '0;
  end else if (HEAD) begin : g_head
    eu_fifo_head #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_ready  (in_ready),
        .in_data   (in_data),
        .out_valid (out_valid),
        .out_ready (out_ready),
        .out_data  (out_data),
        .count     (count),
        .next_valid(next_valid),
        .next_data (next_data)
    );
  end else begin : g_fifo
    eu_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
    assign next_valid = 1'b0;
    assign next_data  = '0;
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
      $display("FAIL depth %0d width %0d skid %0d head %0d t=%0t: %s", DEPTH, WIDTH, SKID, HEAD,
               $time, what);
    end
  endtask

  initial begin
    rng       = SEED;
    passed    = 0;
    failed    = 0;
    finished  = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    pops      = 0;
    @(posedge rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Traffic mix: random phases, then both sides always on
      if (cycle < CYCLES / 2) begin
        in_pct  = (cycle / 250) % 2 != 0 ? 80 : 30;
        out_pct = (cycle / 170) % 2 != 0 ? 25 : 90;
      end else begin
        in_pct  = 100;
        out_pct = 100;
      end

      // Source holds valid and data until accepted
      if (!in_valid || in_ready) begin
        in_valid = (next_rand() % 100) < in_pct;
        for (int b = 0; b < WIDTH; b += 24) begin
          in_data = (in_data << 24) | WIDTH'(next_rand());
        end
      end
      out_ready = (next_rand() % 100) < out_pct;
      #1;

      check(out_valid == (model.size() > 0), "out_valid against model occupancy");
      if (SKID) begin
        check(in_ready == (model.size() < CAPACITY), "in_ready against skid occupancy");
      end else begin
        check(int'(count) == model.size(), "count against model");
        check(in_ready == (model.size() < CAPACITY || out_ready), "in_ready rule");
      end
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], $sformatf("out_data %h expected %h", out_data, model[0]));
      end

      // Transfers at the coming edge
      if (out_valid && out_ready && model.size() > 0) begin
        void'(model.pop_front());
        if (cycle >= CYCLES / 2 + 2 * CAPACITY) begin
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      // The next head of the registered form is the model head after the edge
      if (HEAD) begin
        check(next_valid == (model.size() > 0), "next_valid against model occupancy");
        if (next_valid && model.size() > 0) begin
          check(next_data == model[0], $sformatf("next_data %h expected %h", next_data, model[0]));
        end
      end
    end

    // Steady traffic must move one word a cycle
    check(pops == CYCLES - CYCLES / 2 - 2 * CAPACITY, $sformatf("throughput %0d pops", pops));
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_fifo;

  localparam int CASES = 12;
  localparam int WATCHDOG_PS = 200_000;

  logic             clk;
  logic             rst_n;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_fifo_case #(
      .DEPTH(1),
      .SEED (11)
  ) u_fifo_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_fifo_case #(
      .DEPTH(2),
      .SEED (22)
  ) u_fifo_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_fifo_case #(
      .DEPTH(3),
      .SEED (33)
  ) u_fifo_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_fifo_case #(
      .DEPTH(8),
      .SEED (44)
  ) u_fifo_8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_fifo_case #(
      .DEPTH(13),
      .SEED (55)
  ) u_fifo_13 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );

  // RAM-backed forms, over 4,096 bits
  tb_lib_fifo_case #(
      .DEPTH(8),
      .WIDTH(529),
      .SEED (77)
  ) u_fifo_8x529 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[6]),
      .passed  (passed[6]),
      .failed  (failed[6])
  );
  tb_lib_fifo_case #(
      .DEPTH(256),
      .WIDTH(19),
      .SEED (88)
  ) u_fifo_256x19 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[7]),
      .passed  (passed[7]),
      .failed  (failed[7])
  );
  tb_lib_fifo_case #(
      .DEPTH(13),
      .WIDTH(400),
      .SEED (99)
  ) u_fifo_13x400 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[8]),
      .passed  (passed[8]),
      .failed  (failed[8])
  );

  tb_lib_fifo_case #(
      .DEPTH(2),
      .SKID (1'b1),
      .SEED (66)
  ) u_skid (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
  );

  // Registered head forms
  tb_lib_fifo_case #(
      .DEPTH(1),
      .HEAD (1'b1),
      .SEED (111)
  ) u_head_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[9]),
      .passed  (passed[9]),
      .failed  (failed[9])
  );
  tb_lib_fifo_case #(
      .DEPTH(4),
      .WIDTH(150),
      .HEAD (1'b1),
      .SEED (122)
  ) u_head_4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[10]),
      .passed  (passed[10]),
      .failed  (failed[10])
  );
  tb_lib_fifo_case #(
      .DEPTH(32),
      .WIDTH(9),
      .HEAD (1'b1),
      .SEED (133)
  ) u_head_32 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[11]),
      .passed  (passed[11]),
      .failed  (failed[11])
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
    `EU_UNIT_SUMMARY("tb_lib_fifo", total_passed, total_failed)
  end

endmodule
