// =============================================================================
// eu_unit_common.svh : clock, watchdog and summary of the unit testbenches
// =============================================================================

`ifndef EU_UNIT_COMMON_SVH
`define EU_UNIT_COMMON_SVH

// Free-running clock, low at time zero
`define EU_UNIT_CLOCK(clk, half = 5) \
  initial begin \
    clk = 1'b0; \
    forever #(half) clk = ~clk; \
  end

// Cycle count that stops the run past its limit, the stop counted as a failure
`define EU_UNIT_WATCHDOG(clk, cycle, limit, passed, failed, message) \
  always @(posedge clk) begin \
    cycle <= cycle + 1; \
    if (cycle > (limit)) begin \
      $display("%0d passed, %0d failed", passed, (failed) + 1); \
      $fatal(1, "%s", message); \
    end \
  end

// Result line, then a failing exit on any failed check
`define EU_UNIT_SUMMARY(name, passed, failed) \
  $display("%0d passed, %0d failed", passed, failed); \
  if ((failed) != 0) begin \
    $fatal(1, "%s failed", name); \
  end \
  $finish;

`endif
