// =============================================================================
// eu_gate_unit.svh : clock, reset and checks of the unit gate benches
// =============================================================================

  // The bench gives IDLE_CYCLES and WATCHDOG, and the tasks check_known(phase),
  // check_idle(), drive_unknown() and drive_reset()
  localparam int RESET_CYCLES = 8;

  // ---------------------------------------------------------------------------
  // Clock and counts
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  integer cycle        = 0;
  integer passed       = 0;
  integer failed       = 0;
  integer known_checks = 0;
  bit     watch        = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      failed = failed + 1;
      $display("FAIL cycle %0d: watchdog", cycle);
      finish_bench();
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // A check that outputs are known, counted apart because it runs every cycle
  task automatic check_x(input bit ok, input string what);
    known_checks = known_checks + 1;
    check(ok, what);
  endtask

  // Every cycle of the stimulus, 1 ns after the falling edge, where the
  // neighbours drive. An engine with an input-to-output path has settled by
  // then, and the other units do not change their outputs there.
  always @(negedge clk) begin
    #1;
    if (watch) begin
      check_known("run");
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and end of run
  // ---------------------------------------------------------------------------
  // The inputs are unknown in the first half of reset, as at power-up
  task automatic reset();
    rst_n = 1'b0;
    drive_unknown();
    repeat (RESET_CYCLES / 2) @(posedge clk);
    drive_reset();
    repeat (RESET_CYCLES / 2) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic idle_after_reset();
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      check_known("after reset");
      check_idle();
    end
  endtask

  task automatic finish_bench();
    $display("figures: %0d known-value checks of the outputs and %0d other checks", known_checks,
             passed + failed - known_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gate bench failed");
    end
    $finish;
  endtask
