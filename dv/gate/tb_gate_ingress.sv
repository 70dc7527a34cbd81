// =============================================================================
// tb_gate_ingress.sv : eu_ingress netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_ingress;
  import eu_pkg::*;

  localparam int NORMAL_SLOTS = 48;
  localparam int SOFT_SLOTS = 8;
  localparam int REBUILD_SLOTS = 8;
  localparam int IDLE_CYCLES = 20;
  localparam int CREDIT_WAIT = 200;
  localparam int READ_WAIT = 400;
  localparam int WATCHDOG = 8_000;

  `include "eu_gate_unit.svh"

  localparam int GOOD_JOB = 5;
  localparam int FAILED_JOB = 6;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------

  logic                                 rd_tvalid;
  logic                                 rd_tready;
  logic             [       BEAT_W-1:0] rd_tdata;
  eu_rd_user_t                          rd_tuser;
  logic                                 rd_tlast;
  logic             [    NUM_POOLS-1:0] slot_credit;

  logic                                 ctx_valid;
  logic                                 ctx_ended;
  logic             [        JOB_W-1:0] ctx_job;
  eu_ctx_t                              ctx_info;

  logic                                 beat_valid;
  logic             [        JOB_W-1:0] beat_job;
  logic             [       SLOT_W-1:0] beat_slot;
  logic             [   BEAT_IDX_W-1:0] beat_index;
  logic             [       BEAT_W-1:0] beat_data;
  logic                                 beat_last;
  logic                                 beat_err;

  logic                                 arr_valid;
  logic             [        JOB_W-1:0] arr_job;
  arrival_e                             arr_kind;

  // Store ports, index 0 for clean_rd and 1 for bulk_rd
  logic             [              1:0] st_req;
  logic             [       SLOT_W-1:0] st_slot      [2];
  plane_e                               st_plane     [2];
  logic             [   BEAT_IDX_W-1:0] st_beat      [2];
  logic             [              1:0] st_last;
  logic             [              1:0] st_rel;
  logic             [              1:0] st_gnt;
  logic             [              1:0] st_rvalid;
  logic             [       BEAT_W-1:0] st_rdata     [2];

  logic                                 seq_rel_valid;
  logic             [       SLOT_W-1:0] seq_rel_slot;
  logic                                 out_rel_valid;
  logic             [       SLOT_W-1:0] out_rel_slot;
  eu_ingress_evt_t                      evt;
  eu_ingress_stat_t                     stat;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_tvalid        (rd_tvalid),
      .rd_tready        (rd_tready),
      .rd_tdata         (rd_tdata),
      .rd_tuser         (rd_tuser),
      .rd_tlast         (rd_tlast),
      .slot_credit      (slot_credit),
      .\ctx.valid       (ctx_valid),
      .\ctx.ended       (ctx_ended),
      .\ctx.job         (ctx_job),
      .\ctx.info        (ctx_info),
      .\beat.valid      (beat_valid),
      .\beat.job        (beat_job),
      .\beat.slot       (beat_slot),
      .\beat.beat       (beat_index),
      .\beat.data       (beat_data),
      .\beat.last       (beat_last),
      .\beat.err        (beat_err),
      .\arrival.valid   (arr_valid),
      .\arrival.job     (arr_job),
      .\arrival.kind    (arr_kind),
      .\clean_rd.req    (st_req[0]),
      .\clean_rd.slot   (st_slot[0]),
      .\clean_rd.plane  (st_plane[0]),
      .\clean_rd.beat   (st_beat[0]),
      .\clean_rd.last   (st_last[0]),
      .\clean_rd.rel    (st_rel[0]),
      .\clean_rd.gnt    (st_gnt[0]),
      .\clean_rd.rvalid (st_rvalid[0]),
      .\clean_rd.rdata  (st_rdata[0]),
      .\bulk_rd.req     (st_req[1]),
      .\bulk_rd.slot    (st_slot[1]),
      .\bulk_rd.plane   (st_plane[1]),
      .\bulk_rd.beat    (st_beat[1]),
      .\bulk_rd.last    (st_last[1]),
      .\bulk_rd.rel     (st_rel[1]),
      .\bulk_rd.gnt     (st_gnt[1]),
      .\bulk_rd.rvalid  (st_rvalid[1]),
      .\bulk_rd.rdata   (st_rdata[1]),
      .\seq_rel.valid   (seq_rel_valid),
      .\seq_rel.slot    (seq_rel_slot),
      .\out_rel.valid   (out_rel_valid),
      .\out_rel.slot    (out_rel_slot),
      .evt              (evt),
      .stat             (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control output, and the payload of each port while it is valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(rd_tready) && !$isunknown(slot_credit) && !$isunknown(beat_valid
          ) && !$isunknown(arr_valid), $sformatf(
          "%s: rd_tready %b, slot_credit %b, beat.valid %b, arrival.valid %b",
          phase,
          rd_tready,
          slot_credit,
          beat_valid,
          arr_valid
          ));
    check_x(!$isunknown(st_gnt) && !$isunknown(st_rvalid), $sformatf(
          "%s: store gnt %b, rvalid %b", phase, st_gnt, st_rvalid));
    check_x(!$isunknown(evt) && !$isunknown(stat), $sformatf("%s: evt %b, stat %h", phase, evt,
                                                             stat));
    if (beat_valid === 1'b1) begin
      check_x(!$isunknown(beat_job) && !$isunknown(beat_slot) && !$isunknown(beat_index
            ) && !$isunknown(beat_last) && !$isunknown(beat_err), {phase, ": beat fields unknown"});
    end
    if (arr_valid === 1'b1) begin
      check_x(!$isunknown(arr_job) && !$isunknown(arr_kind), {phase, ": arrival fields unknown"});
    end
  endtask

  // Beat b of the plane of a job
  function automatic logic [BEAT_W-1:0] plane_beat(input int job, input int b);
    logic [BEAT_W-1:0] data;
    logic [31:0] word;
    for (int w = 0; w < BEAT_W; w += 32) begin
      word = {8'(job), 8'(b), 8'(w / 32), 8'h5A} * 32'd2654435761;
      data[w+:32] = word ^ (word >> 15);
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Output watch
  // ---------------------------------------------------------------------------
  int                credits      [NUM_POOLS];
  int                beats_out;
  int                beat_errors;
  int                arrivals;
  int                fail_arrivals;
  logic [SLOT_W-1:0] good_slot;
  int                reads_back;
  int                read_errors;
  int                expect_beat;

  always @(negedge clk) begin
    if (watch) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        credits[p] = credits[p] + int'(slot_credit[p] === 1'b1);
      end
      if ((beat_valid === 1'b1) && (beat_job === JOB_W'(GOOD_JOB))) begin
        if (beats_out == 0) begin
          good_slot = beat_slot;
        end
        check((beat_index === BEAT_IDX_W'(beats_out)) && (beat_slot === good_slot) && (
              beat_last === (beats_out == LAST_BEAT)) && (beat_err === 1'b0), $sformatf(
              "beat %0d of slot %0d, last %b err %b as beat %0d",
              beat_index,
              beat_slot,
              beat_last,
              beat_err,
              beats_out
              ));
        beat_errors = beat_errors + int'(beat_data !== plane_beat(GOOD_JOB, beats_out));
        beats_out   = beats_out + 1;
      end
      if (arr_valid === 1'b1) begin
        arrivals      = arrivals + 1;
        fail_arrivals = fail_arrivals + int'((arr_job === JOB_W'(FAILED_JOB)) && (
            arr_kind === ARRIVAL_READ_FAIL));
      end
      if (st_rvalid[0] === 1'b1) begin
        read_errors = read_errors + int'(st_rdata[0] !== plane_beat(GOOD_JOB, expect_beat));
        expect_beat = expect_beat + 1;
        reads_back  = reads_back + 1;
      end
      check(st_rvalid[1] !== 1'b1, "bulk read data without a bulk read");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic write_ctx(input int job);
    @(negedge clk);
    ctx_valid         = 1'b1;
    ctx_ended         = 1'b0;
    ctx_job           = JOB_W'(job);
    ctx_info.pool     = POOL_NORMAL;
    ctx_info.sensings = 1'b0;
    ctx_info.dest     = DEST_HOST;
    ctx_info.tag      = TAG_W'(job);
    ctx_info.retries  = '0;
    @(negedge clk);
    ctx_valid = 1'b0;
  endtask

  // One hard plane, each beat held until taken
  task automatic send_plane(input int job, input bit error);
    for (int b = 0; b < CW_BEATS; b++) begin
      @(negedge clk);
      rd_tvalid           = 1'b1;
      rd_tdata            = plane_beat(job, b);
      rd_tuser.job        = JOB_W'(job);
      rd_tuser.plane      = PLANE_HARD;
      rd_tuser.read_error = error && (b == 3);
      rd_tlast            = (b == LAST_BEAT);
      @(posedge clk);
      while (rd_tready !== 1'b1) begin
        @(posedge clk);
      end
    end
    @(negedge clk);
    rd_tvalid = 1'b0;
    rd_tlast  = 1'b0;
  endtask

  // Clean port reads of beats 0 to 64, the last one freeing the slot. The
  // model drives at the falling edge, so a take seen there happens at the
  // next rising edge.
  task automatic read_clean(input logic [SLOT_W-1:0] slot);
    int b;
    b = 0;
    while (b < HOST_BEATS) begin
      @(negedge clk);
      st_req[0]   = 1'b1;
      st_slot[0]  = slot;
      st_plane[0] = PLANE_HARD;
      st_beat[0]  = BEAT_IDX_W'(b);
      st_last[0]  = (b == HOST_BEATS - 1);
      st_rel[0]   = (b == HOST_BEATS - 1);
      if (st_gnt[0] === 1'b1) begin
        b = b + 1;
      end
    end
    @(negedge clk);
    st_req[0] = 1'b0;
    st_last[0] = 1'b0;
    st_rel[0] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    rd_tvalid     = 1'bx;
    rd_tdata      = 'x;
    rd_tuser      = 'x;
    rd_tlast      = 1'bx;
    ctx_valid     = 1'bx;
    ctx_ended     = 1'bx;
    ctx_job       = 'x;
    ctx_info      = 'x;
    st_req        = 'x;
    for (int p = 0; p < 2; p++) begin
      st_slot[p]  = 'x;
      st_plane[p] = plane_e'('x);
      st_beat[p]  = 'x;
    end
    st_last       = 'x;
    st_rel        = 'x;
    seq_rel_valid = 1'bx;
    seq_rel_slot  = 'x;
    out_rel_valid = 1'bx;
    out_rel_slot  = 'x;
  endtask

  task automatic drive_reset();
    rd_tvalid     <= 1'b0;
    rd_tdata      <= '0;
    rd_tuser      <= '0;
    rd_tlast      <= 1'b0;
    ctx_valid     <= 1'b0;
    ctx_ended     <= 1'b0;
    ctx_job       <= '0;
    ctx_info      <= '0;
    st_req        <= '0;
    for (int p = 0; p < 2; p++) begin
      st_slot[p]  <= '0;
      st_plane[p] <= PLANE_HARD;
      st_beat[p]  <= '0;
    end
    st_last       <= '0;
    st_rel        <= '0;
    seq_rel_valid <= 1'b0;
    seq_rel_slot  <= '0;
    out_rel_valid <= 1'b0;
    out_rel_slot  <= '0;
  endtask

  // Slot credits come in the first cycles after reset, so the idle check
  // follows them
  task automatic check_idle();
    check((beat_valid === 1'b0) && (arr_valid === 1'b0), "beat or arrival with no plane sent");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int waited;
    int normal_before;

    beats_out     = 0;
    beat_errors   = 0;
    arrivals      = 0;
    fail_arrivals = 0;
    reads_back    = 0;
    read_errors   = 0;
    expect_beat   = 0;
    good_slot     = '0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      credits[p] = 0;
    end

    reset();
    @(posedge clk);

    // Credits of every slot after reset, one of each pool a cycle
    watch  = 1'b1;
    waited = 0;
    while ((waited < CREDIT_WAIT) && ((credits[POOL_NORMAL] < NORMAL_SLOTS) || (
           credits[POOL_SOFT] < SOFT_SLOTS) || (credits[POOL_REBUILD] < REBUILD_SLOTS))) begin
      @(posedge clk);
      waited = waited + 1;
    end
    idle_after_reset();
    check((credits[POOL_NORMAL] == NORMAL_SLOTS) && (credits[POOL_SOFT] == SOFT_SLOTS) && (
          credits[POOL_REBUILD] == REBUILD_SLOTS), $sformatf(
          "credits after reset %0d, %0d, %0d",
          credits[POOL_NORMAL],
          credits[POOL_SOFT],
          credits[POOL_REBUILD]
          ));
    check((beats_out == 0) && (arrivals == 0), "activity after reset");

    // A hard plane passes to the precheck stream and reads back on the clean port
    write_ctx(GOOD_JOB);
    send_plane(GOOD_JOB, 1'b0);
    repeat (IDLE_CYCLES) @(posedge clk);
    check(beats_out == CW_BEATS, $sformatf("%0d beats to the precheck", beats_out));
    check(beat_errors == 0, $sformatf("%0d precheck beats differ from the plane", beat_errors));
    normal_before = credits[POOL_NORMAL];
    read_clean(good_slot);
    waited = 0;
    while ((reads_back < HOST_BEATS) && (waited < READ_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (IDLE_CYCLES) @(posedge clk);
    check(reads_back == HOST_BEATS, $sformatf("%0d clean beats read back", reads_back));
    check(read_errors == 0, $sformatf("%0d clean beats differ from the plane", read_errors));
    check(credits[POOL_NORMAL] == normal_before + 1, $sformatf(
          "%0d normal credits after the slot was freed", credits[POOL_NORMAL] - normal_before));

    // A plane with a read error reports a failed read
    write_ctx(FAILED_JOB);
    send_plane(FAILED_JOB, 1'b1);
    repeat (IDLE_CYCLES) @(posedge clk);
    check(fail_arrivals == 1, $sformatf("%0d failed-read arrivals", fail_arrivals));

    $display("%0d beats to the precheck, %0d clean beats read, %0d arrivals", beats_out,
             reads_back, arrivals);
    finish_bench();
  end

endmodule
