// =============================================================================
// tb_gate_xor.sv : eu_xor netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_xor;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int REPORT_DELAY = 12;
  localparam int EVENT_WAIT = 400;
  localparam int WATCHDOG = 3_000;

  `include "eu_gate_unit.svh"

  // Stripe group 2 holds dies 3, 5 and 7, and die 9 is in no group
  localparam int GROUP = 2;
  localparam logic [MAX_DIES-1:0] MEMBERS = (64'd1 << 3) | (64'd1 << 5) | (64'd1 << 7);
  localparam int FAILED_DIE = 3;
  localparam int OUTSIDE_DIE = 9;
  localparam int STRIPE_READS = 2;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_stripe_cfg_t                          stripes;
  eu_xor_evt_t                             evt;
  eu_xor_stat_t                            stat;

  logic                                    rb_req_valid;
  logic                                    rb_req_ready;
  logic           [           JOB_W-1:0] rb_req_job;
  logic           [           DIE_W-1:0] rb_req_die;
  logic           [         BLOCK_W-1:0] rb_req_block;
  logic           [          PAGE_W-1:0] rb_req_page;
  logic           [           CWI_W-1:0] rb_req_cw;
  logic           [         PTYPE_W-1:0] rb_req_ptype;
  logic           [         GROUP_W-1:0] rb_req_group;
  logic           [      DEADLINE_W-1:0] rb_req_deadline;
  logic                                    rb_evt_valid;
  logic                                    rb_evt_ready;
  logic           [           JOB_W-1:0] rb_evt_job;
  rebuild_evt_e                            rb_evt_kind;
  logic           [        MAX_JOBS-1:0] rb_ended;

  logic                                    mb_req_valid;
  logic                                    mb_req_ready;
  logic           [           JOB_W-1:0] mb_req_parent;
  logic           [           ACC_W-1:0] mb_req_acc;
  logic           [           DIE_W-1:0] mb_req_die;
  logic           [         BLOCK_W-1:0] mb_req_block;
  logic           [          PAGE_W-1:0] mb_req_page;
  logic           [           CWI_W-1:0] mb_req_cw;
  logic           [         PTYPE_W-1:0] mb_req_ptype;
  logic           [      DEADLINE_W-1:0] mb_req_deadline;
  logic                                    mb_rpt_valid;
  logic           [           JOB_W-1:0] mb_rpt_job;
  logic           [           JOB_W-1:0] mb_rpt_parent;
  logic           [           ACC_W-1:0] mb_rpt_acc;
  member_result_e                          mb_rpt_result;
  logic           [          SLOT_W-1:0] mb_rpt_slot;

  logic                                    beat_valid;
  logic                                    beat_ready;
  logic           [           JOB_W-1:0] beat_job;
  logic           [           JOB_W-1:0] beat_parent;
  logic           [           ACC_W-1:0] beat_acc;
  logic           [          BEAT_W-1:0] beat_data;
  logic                                    beat_last;

  logic                                    rd_req;
  logic           [          SLOT_W-1:0] rd_slot;
  plane_e                                  rd_plane;
  logic           [      BEAT_IDX_W-1:0] rd_beat;
  logic                                    rd_last;
  logic                                    rd_rel;
  logic                                    rd_gnt;
  logic                                    rd_rvalid;
  logic           [          BEAT_W-1:0] rd_rdata;

  logic                                    res_valid;
  logic                                    res_ready;
  logic                                    res_hdr;
  logic           [           JOB_W-1:0] res_job;
  logic                                    res_ok;
  path_e                                   res_path;
  logic           [          ITER_W-1:0] res_iterations;
  logic           [          CORR_W-1:0] res_corrected;
  logic           [          BEAT_W-1:0] res_data;
  logic                                    res_last;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_xor u_xor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stripes              (stripes),
      .\rebuild.req_valid   (rb_req_valid),
      .\rebuild.req_ready   (rb_req_ready),
      .\rebuild.req_job     (rb_req_job),
      .\rebuild.req_die     (rb_req_die),
      .\rebuild.req_block   (rb_req_block),
      .\rebuild.req_page    (rb_req_page),
      .\rebuild.req_cw      (rb_req_cw),
      .\rebuild.req_ptype   (rb_req_ptype),
      .\rebuild.req_group   (rb_req_group),
      .\rebuild.req_deadline (rb_req_deadline),
      .\rebuild.evt_valid   (rb_evt_valid),
      .\rebuild.evt_ready   (rb_evt_ready),
      .\rebuild.evt_job     (rb_evt_job),
      .\rebuild.evt_kind    (rb_evt_kind),
      .\rebuild.ended       (rb_ended),
      .\member.req_valid    (mb_req_valid),
      .\member.req_ready    (mb_req_ready),
      .\member.req_parent   (mb_req_parent),
      .\member.req_acc      (mb_req_acc),
      .\member.req_die      (mb_req_die),
      .\member.req_block    (mb_req_block),
      .\member.req_page     (mb_req_page),
      .\member.req_cw       (mb_req_cw),
      .\member.req_ptype    (mb_req_ptype),
      .\member.req_deadline (mb_req_deadline),
      .\member.rpt_valid    (mb_rpt_valid),
      .\member.rpt_job      (mb_rpt_job),
      .\member.rpt_parent   (mb_rpt_parent),
      .\member.rpt_acc      (mb_rpt_acc),
      .\member.rpt_result   (mb_rpt_result),
      .\member.rpt_slot     (mb_rpt_slot),
      .\member_beat.valid   (beat_valid),
      .\member_beat.ready   (beat_ready),
      .\member_beat.job     (beat_job),
      .\member_beat.parent  (beat_parent),
      .\member_beat.acc     (beat_acc),
      .\member_beat.data    (beat_data),
      .\member_beat.last    (beat_last),
      .\bulk_rd.req         (rd_req),
      .\bulk_rd.slot        (rd_slot),
      .\bulk_rd.plane       (rd_plane),
      .\bulk_rd.beat        (rd_beat),
      .\bulk_rd.last        (rd_last),
      .\bulk_rd.rel         (rd_rel),
      .\bulk_rd.gnt         (rd_gnt),
      .\bulk_rd.rvalid      (rd_rvalid),
      .\bulk_rd.rdata       (rd_rdata),
      .\res.valid           (res_valid),
      .\res.ready           (res_ready),
      .\res.hdr             (res_hdr),
      .\res.job             (res_job),
      .\res.ok              (res_ok),
      .\res.path            (res_path),
      .\res.iterations      (res_iterations),
      .\res.corrected       (res_corrected),
      .\res.data            (res_data),
      .\res.last            (res_last),
      .evt                  (evt),
      .stat                 (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control output, and the payload of each port while it is valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(rb_req_ready) && !$isunknown(rb_evt_valid), $sformatf(
          "%s: rebuild ready %b, event valid %b", phase, rb_req_ready, rb_evt_valid));
    check_x(!$isunknown(mb_req_valid) && !$isunknown(beat_ready), $sformatf(
          "%s: member valid %b, beat ready %b", phase, mb_req_valid, beat_ready));
    check_x(!$isunknown(rd_req), $sformatf("%s: bulk_rd.req %b", phase, rd_req));
    check_x(!$isunknown(res_valid), $sformatf("%s: res.valid %b", phase, res_valid));
    check_x(!$isunknown(evt), $sformatf("%s: evt %b", phase, evt));
    check_x(!$isunknown(stat), $sformatf("%s: stat %b", phase, stat));
    if (rb_evt_valid === 1'b1) begin
      check_x(!$isunknown(rb_evt_job) && !$isunknown(rb_evt_kind), {
              phase, ": event fields unknown"});
    end
    if (mb_req_valid === 1'b1) begin
      check_x(!$isunknown(mb_req_parent) && !$isunknown(mb_req_acc) && !$isunknown(mb_req_die
            ) && !$isunknown(mb_req_block) && !$isunknown(mb_req_page) && !$isunknown(mb_req_cw
            ) && !$isunknown(mb_req_ptype) && !$isunknown(mb_req_deadline), {
            phase, ": member request fields unknown"});
    end
    if (rd_req === 1'b1) begin
      check_x(!$isunknown(rd_slot) && !$isunknown(rd_plane) && !$isunknown(rd_beat) && !$isunknown(
            rd_last) && !$isunknown(rd_rel), {phase, ": bulk read fields unknown"});
    end
    if (res_valid === 1'b1) begin
      check_x(!$isunknown(res_hdr) && !$isunknown(res_last), {phase, ": result flags unknown"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output watch
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, clear of the flop updates
  int events;
  int job_events[MAX_JOBS];

  always @(negedge clk) begin
    if (watch) begin
      if ((rb_evt_valid === 1'b1) && (rb_evt_ready === 1'b1)) begin
        events                 = events + 1;
        job_events[rb_evt_job] = job_events[rb_evt_job] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------------
  // Every member request is taken at once and reported failed REPORT_DELAY
  // cycles later, one report at a time. The model drives at the falling edge,
  // so a take seen there happens at the next rising edge.
  localparam int MAX_PENDING = 8;

  int                         members;
  int                         reports;
  int                         pending;
  int                         due          [MAX_PENDING];
  logic       [  JOB_W-1:0] parent_of    [MAX_PENDING];
  logic       [  ACC_W-1:0] acc_of       [MAX_PENDING];
  logic       [MAX_DIES-1:0] dies_read;

  always @(negedge clk) begin
    if (watch) begin
      mb_rpt_valid = 1'b0;
      if ((mb_req_valid === 1'b1) && (mb_req_ready === 1'b1)) begin
        check(MEMBERS[mb_req_die] && (mb_req_die != DIE_W'(FAILED_DIE)), $sformatf(
              "member read of die %0d", mb_req_die));
        check(!dies_read[mb_req_die], $sformatf("die %0d read twice", mb_req_die));
        dies_read[mb_req_die] = 1'b1;
        if (pending < MAX_PENDING) begin
          due[pending]       = cycle + REPORT_DELAY;
          parent_of[pending] = mb_req_parent;
          acc_of[pending]    = mb_req_acc;
          pending            = pending + 1;
        end
        members = members + 1;
      end
      if ((pending != 0) && (cycle >= due[0])) begin
        mb_rpt_valid  = 1'b1;
        mb_rpt_job    = JOB_W'(200 + reports);
        mb_rpt_parent = parent_of[0];
        mb_rpt_acc    = acc_of[0];
        mb_rpt_result = MEMBER_FAILED;
        mb_rpt_slot   = '0;
        for (int i = 1; i < MAX_PENDING; i++) begin
          due[i-1]       = due[i];
          parent_of[i-1] = parent_of[i];
          acc_of[i-1]    = acc_of[i];
        end
        pending = pending - 1;
        reports = reports + 1;
      end
    end
  end

  // One rebuild request, held until taken
  task automatic request(input int job, input int die);
    @(negedge clk);
    rb_req_valid    = 1'b1;
    rb_req_job      = JOB_W'(job);
    rb_req_die      = DIE_W'(die);
    rb_req_block    = BLOCK_W'(321);
    rb_req_page     = PAGE_W'(45);
    rb_req_cw       = CWI_W'(2);
    rb_req_ptype    = PTYPE_W'(1);
    rb_req_group    = GROUP_W'(GROUP);
    rb_req_deadline = '1;
    @(posedge clk);
    while (rb_req_ready !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    rb_req_valid = 1'b0;
  endtask

  // Waits for the accumulators to be free again after an event of the job
  task automatic wait_event(input int job, input string what);
    int waited;
    waited = 0;
    while (((job_events[job] == 0) || (stat !== '0)) && (waited < EVENT_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    check(job_events[job] > 0, $sformatf("%s: no event for job %0d", what, job));
    check(stat === '0, $sformatf("%s: stat %b", what, stat));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    stripes         = 'x;
    rb_req_valid    = 1'bx;
    rb_req_job      = 'x;
    rb_req_die      = 'x;
    rb_req_block    = 'x;
    rb_req_page     = 'x;
    rb_req_cw       = 'x;
    rb_req_ptype    = 'x;
    rb_req_group    = 'x;
    rb_req_deadline = 'x;
    rb_evt_ready    = 1'bx;
    rb_ended        = 'x;
    mb_req_ready    = 1'bx;
    mb_rpt_valid    = 1'bx;
    mb_rpt_job      = 'x;
    mb_rpt_parent   = 'x;
    mb_rpt_acc      = 'x;
    mb_rpt_result   = member_result_e'('x);
    mb_rpt_slot     = 'x;
    beat_valid      = 1'bx;
    beat_job        = 'x;
    beat_parent     = 'x;
    beat_acc        = 'x;
    beat_data       = 'x;
    beat_last       = 1'bx;
    rd_gnt          = 1'bx;
    rd_rvalid       = 1'bx;
    rd_rdata        = 'x;
    res_ready       = 1'bx;
  endtask

  task automatic drive_reset();
    stripes         <= '0;
    rb_req_valid    <= 1'b0;
    rb_req_job      <= '0;
    rb_req_die      <= '0;
    rb_req_block    <= '0;
    rb_req_page     <= '0;
    rb_req_cw       <= '0;
    rb_req_ptype    <= '0;
    rb_req_group    <= '0;
    rb_req_deadline <= '0;
    rb_evt_ready    <= 1'b0;
    rb_ended        <= '0;
    mb_req_ready    <= 1'b0;
    mb_rpt_valid    <= 1'b0;
    mb_rpt_job      <= '0;
    mb_rpt_parent   <= '0;
    mb_rpt_acc      <= '0;
    mb_rpt_result   <= MEMBER_FAILED;
    mb_rpt_slot     <= '0;
    beat_valid      <= 1'b0;
    beat_job        <= '0;
    beat_parent     <= '0;
    beat_acc        <= '0;
    beat_data       <= '0;
    beat_last       <= 1'b0;
    rd_gnt          <= 1'b0;
    rd_rvalid       <= 1'b0;
    rd_rdata        <= '0;
    res_ready       <= 1'b0;
  endtask

  task automatic check_idle();
    check((mb_req_valid === 1'b0) && (rb_evt_valid === 1'b0) && (rd_req === 1'b0) && (
          res_valid === 1'b0), "activity after reset");
    check(evt === '0, $sformatf("event %b after reset", evt));
    check(stat === '0, $sformatf("stat %b after reset", stat));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    events    = 0;
    members   = 0;
    reports   = 0;
    pending   = 0;
    dies_read = '0;
    for (int i = 0; i < MAX_JOBS; i++) begin
      job_events[i] = 0;
    end

    reset();
    idle_after_reset();

    watch = 1'b1;
    stripes[GROUP].members <= MEMBERS;
    stripes[GROUP].parity  <= DIE_W'(7);
    rb_evt_ready <= 1'b1;
    mb_req_ready <= 1'b1;
    res_ready    <= 1'b1;
    repeat (4) @(posedge clk);

    // A failed die outside the group ends at once, with no member read
    request(11, OUTSIDE_DIE);
    wait_event(11, "die outside the group");
    check(members == 0, $sformatf("%0d member reads for a die outside the group", members));

    // A failed member aborts the rebuild, and every member read reports
    request(12, FAILED_DIE);
    wait_event(12, "failed member");
    check((members >= 1) && (members <= STRIPE_READS), $sformatf(
          "%0d member reads of a stripe of %0d", members, STRIPE_READS + 1));
    check(reports == members, $sformatf("%0d reports for %0d member reads", reports, members));
    repeat (IDLE_CYCLES) @(posedge clk);
    check(events == job_events[11] + job_events[12], $sformatf(
          "%0d events, %0d of them for the two jobs", events, job_events[11] + job_events[12]));

    $display("%0d member reads, %0d rebuild events", members, events);
    finish_bench();
  end

endmodule
