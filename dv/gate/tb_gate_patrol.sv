// =============================================================================
// tb_gate_patrol.sv : eu_patrol netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_patrol;
  import eu_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 20;
  localparam int PASS_CYCLES = 10;
  localparam int WATCHDOG = 1_000;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  eu_patrol_cfg_t                 cfg;
  eu_patrol_evt_t                 evt;
  eu_patrol_stat_t                stat;

  logic                           seq_req_valid;
  logic                           seq_req_ready;
  logic            [CURSOR_W-1:0] seq_req_cursor;
  logic            [   DIE_W-1:0] seq_req_die;
  logic            [ BLOCK_W-1:0] seq_req_block;
  logic            [  PAGE_W-1:0] seq_req_page;
  logic            [   CWI_W-1:0] seq_req_cw;
  logic                           seq_rpt_valid;
  logic            [CURSOR_W-1:0] seq_rpt_cursor;
  patrol_result_e                 seq_rpt_result;
  logic            [MAX_DIES-1:0] seq_die_idle;

  logic                           rec_req_valid;
  logic                           rec_req_ready;
  rec_op_e                        rec_req_op;
  logic            [   JOB_W-1:0] rec_req_id;
  logic            [   DIE_W-1:0] rec_req_die;
  logic            [ BLOCK_W-1:0] rec_req_block;
  eu_record_t                     rec_req_record;
  logic                           rec_rsp_valid;
  logic            [   JOB_W-1:0] rec_rsp_id;
  rec_op_e                        rec_rsp_op;
  eu_record_t                     rec_rsp_record;
  logic                           rec_rsp_err;

  integer                         cycle;
  integer                         passed;
  integer                         failed;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_patrol u_patrol (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .\seq.req_valid  (seq_req_valid),
      .\seq.req_ready  (seq_req_ready),
      .\seq.req_cursor (seq_req_cursor),
      .\seq.req_die    (seq_req_die),
      .\seq.req_block  (seq_req_block),
      .\seq.req_page   (seq_req_page),
      .\seq.req_cw     (seq_req_cw),
      .\seq.rpt_valid  (seq_rpt_valid),
      .\seq.rpt_cursor (seq_rpt_cursor),
      .\seq.rpt_result (seq_rpt_result),
      .\seq.die_idle   (seq_die_idle),
      .\rec.req_valid  (rec_req_valid),
      .\rec.req_ready  (rec_req_ready),
      .\rec.req_op     (rec_req_op),
      .\rec.req_id     (rec_req_id),
      .\rec.req_die    (rec_req_die),
      .\rec.req_block  (rec_req_block),
      .\rec.req_record (rec_req_record),
      .\rec.rsp_valid  (rec_rsp_valid),
      .\rec.rsp_id     (rec_rsp_id),
      .\rec.rsp_op     (rec_rsp_op),
      .\rec.rsp_record (rec_rsp_record),
      .\rec.rsp_err    (rec_rsp_err),
      .evt             (evt),
      .stat            (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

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

  // Every control and status output, and the request fields while valid
  task automatic check_known(input string phase);
    check(!$isunknown(seq_req_valid), {phase, ": seq.req_valid unknown"});
    check(!$isunknown(rec_req_valid), {phase, ": rec.req_valid unknown"});
    check(!$isunknown(evt), $sformatf("%s: evt %b", phase, evt));
    check(!$isunknown(stat), $sformatf("%s: stat %b", phase, stat));
    if (seq_req_valid === 1'b1) begin
      check(!$isunknown(seq_req_cursor) && !$isunknown(seq_req_die) && !$isunknown(seq_req_block
            ) && !$isunknown(seq_req_page) && !$isunknown(seq_req_cw), {
            phase, ": patrol request fields unknown"});
    end
    if (rec_req_valid === 1'b1) begin
      check(!$isunknown(rec_req_op) && !$isunknown(rec_req_id) && !$isunknown(rec_req_die
            ) && !$isunknown(rec_req_block) && !$isunknown(rec_req_record), {
            phase, ": record request fields unknown"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output watch
  // ---------------------------------------------------------------------------
  bit watch;
  int evt_reads;
  int evt_blocks;
  int evt_passes;

  always @(posedge clk) begin
    if (watch) begin
      check_known("pass");
      check((seq_req_valid === 1'b0) && (rec_req_valid === 1'b0), "request in an empty pass");
      evt_reads  = evt_reads + int'(evt.read === 1'b1);
      evt_blocks = evt_blocks + int'(evt.block_done === 1'b1);
      evt_passes = evt_passes + int'(evt.pass_done === 1'b1);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_gate_patrol watchdog at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cycle          = 0;
    passed         = 0;
    failed         = 0;
    watch          = 1'b0;
    evt_reads      = 0;
    evt_blocks     = 0;
    evt_passes     = 0;

    // Reset with unknown inputs for the first half, as at power-up
    rst_n          = 1'b0;
    cfg            = 'x;
    seq_req_ready  = 1'bx;
    seq_rpt_valid  = 1'bx;
    seq_rpt_cursor = 'x;
    seq_rpt_result = patrol_result_e'('x);
    seq_die_idle   = 'x;
    rec_req_ready  = 1'bx;
    rec_rsp_valid  = 1'bx;
    rec_rsp_id     = 'x;
    rec_rsp_op     = rec_op_e'('x);
    rec_rsp_record = 'x;
    rec_rsp_err    = 1'bx;
    repeat (RESET_CYCLES / 2) @(posedge clk);
    cfg            <= '0;
    seq_req_ready  <= 1'b0;
    seq_rpt_valid  <= 1'b0;
    seq_rpt_cursor <= '0;
    seq_rpt_result <= PATROL_CLEAN;
    seq_die_idle   <= '0;
    rec_req_ready  <= 1'b0;
    rec_rsp_valid  <= 1'b0;
    rec_rsp_id     <= '0;
    rec_rsp_op     <= REC_LOOKUP;
    rec_rsp_record <= '0;
    rec_rsp_err    <= 1'b0;
    repeat (RESET_CYCLES / 2) @(posedge clk);
    rst_n <= 1'b1;

    // Idle after reset
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      check_known("after reset");
      check((seq_req_valid === 1'b0) && (rec_req_valid === 1'b0), "request after reset");
      check(evt === '0, $sformatf("event %b after reset", evt));
      check((stat.busy === 1'b0) && (stat.passes === '0), $sformatf("stat %h after reset", stat));
    end

    // A pass over an empty list ends at once and counts
    watch = 1'b1;
    seq_die_idle  <= '1;
    seq_req_ready <= 1'b1;
    rec_req_ready <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    repeat (PASS_CYCLES) @(posedge clk);
    check(stat.busy === 1'b0, "empty pass still busy");
    check(stat.passes === 16'd1, $sformatf("passes %0d after one pass", stat.passes));
    check(stat.next === '0, $sformatf("next %0d after an empty pass", stat.next));
    check(evt_passes == 1, $sformatf("%0d pass events", evt_passes));
    check((evt_reads == 0) && (evt_blocks == 0), $sformatf(
          "%0d read and %0d block events in an empty pass", evt_reads, evt_blocks));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gate_patrol failed");
    end
    $finish;
  end

endmodule
