// =============================================================================
// tb_bf_timing_pkg.sv : decode cycle and read return checks of every eu_bf
// =============================================================================

package tb_bf_timing_pkg;
  import eu_pkg::BEAT_W;

  localparam int PRINT_MAX = 20;

  // Model stop of each job, written by the bench before its dispatch
  int steps      [int];
  bit at_limit   [int];

  // Last beat at the instance and latest start of each job
  longint loaded_at  [int];
  longint started_by [int];

  // Results, folded into the bench counts after each case
  int passed;
  int failed;
  int checked;

  // Decodes of each instance, at their own figure or behind the previous result
  int instances;
  int on_time    [int];
  int behind     [int];

  // Read beats at the array port and at the instances, by rising edge
  typedef struct {
    longint            rise;
    int                index;
    logic [BEAT_W-1:0] data;
  } beat_t;

  longint rises;
  beat_t  port_beats     [$];
  beat_t  instance_beats [$];
  int     returns_checked;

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

  function automatic void port_return(input logic [BEAT_W-1:0] data);
    port_beats.push_back('{rises, -1, data});
  endfunction

  function automatic void instance_return(input int index, input logic [BEAT_W-1:0] data);
    instance_beats.push_back('{rises, index, data});
  endfunction

  // Called at every falling edge, once the beats of the rising edge before
  // are recorded. A beat returned at the array port must reach exactly one
  // instance at the next rising edge, with its data.
  function automatic void match_returns(input bit rst_n, input longint cycle);
    beat_t sent;
    if (!rst_n) begin
      port_beats.delete();
      instance_beats.delete();
      rises++;
      return;
    end

    foreach (instance_beats[n]) begin
      if (port_beats.size() == 0 || port_beats[0].rise != rises - 1) begin
        check(1'b0, cycle, $sformatf(
              "instance %0d read data with no beat returned at the array port a cycle before",
              instance_beats[n].index));
      end else begin
        sent = port_beats.pop_front();
        check(instance_beats[n].data == sent.data, cycle, $sformatf(
              "instance %0d read data differs from the array port beat a cycle before",
              instance_beats[n].index));
        if (instance_beats[n].data == sent.data) returns_checked++;
      end
    end
    instance_beats.delete();

    while (port_beats.size() != 0 && port_beats[0].rise < rises) begin
      check(1'b0, cycle, "beat returned at the array port reached no instance a cycle later");
      void'(port_beats.pop_front());
    end
    rises++;
  endfunction

endpackage
