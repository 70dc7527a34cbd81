// =============================================================================
// tb_gate_out.sv : eu_out netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_out;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int READ_LATENCY = SLOT_RD_LAT + 1;
  localparam int COMPLETION_WAIT = 1_000;
  localparam int WATCHDOG = 6_000;
  localparam int MAX_OPEN = 16;

  `include "eu_gate_unit.svh"

  // A status completion of job 3, then a clean bypass of job 4 from slot 7
  localparam int STATUS_JOB = 3;
  localparam logic [TAG_W-1:0] STATUS_TAG = 16'hA5C3;
  localparam int CLEAN_JOB = 4;
  localparam int CLEAN_SLOT = 7;
  localparam logic [TAG_W-1:0] CLEAN_TAG = 16'h1E2D;
  localparam logic [ITER_W-1:0] STATUS_ITERATIONS = ITER_W'(20);

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------

  logic                         verdict_valid;
  logic         [  JOB_W-1:0] verdict_job;
  logic         [ SLOT_W-1:0] verdict_slot;
  verdict_e                     verdict_kind;
  logic         [WEIGHT_W-1:0] verdict_weight;

  logic                         ctx_valid;
  logic                         ctx_ended;
  logic         [  JOB_W-1:0] ctx_job;
  eu_ctx_t                      ctx_info;

  logic                         rd_req;
  logic         [ SLOT_W-1:0] rd_slot;
  plane_e                       rd_plane;
  logic         [BEAT_IDX_W-1:0] rd_beat;
  logic                         rd_last;
  logic                         rd_rel;
  logic                         rd_gnt;
  logic                         rd_rvalid;
  logic         [ BEAT_W-1:0] rd_rdata;

  logic                         rel_valid;
  logic         [ SLOT_W-1:0] rel_slot;

  logic                         dec_valid;
  logic                         dec_ready;
  logic                         dec_hdr;
  logic         [  JOB_W-1:0] dec_job;
  logic                         dec_ok;
  path_e                        dec_path;
  logic         [ ITER_W-1:0] dec_iterations;
  logic         [ CORR_W-1:0] dec_corrected;
  logic         [ BEAT_W-1:0] dec_data;
  logic                         dec_last;

  logic                         st_valid;
  logic                         st_ready;
  logic         [  JOB_W-1:0] st_job;
  outcome_e                     st_outcome;
  path_e                        st_path;
  logic         [ ITER_W-1:0] st_iterations;

  logic                         clr_valid;
  logic         [  JOB_W-1:0] clr_job;

  logic                         note_valid;
  logic                         note_ready;
  logic         [  JOB_W-1:0] note_job;
  note_src_e                    note_source;
  note_result_e                 note_result;
  logic         [ ITER_W-1:0] note_iterations;

  logic                         mb_valid;
  logic                         mb_ready;
  logic         [  JOB_W-1:0] mb_job;
  logic         [  JOB_W-1:0] mb_parent;
  logic         [  ACC_W-1:0] mb_acc;
  logic         [ BEAT_W-1:0] mb_data;
  logic                         mb_last;

  logic                         host_tvalid;
  logic                         host_tready;
  logic         [ BEAT_W-1:0] host_tdata;
  logic         [  TAG_W-1:0] host_tid;
  eu_status_t                   host_tuser;
  logic                         host_tlast;
  eu_out_evt_t                  evt;
  eu_out_stat_t                 stat;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_out u_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .\verdict.valid        (verdict_valid),
      .\verdict.job          (verdict_job),
      .\verdict.slot         (verdict_slot),
      .\verdict.verdict      (verdict_kind),
      .\verdict.weight       (verdict_weight),
      .\ctx.valid            (ctx_valid),
      .\ctx.ended            (ctx_ended),
      .\ctx.job              (ctx_job),
      .\ctx.info             (ctx_info),
      .\clean_rd.req         (rd_req),
      .\clean_rd.slot        (rd_slot),
      .\clean_rd.plane       (rd_plane),
      .\clean_rd.beat        (rd_beat),
      .\clean_rd.last        (rd_last),
      .\clean_rd.rel         (rd_rel),
      .\clean_rd.gnt         (rd_gnt),
      .\clean_rd.rvalid      (rd_rvalid),
      .\clean_rd.rdata       (rd_rdata),
      .\rel.valid            (rel_valid),
      .\rel.slot             (rel_slot),
      .\dec.valid            (dec_valid),
      .\dec.ready            (dec_ready),
      .\dec.hdr              (dec_hdr),
      .\dec.job              (dec_job),
      .\dec.ok               (dec_ok),
      .\dec.path             (dec_path),
      .\dec.iterations       (dec_iterations),
      .\dec.corrected        (dec_corrected),
      .\dec.data             (dec_data),
      .\dec.last             (dec_last),
      .\status_req.valid     (st_valid),
      .\status_req.ready     (st_ready),
      .\status_req.job       (st_job),
      .\status_req.outcome   (st_outcome),
      .\status_req.path      (st_path),
      .\status_req.iterations (st_iterations),
      .\gate_clr.valid       (clr_valid),
      .\gate_clr.job         (clr_job),
      .\note.valid           (note_valid),
      .\note.ready           (note_ready),
      .\note.job             (note_job),
      .\note.source          (note_source),
      .\note.result          (note_result),
      .\note.iterations      (note_iterations),
      .\member.valid         (mb_valid),
      .\member.ready         (mb_ready),
      .\member.job           (mb_job),
      .\member.parent        (mb_parent),
      .\member.acc           (mb_acc),
      .\member.data          (mb_data),
      .\member.last          (mb_last),
      .host_tvalid           (host_tvalid),
      .host_tready           (host_tready),
      .host_tdata            (host_tdata),
      .host_tid              (host_tid),
      .host_tuser            (host_tuser),
      .host_tlast            (host_tlast),
      .evt                   (evt),
      .stat                  (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control output, and the payload of each port while it is valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(rd_req) && !$isunknown(rel_valid) && !$isunknown(dec_ready) && !$isunknown(
          st_ready), $sformatf(
          "%s: clean_rd.req %b, rel.valid %b, dec.ready %b, status_req.ready %b",
          phase,
          rd_req,
          rel_valid,
          dec_ready,
          st_ready
          ));
    check_x(!$isunknown(note_valid) && !$isunknown(mb_valid) && !$isunknown(host_tvalid), $sformatf(
          "%s: note.valid %b, member.valid %b, host_tvalid %b",
          phase,
          note_valid,
          mb_valid,
          host_tvalid
          ));
    check_x(!$isunknown(evt) && !$isunknown(stat), $sformatf("%s: evt %b, stat %b", phase, evt,
                                                             stat));
    if (rd_req === 1'b1) begin
      check_x(!$isunknown(rd_slot) && !$isunknown(rd_plane) && !$isunknown(rd_beat) && !$isunknown(
            rd_last) && !$isunknown(rd_rel), {phase, ": clean read fields unknown"});
    end
    if (rel_valid === 1'b1) begin
      check_x(!$isunknown(rel_slot), {phase, ": rel.slot unknown"});
    end
    if (note_valid === 1'b1) begin
      check_x(!$isunknown(note_job) && !$isunknown(note_source) && !$isunknown(note_result
            ) && !$isunknown(note_iterations), {phase, ": note fields unknown"});
    end
    if (mb_valid === 1'b1) begin
      check_x(!$isunknown(mb_last) && !$isunknown(mb_parent) && !$isunknown(mb_acc), {
            phase, ": member beat flags unknown"});
    end
    if (host_tvalid === 1'b1) begin
      check_x(!$isunknown(host_tlast) && !$isunknown(host_tid) && !$isunknown(host_tuser),
              $sformatf("%s: host tlast %b tid %h tuser %h", phase, host_tlast, host_tid,
                        host_tuser));
    end
  endtask

  // Hard plane data of the store, a fixed function of slot and beat
  function automatic logic [BEAT_W-1:0] plane_data(input logic [SLOT_W-1:0] slot,
                                                   input logic [BEAT_IDX_W-1:0] beat);
    logic [BEAT_W-1:0] data;
    logic [31:0] word;
    for (int w = 0; w < BEAT_W; w += 32) begin
      word = {slot, beat, 8'(w / 32), 11'd5} * 32'd2654435761;
      data[w+:32] = word ^ (word >> 15);
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot store model
  // ---------------------------------------------------------------------------
  // Grants every read and returns it READ_LATENCY cycles later, in order. The
  // model drives at the falling edge, so a take seen there happens at the next
  // rising edge.
  int                reads;
  int                releases;
  int                open_count;
  int                due       [MAX_OPEN];
  logic [BEAT_W-1:0] open_data [MAX_OPEN];

  always @(negedge clk) begin
    if (watch) begin
      rd_rvalid = 1'b0;
      if ((open_count != 0) && (cycle >= due[0])) begin
        rd_rvalid = 1'b1;
        rd_rdata  = open_data[0];
        for (int i = 1; i < MAX_OPEN; i++) begin
          due[i-1]       = due[i];
          open_data[i-1] = open_data[i];
        end
        open_count = open_count - 1;
      end
      if ((rd_req === 1'b1) && (rd_gnt === 1'b1)) begin
        check((rd_slot == SLOT_W'(CLEAN_SLOT)) && (rd_plane == PLANE_HARD), $sformatf(
              "clean read of slot %0d plane %0d", rd_slot, rd_plane));
        check(open_count < MAX_OPEN, "more reads open than the model holds");
        if (open_count < MAX_OPEN) begin
          due[open_count]       = cycle + READ_LATENCY;
          open_data[open_count] = plane_data(rd_slot, rd_beat);
          open_count            = open_count + 1;
        end
        reads    = reads + 1;
        releases = releases + int'(rd_rel === 1'b1);
      end
      releases = releases + int'(rel_valid === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Host and notice watch
  // ---------------------------------------------------------------------------
  int         status_beats;
  int         clean_beats;
  int         data_errors;
  int         clean_lasts;
  int         notes        [MAX_JOBS];
  eu_status_t status_user;
  eu_status_t clean_user;

  always @(negedge clk) begin
    if (watch) begin
      if ((host_tvalid === 1'b1) && (host_tready === 1'b1)) begin
        if (host_tid === STATUS_TAG) begin
          status_beats = status_beats + 1;
          check(host_tlast === 1'b1, "status beat without tlast");
          status_user = host_tuser;
        end else if (host_tid === CLEAN_TAG) begin
          if ((clean_beats < USER_BEATS) && (host_tdata !== plane_data(
                  SLOT_W'(CLEAN_SLOT), BEAT_IDX_W'(clean_beats)))) begin
            data_errors = data_errors + 1;
          end
          check(host_tlast === (clean_beats == HOST_BEATS - 1), $sformatf(
                "tlast %b on clean beat %0d", host_tlast, clean_beats));
          if (host_tlast === 1'b1) begin
            clean_user  = host_tuser;
            clean_lasts = clean_lasts + 1;
          end else begin
            check(host_tuser === '0, $sformatf("tuser %h before the last beat", host_tuser));
          end
          clean_beats = clean_beats + 1;
        end else begin
          check(1'b0, $sformatf("host beat with tid %h", host_tid));
        end
      end
      if ((note_valid === 1'b1) && (note_ready === 1'b1)) begin
        notes[note_job] = notes[note_job] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic write_ctx(input int job, input logic [TAG_W-1:0] tag);
    @(negedge clk);
    ctx_valid         = 1'b1;
    ctx_ended         = 1'b0;
    ctx_job           = JOB_W'(job);
    ctx_info.pool     = POOL_NORMAL;
    ctx_info.sensings = 1'b0;
    ctx_info.dest     = DEST_HOST;
    ctx_info.tag      = tag;
    ctx_info.retries  = '0;
    @(negedge clk);
    ctx_valid = 1'b0;
  endtask

  // Waits for the last host beat of a completion and its notice
  task automatic wait_completion(input int job, input logic [TAG_W-1:0] tag);
    int waited;
    waited = 0;
    while (((notes[job] == 0) || ((tag == STATUS_TAG) ? (status_beats == 0) : (clean_lasts == 0
            ))) && (waited < COMPLETION_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (IDLE_CYCLES) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    verdict_valid  = 1'bx;
    verdict_job    = 'x;
    verdict_slot   = 'x;
    verdict_kind   = verdict_e'('x);
    verdict_weight = 'x;
    ctx_valid      = 1'bx;
    ctx_ended      = 1'bx;
    ctx_job        = 'x;
    ctx_info       = 'x;
    rd_gnt         = 1'bx;
    rd_rvalid      = 1'bx;
    rd_rdata       = 'x;
    dec_valid      = 1'bx;
    dec_hdr        = 1'bx;
    dec_job        = 'x;
    dec_ok         = 1'bx;
    dec_path       = path_e'('x);
    dec_iterations = 'x;
    dec_corrected  = 'x;
    dec_data       = 'x;
    dec_last       = 1'bx;
    st_valid       = 1'bx;
    st_job         = 'x;
    st_outcome     = outcome_e'('x);
    st_path        = path_e'('x);
    st_iterations  = 'x;
    clr_valid      = 1'bx;
    clr_job        = 'x;
    note_ready     = 1'bx;
    mb_ready       = 1'bx;
    host_tready    = 1'bx;
  endtask

  task automatic drive_reset();
    verdict_valid  <= 1'b0;
    verdict_job    <= '0;
    verdict_slot   <= '0;
    verdict_kind   <= VERDICT_CLEAN;
    verdict_weight <= '0;
    ctx_valid      <= 1'b0;
    ctx_ended      <= 1'b0;
    ctx_job        <= '0;
    ctx_info       <= '0;
    rd_gnt         <= 1'b0;
    rd_rvalid      <= 1'b0;
    rd_rdata       <= '0;
    dec_valid      <= 1'b0;
    dec_hdr        <= 1'b0;
    dec_job        <= '0;
    dec_ok         <= 1'b0;
    dec_path       <= PATH_BF;
    dec_iterations <= '0;
    dec_corrected  <= '0;
    dec_data       <= '0;
    dec_last       <= 1'b0;
    st_valid       <= 1'b0;
    st_job         <= '0;
    st_outcome     <= OUTCOME_CLEAN;
    st_path        <= PATH_BYPASS;
    st_iterations  <= '0;
    clr_valid      <= 1'b0;
    clr_job        <= '0;
    note_ready     <= 1'b0;
    mb_ready       <= 1'b0;
    host_tready    <= 1'b0;
  endtask

  task automatic check_idle();
    check((rd_req === 1'b0) && (rel_valid === 1'b0) && (note_valid === 1'b0) && (
          mb_valid === 1'b0) && (host_tvalid === 1'b0), "activity after reset");
    check(evt === '0, $sformatf("event %b after reset", evt));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    reads        = 0;
    releases     = 0;
    open_count   = 0;
    status_beats = 0;
    clean_beats  = 0;
    clean_lasts  = 0;
    data_errors  = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      notes[j] = 0;
    end

    reset();
    idle_after_reset();

    watch = 1'b1;
    @(negedge clk);
    rd_gnt      = 1'b1;
    note_ready  = 1'b1;
    mb_ready    = 1'b1;
    host_tready = 1'b1;

    // Status completion, one beat with the requested outcome
    write_ctx(STATUS_JOB, STATUS_TAG);
    @(negedge clk);
    st_valid      = 1'b1;
    st_job        = JOB_W'(STATUS_JOB);
    st_outcome    = OUTCOME_UNCORRECTABLE;
    st_path       = PATH_MS;
    st_iterations = STATUS_ITERATIONS;
    @(posedge clk);
    while (st_ready !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    st_valid = 1'b0;
    wait_completion(STATUS_JOB, STATUS_TAG);
    check(status_beats == 1, $sformatf("%0d status beats", status_beats));
    check((status_user.outcome === OUTCOME_UNCORRECTABLE) && (status_user.path === PATH_MS), $sformatf(
          "status tuser %h", status_user));
    check(notes[STATUS_JOB] == 1, $sformatf("%0d notices for the status job", notes[STATUS_JOB]));

    // Clean bypass, 65 beats read from the slot and released
    write_ctx(CLEAN_JOB, CLEAN_TAG);
    @(negedge clk);
    verdict_valid  = 1'b1;
    verdict_job    = JOB_W'(CLEAN_JOB);
    verdict_slot   = SLOT_W'(CLEAN_SLOT);
    verdict_kind   = VERDICT_CLEAN;
    verdict_weight = '0;
    @(negedge clk);
    verdict_valid = 1'b0;
    wait_completion(CLEAN_JOB, CLEAN_TAG);
    check(clean_beats == HOST_BEATS, $sformatf("%0d clean beats", clean_beats));
    check(clean_lasts == 1, $sformatf("%0d clean last beats", clean_lasts));
    check(data_errors == 0, $sformatf("%0d clean beats differ from the slot", data_errors));
    check(clean_user === '0, $sformatf("clean tuser %h", clean_user));
    check(notes[CLEAN_JOB] == 1, $sformatf("%0d notices for the clean job", notes[CLEAN_JOB]));
    check(releases >= 1, "slot of the clean job not released");
    check(open_count == 0, $sformatf("%0d reads not returned", open_count));

    $display("%0d clean reads, %0d releases", reads, releases);
    finish_bench();
  end

endmodule
