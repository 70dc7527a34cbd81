// =============================================================================
// tb_bf_timing_pkg.sv : decode cycle checks shared by every eu_bf
// =============================================================================

package tb_bf_timing_pkg;

  localparam int PRINT_MAX = 20;

  // Model stop of each job, written by the bench before its dispatch
  int steps      [int];
  bit at_limit   [int];

  // Results, folded into the bench counts after each case
  int passed;
  int failed;
  int checked;

  // Decodes of each instance, at their own figure or behind the previous result
  int instances;
  int on_time    [int];
  int behind     [int];

  function automatic int add_instance();
    on_time[instances] = 0;
    behind[instances]  = 0;
    return instances++;
  endfunction

  function automatic void check(input bit ok, input longint cycle, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

endpackage
