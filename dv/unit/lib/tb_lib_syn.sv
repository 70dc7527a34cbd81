// =============================================================================
// tb_lib_syn.sv : syndrome contribution and accumulator against the code tables
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// Shared stimulus and reference helpers
// -----------------------------------------------------------------------------
package tb_lib_syn_ref_pkg;

  localparam int Z = eu_pkg::Z;
  localparam int ROWS = eu_pkg::BASE_ROWS;
  localparam int COLS = eu_pkg::BASE_COLS;
  localparam int BEATS = eu_pkg::CW_BEATS;
  localparam int BEAT_W = eu_pkg::BEAT_W;
  localparam int SLOTS = eu_code_pkg::BEAT_SLOTS;

  typedef logic [ROWS-1:0][Z-1:0] syndrome_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Direct per-edge loop over the beat tables
  function automatic syndrome_t beat_delta(input logic [eu_pkg::BEAT_IDX_W-1:0] beat,
                                           input beat_t data);
    syndrome_t delta;
    int        row;
    int        shift;
    int        half;
    delta = '0;
    for (int e = 0; e < SLOTS; e++) begin
      if (eu_code_pkg::BEAT_EDGE_VALID[beat][e]) begin
        row   = int'(eu_code_pkg::BEAT_EDGE_ROW[beat][e]);
        shift = int'(eu_code_pkg::BEAT_EDGE_SHIFT[beat][e]);
        half  = e / (SLOTS / 2);
        for (int j = 0; j < Z; j++) begin
          delta[row][j] ^= data[half*Z+(j+shift)%Z];
        end
      end
    end
    return delta;
  endfunction

  // H times the codeword, straight from the base matrix
  function automatic syndrome_t matrix_syndrome(input beat_t beats[BEATS]);
    syndrome_t syndrome;
    int        half;
    int        shift;
    syndrome = '0;
    for (int c = 0; c < COLS; c++) begin
      half = c % 2;
      for (int r = 0; r < ROWS; r++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          shift = int'(eu_code_pkg::BASE_SHIFT[r][c]);
          for (int j = 0; j < Z; j++) begin
            syndrome[r][j] ^= beats[c/2][half*Z+(j+shift)%Z];
          end
        end
      end
    end
    return syndrome;
  endfunction

endpackage

// -----------------------------------------------------------------------------
// eu_syn_contrib on random single beats
// -----------------------------------------------------------------------------
module tb_lib_syn_contrib_case #(
    parameter int          LAT    = 2,
    parameter int unsigned SEED   = 1,
    parameter int          CYCLES = 400
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  import tb_lib_syn_ref_pkg::*;

  logic                                 valid_in;
  logic        [eu_pkg::BEAT_IDX_W-1:0] beat;
  beat_t                                data;
  logic                                 valid_out;
  syndrome_t                            delta;

  logic                                 valid_hist  [$];
  syndrome_t                            delta_hist  [$];
  int unsigned                          rng;
  int                                   valid_beats;

  eu_syn_contrib #(
      .LAT(LAT)
  ) u_dut (
      .clk      (clk),
      .valid_in (valid_in),
      .beat     (beat),
      .data     (data),
      .valid_out(valid_out),
      .delta    (delta)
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
      $display("FAIL contrib LAT %0d t=%0t: %s", LAT, $time, what);
    end
  endtask

  initial begin
    rng         = SEED;
    passed      = 0;
    failed      = 0;
    finished    = 1'b0;
    valid_in    = 1'b0;
    beat        = '0;
    data        = '0;
    valid_beats = 0;

    // Flush the valid pipeline, which has no reset
    repeat (LAT) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      valid_in = (next_rand() % 100) < 70;
      beat     = eu_pkg::BEAT_IDX_W'(cycle < BEATS ? cycle : int'(next_rand() % BEATS));
      for (int j = 0; j < BEAT_W; j++) begin
        data[j] = next_rand() % 2 == 1;
      end
      if (cycle % 9 == 4) begin
        data = '0;
        data[next_rand()%BEAT_W] = 1'b1;
      end
      valid_hist.push_back(valid_in);
      delta_hist.push_back(beat_delta(beat, data));
      #1;

      if (cycle >= LAT) begin
        check(valid_out == valid_hist[0], "valid_out delay");
        if (valid_hist[0]) begin
          check(delta == delta_hist[0], "delta against the edge tables");
          valid_beats++;
        end
        void'(valid_hist.pop_front());
        void'(delta_hist.pop_front());
      end
    end
    check(valid_beats > CYCLES / 2, $sformatf("only %0d valid beats", valid_beats));
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// eu_syn_acc on whole codewords, in order and shuffled, with gaps
// -----------------------------------------------------------------------------
module tb_lib_syn_acc_case #(
    parameter int          LAT   = 2,
    parameter int unsigned SEED  = 1,
    parameter int          WORDS = 24
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   passed,
    output int   failed
);

  import tb_lib_syn_ref_pkg::*;

  logic                                 valid;
  logic                                 first;
  logic                                 last;
  logic        [eu_pkg::BEAT_IDX_W-1:0] beat;
  beat_t                                data;
  syndrome_t                            syndrome;
  logic                                 done;

  beat_t                                beats       [BEATS];
  int                                   order       [BEATS];
  syndrome_t                            expect_queue[    $];
  logic                                 last_hist   [    $];
  int unsigned                          rng;
  int                                   done_count;
  logic                                 sending;

  eu_syn_acc #(
      .LAT(LAT)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (valid),
      .first   (first),
      .last    (last),
      .beat    (beat),
      .data    (data),
      .syndrome(syndrome),
      .done    (done)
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
      $display("FAIL acc LAT %0d t=%0t: %s", LAT, $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks every cycle: done exactly LAT cycles after a last beat
  // ---------------------------------------------------------------------------
  task automatic cycle_checks();
    if (last_hist.size() > LAT) begin
      check(done == last_hist[0], "done timing");
      void'(last_hist.pop_front());
    end
    if (done && expect_queue.size() > 0) begin
      check(syndrome == expect_queue[0], "syndrome against H times the codeword");
      void'(expect_queue.pop_front());
      done_count++;
    end
  endtask

  initial begin
    rng        = SEED;
    passed     = 0;
    failed     = 0;
    finished   = 1'b0;
    valid      = 1'b0;
    first      = 1'b0;
    last       = 1'b0;
    beat       = '0;
    data       = '0;
    done_count = 0;
    @(posedge rst_n);

    for (int w = 0; w < WORDS; w++) begin
      // Codeword content: random, all zero or a single bit
      for (int b = 0; b < BEATS; b++) begin
        for (int j = 0; j < BEAT_W; j++) begin
          beats[b][j] = (w % 4 == 1) ? 1'b0 : (next_rand() % 2 == 1);
        end
        if (b == BEATS - 1) begin
          beats[b][BEAT_W-1:Z] = '0;
        end
        order[b] = b;
      end
      if (w % 4 == 2) begin
        beats[next_rand()%BEATS][next_rand()%Z] = 1'b1;
      end
      expect_queue.push_back(matrix_syndrome(beats));

      // Odd codewords arrive in a shuffled order
      if (w % 2 == 1) begin
        for (int b = BEATS - 1; b > 0; b--) begin
          logic [eu_pkg::BEAT_IDX_W-1:0] k;
          int                            t;
          k        = eu_pkg::BEAT_IDX_W'(next_rand() % (b + 1));
          t        = order[b];
          order[b] = order[k];
          order[k] = t;
        end
      end

      // Back to back for the first codewords, then random gaps
      for (int b = 0; b < BEATS; b++) begin
        sending = 1'b0;
        while (!sending) begin
          @(negedge clk);
          sending = (w < 3) || (next_rand() % 100) < 60;
          valid   = sending;
          first   = sending && b == 0;
          last    = sending && b == BEATS - 1;
          beat    = eu_pkg::BEAT_IDX_W'(order[b]);
          data    = sending ? beats[order[b]] : beat_t'({16{next_rand()}});
          // Garbage on first and last without valid must be ignored
          if (!sending) begin
            first = next_rand() % 2 == 1;
            last  = next_rand() % 2 == 1;
          end
          last_hist.push_back(valid && last);
          #1;
          cycle_checks();
        end
      end
    end

    // Drain
    repeat (LAT + 2) begin
      @(negedge clk);
      valid = 1'b0;
      first = 1'b0;
      last  = 1'b0;
      last_hist.push_back(1'b0);
      #1;
      cycle_checks();
    end

    check(done_count == WORDS, $sformatf("%0d of %0d codewords done", done_count, WORDS));
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_lib_syn;

  localparam int CASES = 6;
  localparam int WATCHDOG_PS = 1_000_000;

  logic             clk;
  logic             rst_n;
  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               total_passed;
  int               total_failed;

  tb_lib_syn_contrib_case #(
      .LAT (1),
      .SEED(1)
  ) u_contrib_1 (
      .clk     (clk),
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_syn_contrib_case #(
      .LAT (2),
      .SEED(2)
  ) u_contrib_2 (
      .clk     (clk),
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_syn_contrib_case #(
      .LAT (4),
      .SEED(3)
  ) u_contrib_4 (
      .clk     (clk),
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_syn_acc_case #(
      .LAT (1),
      .SEED(4)
  ) u_acc_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_syn_acc_case #(
      .LAT (2),
      .SEED(5)
  ) u_acc_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );
  tb_lib_syn_acc_case #(
      .LAT (3),
      .SEED(6)
  ) u_acc_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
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
    `EU_UNIT_SUMMARY("tb_lib_syn", total_passed, total_failed)
  end

endmodule
