// =============================================================================
// tb_gate_precheck.sv : eu_precheck netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_precheck;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int VERDICT_LIMIT = 8;
  localparam int GAP_CYCLES = 12;
  localparam int WATCHDOG = 3_000;
  localparam logic [ZCOUNT_W-1:0] ERASED_ZEROS = ZCOUNT_W'(16'h0200);

  `include "eu_gate_unit.svh"

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_pre_cfg_t                cfg;

  logic                       beat_valid;
  logic      [     JOB_W-1:0] beat_job;
  logic      [    SLOT_W-1:0] beat_slot;
  logic      [BEAT_IDX_W-1:0] beat_index;
  logic      [    BEAT_W-1:0] beat_data;
  logic                       beat_last;
  logic                       beat_err;

  logic                       verdict_valid;
  logic      [     JOB_W-1:0] verdict_job;
  logic      [    SLOT_W-1:0] verdict_slot;
  verdict_e                   verdict_kind;
  logic      [  WEIGHT_W-1:0] verdict_weight;
  int unsigned                rng;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_precheck u_precheck (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .\beat.valid      (beat_valid),
      .\beat.job        (beat_job),
      .\beat.slot       (beat_slot),
      .\beat.beat       (beat_index),
      .\beat.data       (beat_data),
      .\beat.last       (beat_last),
      .\beat.err        (beat_err),
      .\verdict.valid   (verdict_valid),
      .\verdict.job     (verdict_job),
      .\verdict.slot    (verdict_slot),
      .\verdict.verdict (verdict_kind),
      .\verdict.weight  (verdict_weight)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng;
  endfunction

  task automatic check_known(input string phase);
    check_x(!$isunknown(verdict_valid), $sformatf("%s: verdict.valid %b", phase, verdict_valid));
    if (verdict_valid === 1'b1) begin
      check_x(!$isunknown(verdict_job) && !$isunknown(verdict_slot) && !$isunknown(verdict_kind
            ) && !$isunknown(verdict_weight), $sformatf(
            "%s: verdict fields job %h slot %h verdict %b weight %h",
            phase,
            verdict_job,
            verdict_slot,
            verdict_kind,
            verdict_weight
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Verdict watch
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, clear of the flop updates
  int                verdicts;
  int                decodes;
  int                last_beat_cycle;
  int                verdict_cycle;
  logic [JOB_W-1:0]  seen_job;
  logic [SLOT_W-1:0] seen_slot;
  verdict_e          seen_kind;

  always @(negedge clk) begin
    if (watch) begin
      if (verdict_valid === 1'b1) begin
        verdicts      = verdicts + 1;
        verdict_cycle = cycle;
        seen_job      = verdict_job;
        seen_slot     = verdict_slot;
        seen_kind     = verdict_kind;
        decodes       = decodes + int'(verdict_kind === VERDICT_DECODE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plane stream
  // ---------------------------------------------------------------------------
  // One hard plane of 73 beats back to back, all ones for an erased page or
  // random for one that needs decoding
  task automatic send_plane(input int job, input int slot, input bit erased);
    for (int b = 0; b < CW_BEATS; b++) begin
      @(negedge clk);
      beat_valid = 1'b1;
      beat_job   = JOB_W'(job);
      beat_slot  = SLOT_W'(slot);
      beat_index = BEAT_IDX_W'(b);
      beat_last  = (b == LAST_BEAT);
      beat_err   = 1'b0;
      for (int w = 0; w < BEAT_W; w += 32) begin
        beat_data[w+:32] = erased ? 32'hFFFF_FFFF : next_rand();
      end
    end
    @(negedge clk);
    beat_valid      = 1'b0;
    beat_last       = 1'b0;
    last_beat_cycle = cycle - 1;
  endtask

  task automatic expect_verdict(input int job, input int slot, input verdict_e kind,
                                input int count);
    repeat (VERDICT_LIMIT + 1) @(posedge clk);
    check(verdicts == count, $sformatf("%0d verdicts, expected %0d", verdicts, count));
    if (verdicts == count) begin
      check((seen_job == JOB_W'(job)) && (seen_slot == SLOT_W'(slot)), $sformatf(
            "verdict for job %0d slot %0d, expected job %0d slot %0d",
            seen_job,
            seen_slot,
            job,
            slot
            ));
      check(seen_kind == kind, $sformatf("verdict %0d, expected %0d", seen_kind, kind));
      check(verdict_cycle - last_beat_cycle <= VERDICT_LIMIT, $sformatf(
            "verdict %0d cycles after the last beat", verdict_cycle - last_beat_cycle));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    cfg        = 'x;
    beat_valid = 1'bx;
    beat_job   = 'x;
    beat_slot  = 'x;
    beat_index = 'x;
    beat_data  = 'x;
    beat_last  = 1'bx;
    beat_err   = 1'bx;
  endtask

  task automatic drive_reset();
    cfg.erased_zeros <= ERASED_ZEROS;
    beat_valid       <= 1'b0;
    beat_job         <= '0;
    beat_slot        <= '0;
    beat_index       <= '0;
    beat_data        <= '0;
    beat_last        <= 1'b0;
    beat_err         <= 1'b0;
  endtask

  task automatic check_idle();
    check(verdict_valid === 1'b0, "verdict after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    verdicts = 0;
    decodes  = 0;
    rng      = 32'd17;

    reset();
    idle_after_reset();

    // An erased plane, then two random planes back to back
    watch = 1'b1;
    send_plane(5, 9, 1'b1);
    expect_verdict(5, 9, VERDICT_ERASED, 1);
    repeat (GAP_CYCLES) @(posedge clk);
    send_plane(6, 10, 1'b0);
    send_plane(7, 11, 1'b0);
    expect_verdict(7, 11, VERDICT_DECODE, 3);
    repeat (IDLE_CYCLES) @(posedge clk);
    check(verdicts == 3, $sformatf("%0d verdicts for three planes", verdicts));
    check(decodes == 2, $sformatf("%0d decode verdicts for two random planes", decodes));

    finish_bench();
  end

endmodule
