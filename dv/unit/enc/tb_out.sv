// =============================================================================
// tb_out.sv : eu_out completions against a transaction scoreboard
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"
`include "dv/unit/lib/eu_unit_store.svh"

module tb_out
  import eu_pkg::*;
#(
    parameter int NUM_SECTIONS = 4
);

  localparam int NUM_JOBS = 256;
  localparam int HALF = BEAT_W / 2;

  // A decoded completion waits for at most one clean completion and then its
  // own turn, each about 72 cycles at 90 % host acceptance
  localparam int OTHER_WAIT_MAX = 400;

  typedef struct {
    logic [BEAT_W-1:0] data;
    eu_status_t        user;
    logic              last;
  } host_beat_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [JOB_W-1:0]  parent;
    logic [ACC_W-1:0]  acc;
    logic              last;
  } member_beat_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    note_src_e         src;
    note_result_e      result;
    logic [ITER_W-1:0] iterations;
  } note_key_t;

  logic                      clk;
  logic                      rst_n;
  logic                      host_tvalid;
  logic                      host_tready;
  logic         [BEAT_W-1:0] host_tdata;
  logic         [ TAG_W-1:0] host_tid;
  eu_status_t                host_tuser;
  logic                      host_tlast;
  eu_out_evt_t               evt;
  eu_out_stat_t              stat;

  eu_verdict_if verdict ();
  eu_ctx_if ctx ();
  eu_slot_rd_if clean_rd ();
  eu_slot_rel_if out_rel ();
  eu_dec_res_if dec ();
  eu_status_req_if status_req ();
  eu_gate_clr_if gate_clr ();
  eu_note_if note ();
  eu_member_beat_if member ();

  eu_out #(
      .NUM_JOBS    (NUM_JOBS),
      .NUM_SECTIONS(NUM_SECTIONS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .verdict    (verdict),
      .ctx        (ctx),
      .clean_rd   (clean_rd),
      .rel        (out_rel),
      .dec        (dec),
      .status_req (status_req),
      .gate_clr   (gate_clr),
      .note       (note),
      .member     (member),
      .host_tvalid(host_tvalid),
      .host_tready(host_tready),
      .host_tdata (host_tdata),
      .host_tid   (host_tid),
      .host_tuser (host_tuser),
      .host_tlast (host_tlast),
      .evt        (evt),
      .stat       (stat)
  );

  `EU_UNIT_CLOCK(clk)

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  host_beat_t                 expect_beats              [int]        [$];
  int                         expect_notes              [note_key_t];
  logic         [  TAG_W-1:0] job_tag                   [  NUM_JOBS];
  logic         [RETRY_W-1:0] job_retries               [  NUM_JOBS];
  dest_e                      job_dest                  [  NUM_JOBS];
  member_beat_t               expect_member             [int]        [$];
  int                         member_pct = 100;
  int                         member_beats = 0;
  int                         member_packets = 0;
  int                         expect_member_packets = 0;
  int                         passed = 0;
  int                         failed = 0;
  int                         errors = 0;
  int                         cycle = 0;
  int                         gnt_pct = 100;
  int                         dec_gap_pct = 20;
  int                         header_wait = 0;
  bit                         header_fields_once = 1'b0;
  int                         note_pct = -1;
  int                         ready_pct = 100;
  int                         slot_rels = 0;
  int                         out_rels = 0;
  int                         expect_slot_rels = 0;
  int                         expect_out_rels = 0;
  int                         miscorrections = 0;
  int                         dec_fails = 0;
  int                         dups = 0;
  int                         completions = 0;
  int                         expect_miscorrections = 0;
  int                         rebuild_guards = 0;
  int                         expect_rebuild_guards = 0;
  int                         expect_dec_fails = 0;
  int                         expect_dups = 0;
  int                         expect_completions = 0;
  int                         notes_seen = 0;
  int                         first_beat_cycle = -1;
  int                         last_beat_cycle = -1;
  int                         watch_tag = -1;
  int                         done_cycle                [int];

  function automatic logic [BEAT_W-1:0] slot_pattern(int slot, int beat);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[word*32+:32] = (32'(slot) * 32'h9E37_79B1) ^ (32'(beat) * 32'h85EB_CA77) ^
          (32'(word) * 32'hC2B2_AE3D) ^ 32'h2718_2818;
    end
    return data;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      beat[word*32+:32] = $urandom();
    end
    return beat;
  endfunction

  function automatic logic [15:0] crc_over(logic [15:0] crc, logic [BEAT_W-1:0] bits, int first,
                                           int count);
    logic feedback;
    for (int i = first; i < first + count; i++) begin
      feedback = crc[15] ^ bits[i];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0);
    end
    return crc;
  endfunction

  task automatic expect_note(input int job, input note_src_e src, input note_result_e result,
                             input int iterations, input int corrected);
    note_key_t key;
    key = '{JOB_W'(job), src, result, ITER_W'(iterations)};
    if (expect_notes.exists(key)) begin
      expect_notes[key]++;
    end else begin
      expect_notes[key] = 1;
    end
  endtask

  task automatic expect_completion(input int tag, input host_beat_t beats[$]);
    foreach (beats[i]) begin
      expect_beats[tag].push_back(beats[i]);
    end
    expect_completions++;
  endtask

  function automatic eu_status_t status_of(outcome_e outcome, path_e path, int retries,
                                           int iterations, int corrected);
    eu_status_t status;
    status            = '0;
    status.outcome    = outcome;
    status.path       = path;
    status.retries    = RETRY_W'(retries);
    status.iterations = ITER_W'(iterations);
    status.corrected  = CORR_W'(corrected);
    return status;
  endfunction

  // Longest time from a send to the last host beat of its job
  function automatic int longest_wait(int sent_cycle[int]);
    int worst = 0;
    foreach (sent_cycle[job]) begin
      int waited;
      waited = done_cycle.exists(int'(job_tag[job])) ?
          done_cycle[int'(job_tag[job])] - sent_cycle[job] : cycle;
      worst = (waited > worst) ? waited : worst;
    end
    return worst;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot store model
  // ---------------------------------------------------------------------------
  // The store model drives at the rising edge, unlike the other processes
  // here. The device sees the same ready and data at every rising edge.
  // verilator lint_off BLKSEQ
  `EU_UNIT_STORE(clk, rst_n, clean_rd, gnt_pct, slot_pattern(int'(clean_rd.slot), int'(clean_rd.beat)))
  // verilator lint_on BLKSEQ

  // Release counts
  // Every other process drives at the falling edge and samples one step
  // later, so a sampled valid and ready pair is the transfer of the next
  // rising edge.
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (rst_n && clean_rd.req && clean_rd.gnt && clean_rd.rel) begin
        slot_rels++;
      end
      if (rst_n && out_rel.valid) begin
        out_rels++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host and notice monitors
  // ---------------------------------------------------------------------------
  initial begin
    host_tready = 1'b0;
    note.ready  = 1'b0;
    forever begin
      @(negedge clk);
      cycle++;
      host_tready  = ($urandom_range(99) < ready_pct);
      note.ready   = ($urandom_range(99) < ((note_pct >= 0) ? note_pct : ready_pct));
      member.ready = ($urandom_range(99) < member_pct);
      #1;
      if (rst_n && member.valid && member.ready) begin
        member_beats++;
        if (!expect_member.exists(
                int'(member.job)
            ) || expect_member[int'(member.job)].size() == 0) begin
          $display("cycle %0d: unexpected member beat for job %0d", cycle, member.job);
          errors++;
        end else begin
          if (member.data !== expect_member[int'(member.job)][0].data ||
              member.parent !== expect_member[int'(member.job)][0].parent ||
              member.acc !== expect_member[int'(member.job)][0].acc ||
              member.last !== expect_member[int'(member.job)][0].last) begin
            if (errors < 10) begin
              $display("cycle %0d: member beat mismatch for job %0d (parent %0d acc %0d last %0b)",
                       cycle, member.job, member.parent, member.acc, member.last);
            end
            errors++;
          end
          void'(expect_member[int'(member.job)].pop_front());
        end
        if (member.last) begin
          member_packets++;
        end
      end
      if (rst_n && host_tvalid && host_tready) begin
        if (int'(host_tid) == watch_tag) begin
          if (first_beat_cycle < 0) begin
            first_beat_cycle = cycle;
          end
          last_beat_cycle = cycle;
        end
        if (!expect_beats.exists(int'(host_tid)) || expect_beats[int'(host_tid)].size() == 0) begin
          $display("cycle %0d: unexpected host beat for tag %0h", cycle, host_tid);
          errors++;
        end else begin
          if (host_tdata !== expect_beats[int'(host_tid)][0].data ||
              host_tuser !== expect_beats[int'(host_tid)][0].user ||
              host_tlast !== expect_beats[int'(host_tid)][0].last) begin
            if (errors < 10) begin
              $display(
                  "cycle %0d: host beat mismatch for tag %0h (last %0b user %0h, expected %0b %0h)",
                  cycle, host_tid, host_tlast, host_tuser, expect_beats[int'(host_tid)][0].last,
                  expect_beats[int'(host_tid)][0].user);
            end
            errors++;
          end
          void'(expect_beats[int'(host_tid)].pop_front());
        end
        if (host_tlast) begin
          completions++;
          done_cycle[int'(host_tid)] = cycle;
        end
      end
      if (rst_n && note.valid && note.ready) begin
        note_key_t key;
        key = '{note.job, note.source, note.result, note.iterations};
        notes_seen++;
        if (!expect_notes.exists(key) || expect_notes[key] == 0) begin
          $display("cycle %0d: unexpected notice job %0d src %0d result %0d", cycle, note.job,
                   note.source, note.result);
          errors++;
        end else begin
          expect_notes[key]--;
        end
      end
      if (rst_n) begin
        miscorrections += int'(evt.miscorrection);
        rebuild_guards += int'(evt.rebuild_guard);
        dec_fails += int'(evt.dec_fail);
        dups += int'(evt.dup_claim);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // A member job carries its parent and accumulator in the low tag bits
  task automatic write_ctx(input int job, input dest_e dest, input bit ended = 1'b0);
    if (!ended) begin
      job_tag[job]     = TAG_W'($urandom());
      job_retries[job] = RETRY_W'($urandom_range(8));
      if (dest == DEST_MEMBER) begin
        job_tag[job] = TAG_W'($urandom_range((1 << (JOB_W + ACC_W)) - 1));
      end
    end
    job_dest[job] = dest;
    @(negedge clk);
    ctx.valid        = 1'b1;
    ctx.ended        = ended;
    ctx.job          = JOB_W'(job);
    ctx.info         = '0;
    ctx.info.dest    = dest;
    ctx.info.tag     = job_tag[job];
    ctx.info.retries = job_retries[job];
    @(posedge clk);
    #1;
    ctx.valid = 1'b0;
  endtask

  // A clean verdict; win says whether the gate is expected to take it
  task automatic send_clean(input int job, input int slot, input bit host, input bit win);
    host_beat_t beats[$];
    host_beat_t beat;
    @(negedge clk);
    verdict.valid   = 1'b1;
    verdict.job     = JOB_W'(job);
    verdict.slot    = SLOT_W'(slot);
    verdict.verdict = VERDICT_CLEAN;
    @(posedge clk);
    #1;
    verdict.valid = 1'b0;
    if (!host) begin
      return;
    end
    if (win) begin
      for (int b = 0; b < HOST_BEATS; b++) begin
        beat.data = slot_pattern(slot, b);
        beat.last = (b == META_BEAT);
        beat.user = beat.last ? status_of(OUTCOME_CLEAN, PATH_BYPASS, job_retries[job], 0, 0) : '0;
        if (beat.last) begin
          beat.data[BEAT_W-1:META_W] = '0;
        end
        beats.push_back(beat);
      end
      expect_completion(job_tag[job], beats);
      expect_note(job, NOTE_BYPASS, NOTE_DONE, 0, 0);
      expect_slot_rels++;
    end else begin
      expect_note(job, NOTE_BYPASS, NOTE_LOST, 0, 0);
      expect_out_rels++;
      expect_dups++;
    end
  endtask

  task automatic dec_beat(input bit hdr, input int job, input bit ok, input path_e path,
                          input int iterations, input int corrected, input logic [BEAT_W-1:0] data,
                          input bit last);
    while ($urandom_range(
        99
    ) < dec_gap_pct) begin
      @(negedge clk);
    end
    if (hdr) repeat (header_wait) @(negedge clk);
    @(negedge clk);
    dec.valid      = 1'b1;
    dec.hdr        = hdr;
    dec.job        = JOB_W'(job);
    dec.ok         = ok;
    dec.path       = path;
    dec.iterations = ITER_W'(iterations);
    dec.corrected  = CORR_W'(corrected);
    dec.data       = data;
    dec.last       = last;
    // Only the header carries iterations and corrected bits
    if (header_fields_once && !hdr) begin
      dec.iterations = ITER_W'($urandom());
      dec.corrected  = CORR_W'($urandom());
    end
    #1;
    while (!dec.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    dec.valid = 1'b0;
  endtask

  // kind 0: good result, 1: CRC mismatch, 2: decoder failure. A rebuilt
  // codeword has no iterations or corrected bits.
  task automatic send_result(input int job, input int kind, input bit win,
                             input path_e path = PATH_BF);
    logic       [BEAT_W-1:0] sys        [HOST_BEATS];
    logic       [      15:0] crc_a;
    logic       [      15:0] crc_b;
    host_beat_t              beats      [         $];
    host_beat_t              beat;
    int                      iterations;
    int                      corrected;
    int                      flip_beat;
    int                      flip_lane;
    iterations = (path == PATH_REBUILD) ? 0 : $urandom_range(1, 40);
    corrected  = (path == PATH_REBUILD) ? 0 : $urandom_range(1, 500);
    if (kind == 2) begin
      dec_beat(1'b1, job, 1'b0, path, iterations, corrected, '0, 1'b1);
      expect_note(job, NOTE_DECODE, NOTE_DEC_FAIL, iterations, corrected);
      expect_dec_fails++;
      return;
    end
    for (int b = 0; b < HOST_BEATS; b++) begin
      sys[b] = random_beat();
    end
    // Column 129 in the upper half of beat 64 is outside both CRCs
    sys[64][BEAT_W-1:HALF] = random_beat();
    crc_a = CRC_INIT;
    crc_b = CRC_INIT;
    for (int b = 0; b < 32; b++) begin
      crc_a = crc_over(crc_a, sys[b], 0, BEAT_W);
      crc_b = crc_over(crc_b, sys[b+32], 0, BEAT_W);
    end
    sys[64][CRC_A_LSB+:16] = crc_over(crc_a, sys[64], META_A_LSB, META_HALF_W);
    sys[64][CRC_B_LSB+:16] = crc_over(crc_b, sys[64], META_B_LSB, META_HALF_W);
    if (kind == 1) begin
      flip_beat = $urandom_range(64);
      flip_lane = $urandom_range(META_W - 1);
      sys[flip_beat][flip_lane] = !sys[flip_beat][flip_lane];
    end
    dec_beat(1'b1, job, 1'b1, path, iterations, corrected, '0, 1'b0);
    for (int b = 0; b < HOST_BEATS; b++) begin
      dec_beat(1'b0, job, 1'b1, path, iterations, corrected, sys[b], b == META_BEAT);
    end
    if (kind == 1) begin
      expect_note(job, NOTE_DECODE, NOTE_GUARD_FAIL, iterations, corrected);
      if (path == PATH_REBUILD) begin
        expect_rebuild_guards++;
      end else begin
        expect_miscorrections++;
      end
    end else if (!win) begin
      expect_note(job, NOTE_DECODE, NOTE_LOST, iterations, corrected);
      expect_dups++;
    end else if (job_dest[job] == DEST_MEMBER) begin
      for (int b = 0; b < HOST_BEATS; b++) begin
        member_beat_t member_beat;
        member_beat.data   = sys[b];
        member_beat.parent = job_tag[job][JOB_W-1:0];
        member_beat.acc    = job_tag[job][JOB_W+:ACC_W];
        member_beat.last   = (b == META_BEAT);
        if (member_beat.last) begin
          member_beat.data[BEAT_W-1:HALF] = '0;
        end
        expect_member[job].push_back(member_beat);
      end
      expect_member_packets++;
      expect_note(job, NOTE_DECODE, NOTE_DONE, iterations, corrected);
    end else begin
      for (int b = 0; b < HOST_BEATS; b++) begin
        beat.data = sys[b];
        beat.last = (b == META_BEAT);
        beat.user = beat.last ?
            status_of(OUTCOME_CORRECTED, path, job_retries[job], iterations, corrected) : '0;
        if (beat.last) begin
          beat.data[BEAT_W-1:META_W] = '0;
        end
        beats.push_back(beat);
      end
      expect_completion(job_tag[job], beats);
      expect_note(job, NOTE_DECODE, NOTE_DONE, iterations, corrected);
    end
  endtask

  task automatic send_status(input int job, input outcome_e outcome, input bit win);
    host_beat_t beats      [$];
    host_beat_t beat;
    int         iterations;
    iterations = $urandom_range(0, 40);
    @(negedge clk);
    status_req.valid      = 1'b1;
    status_req.job        = JOB_W'(job);
    status_req.outcome    = outcome;
    status_req.path       = PATH_BF;
    status_req.iterations = ITER_W'(iterations);
    #1;
    while (!status_req.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    status_req.valid = 1'b0;
    if (win) begin
      beat.data = '0;
      beat.last = 1'b1;
      beat.user = status_of(outcome, PATH_BF, job_retries[job], iterations, 0);
      beats.push_back(beat);
      expect_completion(job_tag[job], beats);
      expect_note(job, NOTE_STATUS, NOTE_DONE, 0, 0);
    end else begin
      expect_note(job, NOTE_STATUS, NOTE_LOST, 0, 0);
      expect_dups++;
    end
  endtask

  task automatic clear_gate(input int job);
    @(negedge clk);
    gate_clr.valid = 1'b1;
    gate_clr.job   = JOB_W'(job);
    @(posedge clk);
    #1;
    gate_clr.valid = 1'b0;
  endtask

  task automatic drain(input int limit);
    int waited;
    int open;
    waited = 0;
    do begin
      open = 0;
      foreach (expect_beats[tag]) begin
        open += expect_beats[tag].size();
      end
      foreach (expect_notes[key]) begin
        open += expect_notes[key];
      end
      foreach (expect_member[job]) begin
        open += expect_member[job].size();
      end
      @(posedge clk);
      waited++;
    end while (open != 0 && waited < limit);
    repeat (20) @(posedge clk);
    check(open == 0, $sformatf("all expected beats and notices arrived (%0d open)", open));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    verdict.valid         = 1'b0;
    verdict.job           = '0;
    verdict.slot          = '0;
    verdict.verdict       = VERDICT_CLEAN;
    verdict.weight        = '0;
    ctx.valid             = 1'b0;
    ctx.ended             = 1'b0;
    ctx.job               = '0;
    ctx.info              = '0;
    dec.valid             = 1'b0;
    dec.hdr               = 1'b0;
    dec.job               = '0;
    dec.ok                = 1'b0;
    dec.path              = PATH_BF;
    dec.iterations        = '0;
    dec.corrected         = '0;
    dec.data              = '0;
    dec.last              = 1'b0;
    status_req.valid      = 1'b0;
    status_req.job        = '0;
    status_req.outcome    = OUTCOME_ERASED;
    status_req.path       = PATH_BYPASS;
    status_req.iterations = '0;
    gate_clr.valid        = 1'b0;
    gate_clr.job          = '0;
    rst_n                 = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Clean latency from the verdict (cycle 4 of the budget)
    write_ctx(1, DEST_HOST);
    repeat (3) @(posedge clk);
    watch_tag = int'(job_tag[1]);
    begin
      int verdict_cycle;
      verdict_cycle = cycle + 1;
      send_clean(1, 5, 1'b1, 1'b1);
      drain(400);
      $display("clean path: first beat at cycle %0d, last at cycle %0d of the budget",
               first_beat_cycle - verdict_cycle + 4, last_beat_cycle - verdict_cycle + 4);
      check(first_beat_cycle - verdict_cycle + 4 <= 11, $sformatf(
            "first clean beat at budget cycle %0d", first_beat_cycle - verdict_cycle + 4));
      check(last_beat_cycle - verdict_cycle + 4 <= 76, $sformatf(
            "last clean beat at budget cycle %0d", last_beat_cycle - verdict_cycle + 4));
    end

    // Same-cycle context write and clean verdict of one job
    fork
      write_ctx(2, DEST_HOST);
      send_clean(2, 6, 1'b1, 1'b1);
    join
    drain(400);

    // Mixed traffic with backpressure
    gnt_pct   = 80;
    ready_pct = 70;
    for (int job = 10; job < 250; job++) begin
      write_ctx(job,
                ((job < 70 && job % 5 == 0) || (job >= 100 && job < 160 && job % 7 == 3)) ?
                DEST_MEMBER : DEST_HOST);
    end
    fork
      for (int job = 10; job < 70; job++) begin
        send_clean(job, job % MAX_SLOTS, job % 5 != 0, 1'b1);
        repeat ($urandom_range(5, 90)) @(posedge clk);
      end
      for (int job = 100; job < 160; job++) begin
        send_result(job, (job % 5 == 1) ? 1 : ((job % 5 == 2) ? 2 : 0), 1'b1);
      end
      for (int job = 200; job < 250; job++) begin
        send_status(job, (job % 3 == 0) ? OUTCOME_DEADLINE : OUTCOME_UNCORRECTABLE, 1'b1);
        repeat ($urandom_range(0, 30)) @(posedge clk);
      end
    join
    drain(40000);

    // Late claims on completed jobs lose
    fork
      for (int job = 11; job < 20; job++) begin
        if (job % 5 != 0) begin
          send_clean(job, job, 1'b1, 1'b0);
          repeat (10) @(posedge clk);
        end
      end
      for (int job = 100; job < 115; job++) begin
        if (job % 5 == 0 || job % 5 == 3) begin
          send_result(job, 0, 1'b0);
        end
      end
      for (int job = 200; job < 220; job++) begin
        send_status(job, OUTCOME_DEADLINE, 1'b0);
      end
    join
    drain(20000);

    // Cleared jobs complete again
    for (int job = 200; job < 210; job++) begin
      clear_gate(job);
      write_ctx(job, DEST_HOST);
    end
    for (int job = 200; job < 210; job++) begin
      if (job % 2 == 0) begin
        send_status(job, OUTCOME_ERASED, 1'b1);
      end else begin
        send_clean(job, job % MAX_SLOTS, 1'b1, 1'b1);
      end
    end
    drain(20000);

    // Clean traffic at the input rate against a 90 % host, with decoded and
    // status completions that must not starve
    begin
      int sent_cycle[int];
      int worst;
      gnt_pct   = 100;
      ready_pct = 90;
      for (int job = 20; job < 60; job++) begin
        clear_gate(job);
        write_ctx(job, DEST_HOST);
      end
      for (int job = 120; job < 130; job++) begin
        clear_gate(job);
        write_ctx(job, DEST_HOST);
      end
      for (int job = 220; job < 230; job++) begin
        clear_gate(job);
        write_ctx(job, DEST_HOST);
      end
      fork
        for (int job = 20; job < 60; job++) begin
          send_clean(job, job % MAX_SLOTS, 1'b1, 1'b1);
          repeat (CW_BEATS - 1) @(posedge clk);
        end
        begin
          repeat (200) @(posedge clk);
          for (int job = 120; job < 130; job++) begin
            send_result(job, 0, 1'b1);
            sent_cycle[job] = cycle;
            repeat (250) @(posedge clk);
          end
        end
        begin
          repeat (300) @(posedge clk);
          for (int job = 220; job < 230; job++) begin
            send_status(job, OUTCOME_UNCORRECTABLE, 1'b1);
            sent_cycle[job] = cycle;
            repeat (180) @(posedge clk);
          end
        end
      join
      drain(20000);
      worst = longest_wait(sent_cycle);
      $display("host backpressure: longest decoded or status completion wait %0d cycles", worst);
      check(worst <= OTHER_WAIT_MAX, $sformatf(
            "decoded and status completions leave within %0d cycles under clean traffic (%0d)",
            OTHER_WAIT_MAX,
            worst
            ));
    end

    // A stalled member port holds its own section only
    begin
      int sent_cycle[int];
      int worst;
      gnt_pct    = 100;
      ready_pct  = 100;
      member_pct = 0;
      write_ctx(160, DEST_MEMBER);
      for (int job = 161; job < 165; job++) begin
        write_ctx(job, DEST_HOST);
      end
      send_result(160, 0, 1'b1);
      for (int job = 161; job < 165; job++) begin
        send_result(job, 0, 1'b1);
        sent_cycle[job] = cycle;
      end
      repeat (400) @(posedge clk);
      worst = longest_wait(sent_cycle);
      check(worst <= OTHER_WAIT_MAX, $sformatf(
            "host results leave within %0d cycles while the member port stalls (%0d)",
            OTHER_WAIT_MAX,
            worst
            ));
      check(member_beats == expect_member_packets * HOST_BEATS - HOST_BEATS,
            "no member beat taken while the member port stalls");
      member_pct = 60;
      drain(20000);
      member_pct = 100;
    end

    // End pulses of member and patrol jobs, then their verdicts and results
    write_ctx(170, DEST_MEMBER);
    write_ctx(171, DEST_PATROL);
    write_ctx(170, DEST_MEMBER, 1'b1);
    write_ctx(171, DEST_PATROL, 1'b1);
    send_clean(170, 3, 1'b0, 1'b0);
    send_clean(171, 4, 1'b0, 1'b0);
    repeat (20) @(posedge clk);
    send_result(170, 0, 1'b1);
    drain(20000);

    // Rebuilt codewords through the guard to the host, with a member section
    // read sharing the buffer port with a slow host read
    ready_pct  = 50;
    member_pct = 50;
    write_ctx(180, DEST_HOST);
    write_ctx(181, DEST_HOST);
    write_ctx(182, DEST_MEMBER);
    write_ctx(183, DEST_HOST);
    send_result(180, 0, 1'b1, PATH_REBUILD);
    send_result(182, 0, 1'b1);
    send_result(183, 0, 1'b1);
    send_result(181, 1, 1'b1, PATH_REBUILD);
    drain(20000);
    ready_pct  = 100;
    member_pct = 100;

    // Decoder results with no gap between a last beat and the next header.
    // Guard failures and decoder failures sit between successes, both ways,
    // with member and rebuilt results and lost repeats of earlier jobs.
    begin
      automatic int kinds[] = '{0, 0, 2, 0, 0, 1, 0, 2, 2, 0, 1, 1, 0, 0, 2, 0, 1, 0, 0, 0};
      automatic int ready_pcts[] = '{100, 60, 10};
      path_e path;
      dec_gap_pct        = 0;
      header_fields_once = 1'b1;
      foreach (ready_pcts[round]) begin
        ready_pct = ready_pcts[round];
        for (int job = 130; job < 150; job++) begin
          clear_gate(job);
          write_ctx(job, (job % 4 == 3) ? DEST_MEMBER : DEST_HOST);
        end
        foreach (kinds[i]) begin
          path = (i % 2 == 1) ? PATH_MS : PATH_BF;
          if (i % 5 == 4 && kinds[i] != 2) path = PATH_REBUILD;
          send_result(130 + i, kinds[i], 1'b1, path);
          if (i >= 2 && kinds[i-2] == 0) send_result(130 + i - 2, 0, 1'b0);
        end
        drain(20000);
      end

      // Notice port held off while the results stream in
      for (int round = 0; round < 3; round++) begin
        for (int job = 130; job < 150; job++) begin
          clear_gate(job);
          write_ctx(job, DEST_HOST);
        end
        note_pct  = 0;
        ready_pct = (round == 1) ? 20 : 100;
        fork
          foreach (kinds[i]) send_result(130 + i, kinds[(i+round)%20], 1'b1);
          begin
            repeat (300 + 400 * round) @(posedge clk);
            note_pct = (round == 2) ? 5 : 100;
          end
        join
        drain(40000);
        note_pct = -1;
      end

      // Header gaps of 0 to 5 cycles after a success, and a second result
      // of the same job right after its failure
      ready_pct = 100;
      for (int kind = 0; kind < 3; kind++) begin
        for (int gap = 0; gap < 6; gap++) begin
          for (int job = 130; job < 134; job++) begin
            clear_gate(job);
            write_ctx(job, DEST_HOST);
          end
          send_result(130, 0, 1'b1);
          header_wait = gap;
          send_result(131, kind, 1'b1);
          header_wait = 0;
          send_result(132, 0, 1'b1);
          if (kind != 0) begin
            send_result(133, kind, 1'b1);
            header_wait = gap;
            send_result(133, 0, 1'b1);
            header_wait = 0;
          end
          drain(20000);
        end
      end
      dec_gap_pct        = 20;
      header_fields_once = 1'b0;
    end

    check(errors == 0, $sformatf("host beats and notices match (%0d errors)", errors));
    check(member_packets == expect_member_packets, $sformatf(
          "member releases %0d of %0d", member_packets, expect_member_packets));
    check(member_beats == HOST_BEATS * expect_member_packets, $sformatf(
          "member beats %0d of %0d", member_beats, HOST_BEATS * expect_member_packets));
    check(completions == expect_completions, $sformatf(
          "completions %0d of %0d", completions, expect_completions));
    check(slot_rels == expect_slot_rels, $sformatf(
          "clean reads released %0d of %0d slots", slot_rels, expect_slot_rels));
    check(out_rels == expect_out_rels, $sformatf(
          "lost clean claims released %0d of %0d slots", out_rels, expect_out_rels));
    check(miscorrections == expect_miscorrections, $sformatf(
          "miscorrections %0d of %0d", miscorrections, expect_miscorrections));
    check(rebuild_guards == expect_rebuild_guards, $sformatf(
          "rebuild guard failures %0d of %0d", rebuild_guards, expect_rebuild_guards));
    check(expect_rebuild_guards > 0, "no rebuilt codeword failed the guard");
    check(dec_fails == expect_dec_fails, $sformatf(
          "decoder failures %0d of %0d", dec_fails, expect_dec_fails));
    check(dups == expect_dups, $sformatf("duplicate claims %0d of %0d", dups, expect_dups));
    check(int'(stat.sections_free) == NUM_SECTIONS, "every section is free at the end");

    $display("%0d cycles, %0d completions, %0d notices", cycle, completions, notes_seen);
    `EU_UNIT_SUMMARY("tb_out", passed, failed)
  end

endmodule
