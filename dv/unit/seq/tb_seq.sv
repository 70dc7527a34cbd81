// =============================================================================
// tb_seq.sv : eu_seq job kinds against neighbour models
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_seq;
  import eu_pkg::*;

  // The neighbour models keep their bookkeeping in blocking assignments, and
  // several of them queue notes for the one note port
  // verilator lint_off BLKSEQ
  // verilator lint_off MULTIDRIVENPROC
  // verilator lint_off UNUSEDSIGNAL

  localparam int NUM_JOBS = 64;
  localparam int NUM_DIES = 32;
  localparam int NUM_ACC = 1;
  localparam int NUM_SOFT = 2;
  localparam longint WATCHDOG = 64'd400_000;
  localparam int PRINT_MAX = 20;
  localparam int TICK = 10;
  localparam int SLOW_BLOCK = 55;
  localparam int DETECTED_BLOCK = 77;
  localparam int SLOW_LOOKUP = 300;
  localparam int OVER_BLOCK = 90;
  localparam int OVER_PAGES = 6;

  typedef enum int {
    MODE_CLEAN,
    MODE_DECODE,
    MODE_FAIL,
    MODE_ERASED,
    MODE_HOLD
  } mode_e;

  typedef struct {
    longint   due;
    int       job;
    int       slot;
    verdict_e verdict;
    bit       drained;
  } verdict_item_t;

  typedef struct {
    longint   due;
    int       job;
    arrival_e kind;
  } arrival_item_t;

  typedef struct {
    longint       due;
    int           job;
    note_src_e    source;
    note_result_e result;
  } note_item_t;

  typedef struct {
    longint due;
    int     job;
    int     die;
    bit     sensings;
  } read_t;

  typedef struct {
    longint       due;
    int           job;
    rebuild_evt_e kind;
  } event_item_t;

  typedef struct {
    int offset;
    bit sensings;
  } issued_t;

  // Completion seen by the host side for one tag
  typedef struct {
    bit       done;
    bit       decoded;
    bit       bypass;
    outcome_e outcome;
    path_e    path;
    int       count;
  } completion_t;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  eu_seq_cfg_t                   cfg;
  logic         [DEADLINE_W-1:0] time_us;
  logic                          req_valid;
  logic                          req_ready;
  eu_req_t                       req;
  logic                          desc_valid;
  logic                          desc_ready;
  eu_desc_t                      desc;
  logic                          die_credit_valid;
  logic         [     DIE_W-1:0] die_credit_die;
  eu_seq_evt_t                   evt;
  eu_seq_stat_t                  stat;
  longint                        cycle;
  int                            passed;
  int                            failed;
  int                            printed;

  eu_ctx_if ctx ();
  eu_verdict_if verdict ();
  eu_arrival_if arrival ();
  eu_slot_rel_if rel ();
  eu_dispatch_if bf_dispatch ();
  eu_ms_dispatch_if ms_dispatch ();
  eu_note_if note ();
  eu_status_req_if status_req ();
  eu_gate_clr_if gate_clr ();
  eu_rec_if rec ();
  eu_rebuild_if rebuild ();
  eu_member_if member ();
  eu_patrol_if patrol ();

  // Patrol refusals
  int                                patrol_refused;
  int                                refused_before;

  // Min-sum dispatch held off, and the slot freed by eu_llr at dispatch
  logic                              ms_stall;
  logic                              llr_release;

  // The die keeps sensing a read whose job has ended
  bit                                hold_ended;

  // Media and neighbour state
  mode_e                             die_mode       [  NUM_DIES];
  bit                                die_hold       [  NUM_DIES];
  int                                die_reads      [  NUM_DIES];
  dest_e                             job_dest       [  NUM_JOBS];
  logic             [     TAG_W-1:0] job_tag        [  NUM_JOBS];
  bit                                job_ended      [  NUM_JOBS];
  bit                                job_claimed    [  NUM_JOBS];
  bit                                job_live       [  NUM_JOBS];
  int                                job_die        [  NUM_JOBS];
  bit                                slot_bound     [ MAX_SLOTS];
  int                                next_slot;
  int                                group_dies     [NUM_GROUPS] [$];
  completion_t                       host_done      [int];
  member_result_e                    member_seen    [int]        [$];
  patrol_result_e                    patrol_seen    [int]        [$];
  int                                patrol_offered [int];
  int                                set_offsets;
  int                                frees;
  int                                admitted;
  int                                member_status;
  int                                weight_plan    [int]        [$];
  int                                weights_sent   [int];
  issued_t                           issued         [int]        [$];
  int                                ms_after       [int]        [$];

  verdict_item_t                     vq             [         $];
  arrival_item_t                     aq             [         $];
  note_item_t                        nq             [         $];
  read_t                             held           [         $];
  longint                            credit_due     [         $];
  int                                credit_die     [         $];
  event_item_t                       eq             [         $];
  longint                            rsp_due        [         $];
  int                                rsp_job        [         $];
  bit                                rsp_detected   [         $];
  bit                                rsp_over       [         $];
  eu_req_t                           host_q         [         $];
  int                                member_q       [         $];
  int                                patrol_q       [         $];
  eu_patrol_entry_t                  patrol_where   [         $];

  // Rebuild model, one stripe at a time
  bit                                rb_active;
  logic                              rb_busy;
  int                                rb_parent;
  int                                rb_members;
  int                                rb_reported;
  bit                                rb_aborted;
  note_result_e                      rb_result;
  int                                rb_requests;
  eu_req_t                           rb_stripe;
  eu_req_t                           host_req       [int];
  logic             [DEADLINE_W-1:0] host_time      [int];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  eu_seq #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_ACC (NUM_ACC),
      .NUM_SOFT(NUM_SOFT)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .time_us         (time_us),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc            (desc),
      .die_credit_valid(die_credit_valid),
      .die_credit_die  (die_credit_die),
      .ctx             (ctx),
      .verdict         (verdict),
      .arrival         (arrival),
      .rel             (rel),
      .bf_dispatch     (bf_dispatch),
      .ms_dispatch     (ms_dispatch),
      .llr_release     (llr_release),
      .note            (note),
      .status_req      (status_req),
      .gate_clr        (gate_clr),
      .rec             (rec),
      .rebuild         (rebuild),
      .member          (member),
      .patrol          (patrol),
      .evt             (evt),
      .stat            (stat)
  );

  `EU_UNIT_CLOCK(clk)

  `EU_UNIT_WATCHDOG(clk, cycle, WATCHDOG, passed, failed, $sformatf(
                    "tb_seq watchdog at cycle %0d: %0d jobs in use",
                    cycle, stat.jobs_used))

  always @(posedge clk) begin
    if (!rst_n) begin
      time_us <= '0;
    end else if (cycle % longint'(TICK) == 0) begin
      time_us <= time_us + 1'b1;
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < PRINT_MAX) begin
        printed++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  function automatic int take_slot();
    int slot = next_slot;
    next_slot = (next_slot + 1) % MAX_SLOTS;
    return slot;
  endfunction

  task automatic release_slot(input int slot, input string who);
    check(slot_bound[slot], $sformatf("slot %0d released by %s while bound", slot, who));
    slot_bound[slot] = 1'b0;
  endtask

  // The first claim of a job's completion wins, as at the eu_out gate
  function automatic bit claim(input int job);
    bit won = !job_claimed[job];
    job_claimed[job] = 1'b1;
    return won;
  endfunction

  function automatic void complete(input int job, input outcome_e outcome, input path_e path,
                                   input bit decoded, input bit bypass);
    int tag = int'(job_tag[job]);
    host_done[tag].done    = 1'b1;
    host_done[tag].outcome = outcome;
    host_done[tag].path    = path;
    host_done[tag].decoded = decoded;
    host_done[tag].bypass  = bypass;
    host_done[tag].count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Read channel, eu_ingress and eu_precheck
  // ---------------------------------------------------------------------------
  function automatic void deliver(input read_t read);
    verdict_item_t item;
    mode_e         mode = die_mode[read.die];
    item.due     = cycle + 2;
    item.job     = read.job;
    item.slot    = take_slot();
    item.drained = job_ended[read.job];
    case (mode)
      MODE_CLEAN, MODE_HOLD: item.verdict = VERDICT_CLEAN;
      MODE_ERASED:           item.verdict = VERDICT_ERASED;
      default:               item.verdict = VERDICT_DECODE;
    endcase
    vq.push_back(item);
    if (read.sensings) begin
      aq.push_back('{due: cycle + 8, job: read.job,
                   kind: job_ended[read.job] ? ARRIVAL_DRAINED : ARRIVAL_SOFT_DONE});
    end
    credit_due.push_back(cycle + 10);
    credit_die.push_back(read.die);
  endfunction

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      read_t read;
      automatic int    job = int'(desc.job);
      read.due      = cycle + 20;
      read.job      = job;
      read.die      = int'(desc.die);
      read.sensings = desc.sensings;
      check(ctx.valid && !ctx.ended && ctx.job == desc.job, "context written with the descriptor");
      job_dest[job]  = ctx.info.dest;
      job_tag[job]   = ctx.info.tag;
      job_ended[job] = 1'b0;
      if (desc.patrol) begin
        automatic int cursor = int'(ctx.info.tag);
        check(!desc.sensings && desc.offset == '0 && desc.pool == POOL_NORMAL, $sformatf(
              "patrol read of job %0d is one hard sensing at offset 0", job));
        check(die_reads[read.die] == 0, $sformatf(
              "patrol read of die %0d offered with %0d reads outstanding",
              read.die,
              die_reads[read.die]
              ));
        patrol_offered[cursor]++;
      end
      if (ctx.info.dest == DEST_HOST) begin
        automatic issued_t read_issued = '{offset: int'(desc.offset), sensings: desc.sensings};
        issued[int'(ctx.info.tag)].push_back(read_issued);
      end
      if (ctx.info.dest == DEST_MEMBER) begin
        check(desc.pool == (desc.sensings ? POOL_SOFT : POOL_REBUILD), $sformatf(
              "member read of job %0d from pool %0d", job, desc.pool));
      end else begin
        check(desc.pool == (desc.sensings ? POOL_SOFT : POOL_NORMAL), $sformatf(
              "read of job %0d from pool %0d", job, desc.pool));
      end
      die_reads[read.die]++;
      held.push_back(read);
    end

    // End pulses mark the job for eu_ingress, which drains its late planes
    if (rst_n && ctx.valid && ctx.ended) begin
      job_ended[int'(ctx.job)] = 1'b1;
      check(ctx.info.dest == job_dest[int'(ctx.job)], $sformatf(
            "end pulse of job %0d carries its destination", ctx.job));
    end

    for (int i = held.size() - 1; i >= 0; i--) begin
      automatic
      bit
      waiting = die_mode[held[i].die] == MODE_HOLD && die_hold[held[i].die] &&
          (!job_ended[held[i].job] || hold_ended);
      if (!waiting && held[i].due <= cycle) begin
        deliver(held[i]);
        held.delete(i);
      end
    end
  end

  // Syndrome weight of a host read from its tag's plan, 100 without one
  function automatic int read_weight(input int job);
    int tag = int'(job_tag[job]);
    int weight = 100;
    if (job_dest[job] == DEST_HOST && weight_plan.exists(tag)) begin
      if (!weights_sent.exists(tag)) weights_sent[tag] = 0;
      if (weights_sent[tag] < weight_plan[tag].size()) weight = weight_plan[tag][weights_sent[tag]];
      weights_sent[tag]++;
    end
    return weight;
  endfunction

  // Pulses, at most one of each kind a cycle
  always @(posedge clk) begin
    verdict.valid    <= 1'b0;
    arrival.valid    <= 1'b0;
    die_credit_valid <= 1'b0;
    if (rst_n) begin
      automatic int v = -1;
      foreach (vq[i]) if (v < 0 && vq[i].due <= cycle) v = i;
      if (v >= 0) begin
        automatic verdict_item_t item = vq[v];
        vq.delete(v);
        if (item.drained) begin
          arrival.valid <= 1'b1;
          arrival.job   <= JOB_W'(item.job);
          arrival.kind  <= ARRIVAL_DRAINED;
        end else begin
          slot_bound[item.slot] = 1'b1;
          verdict.valid   <= 1'b1;
          verdict.job     <= JOB_W'(item.job);
          verdict.slot    <= SLOT_W'(item.slot);
          verdict.verdict <= item.verdict;
          verdict.weight  <= WEIGHT_W'(read_weight(item.job));
          if (item.verdict == VERDICT_CLEAN && job_dest[item.job] == DEST_HOST) begin
            automatic bit won = claim(item.job);
            if (won) complete(item.job, OUTCOME_CLEAN, PATH_BYPASS, 1'b0, 1'b1);
            release_slot(item.slot, "the clean port");
            nq.push_back('{due: cycle + 6, job: item.job, source: NOTE_BYPASS,
                         result: won ? NOTE_DONE : NOTE_LOST});
          end
        end
      end else begin
        automatic int a = -1;
        foreach (aq[i]) if (a < 0 && aq[i].due <= cycle) a = i;
        if (a >= 0) begin
          arrival.valid <= 1'b1;
          arrival.job   <= JOB_W'(aq[a].job);
          arrival.kind  <= aq[a].kind;
          aq.delete(a);
        end
      end
      if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
        die_credit_valid <= 1'b1;
        die_credit_die   <= DIE_W'(credit_die[0]);
        die_reads[credit_die[0]]--;
        void'(credit_due.pop_front());
        void'(credit_die.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rel.valid) begin
      release_slot(int'(rel.slot), "eu_seq");
    end
  end

  // ---------------------------------------------------------------------------
  // Decoders and eu_out
  // ---------------------------------------------------------------------------
  assign desc_ready        = 1'b1;
  assign bf_dispatch.ready = 1'b1;
  assign ms_dispatch.ready = !ms_stall;
  assign llr_release       = ms_dispatch.valid && ms_dispatch.ready;
  assign status_req.ready  = 1'b1;

  function automatic note_result_e decode_result(input int job);
    return (die_mode[job_die[job]] == MODE_DECODE) ? NOTE_DONE : NOTE_DEC_FAIL;
  endfunction

  function automatic note_result_e decode_claim(input int job, input note_result_e result);
    if (result != NOTE_DONE) return result;
    if (!claim(job)) return NOTE_LOST;
    if (job_dest[job] == DEST_HOST) complete(job, OUTCOME_CORRECTED, PATH_BF, 1'b1, 1'b0);
    return NOTE_DONE;
  endfunction

  always @(posedge clk) begin
    if (rst_n && bf_dispatch.valid && bf_dispatch.ready) begin
      automatic int job = int'(bf_dispatch.job);
      if (!bf_dispatch.keep) release_slot(int'(bf_dispatch.slot), "eu_bf");
      nq.push_back('{due: cycle + 12, job: job, source: NOTE_DECODE,
                   result: decode_claim(job, decode_result(job))});
    end
    if (rst_n && ms_dispatch.valid && ms_dispatch.ready) begin
      automatic int job = int'(ms_dispatch.job);
      release_slot(int'(ms_dispatch.slot), "eu_llr");
      if (job_dest[job] == DEST_HOST) begin
        automatic int tag = int'(job_tag[job]);
        ms_after[tag].push_back(issued.exists(tag) ? issued[tag].size() : 0);
      end
      nq.push_back('{due: cycle + 12, job: job, source: NOTE_DECODE,
                   result: decode_claim(job, decode_result(job))});
    end
    if (rst_n && status_req.valid && status_req.ready) begin
      automatic int job = int'(status_req.job);
      check(job_dest[job] == DEST_HOST, $sformatf(
            "status request for job %0d of kind %0d", job, job_dest[job]));
      if (job_dest[job] != DEST_HOST) member_status++;
      if (claim(job)) complete(job, status_req.outcome, status_req.path, 1'b0, 1'b0);
      nq.push_back('{due: cycle + 4, job: job, source: NOTE_STATUS, result: NOTE_DONE});
    end
    if (rst_n && gate_clr.valid) begin
      automatic int job = int'(gate_clr.job);
      check(job_live[job], $sformatf("job %0d freed once", job));
      job_live[job]    = 1'b0;
      job_claimed[job] = 1'b0;
      frees++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      note.valid <= 1'b0;
    end else begin
      if (note.valid && note.ready) void'(nq.pop_front());
      note.valid <= nq.size() > 0 && nq[0].due <= cycle + 1;
      if (nq.size() > 0) begin
        note.job        <= JOB_W'(nq[0].job);
        note.source     <= nq[0].source;
        note.result     <= nq[0].result;
        note.iterations <= ITER_W'(3);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block records
  // ---------------------------------------------------------------------------
  assign rec.req_ready = 1'b1;

  always @(posedge clk) begin
    rec.rsp_valid <= 1'b0;
    if (rst_n && rec.req_valid && rec.req_ready) begin
      if (rec.req_op == REC_LOOKUP) begin
        rsp_due.push_back(
            cycle + ((int'(rec.req_block) == SLOW_BLOCK) ? longint'(SLOW_LOOKUP) : longint'(5)));
        rsp_job.push_back(int'(rec.req_id));
        rsp_detected.push_back(int'(rec.req_block) == DETECTED_BLOCK);
        rsp_over.push_back(int'(rec.req_block) == OVER_BLOCK);
        job_live[int'(rec.req_id)] = 1'b1;
        admitted++;
        job_die[int'(rec.req_id)] = int'(rec.req_die);
      end else if (rec.req_op == REC_SET_OFFSET) begin
        set_offsets++;
      end
    end
    if (rst_n) begin
      automatic int r = -1;
      foreach (rsp_due[i]) if (r < 0 && rsp_due[i] <= cycle) r = i;
      if (r >= 0) begin
        rec.rsp_valid              <= 1'b1;
        rec.rsp_id                 <= JOB_W'(rsp_job[r]);
        rec.rsp_op                 <= REC_LOOKUP;
        rec.rsp_err                <= 1'b0;
        rec.rsp_record             <= '0;
        rec.rsp_record.detected    <= rsp_detected[r];
        rec.rsp_record.error_pages <= rsp_over[r] ? ERRCNT_W'(OVER_PAGES) : '0;
        rsp_due.delete(r);
        rsp_job.delete(r);
        rsp_detected.delete(r);
        rsp_over.delete(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host, member and patrol requests
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid        <= 1'b0;
      member.req_valid <= 1'b0;
      patrol.req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) void'(host_q.pop_front());
      if (member.req_valid && member.req_ready) void'(member_q.pop_front());
      if (patrol.req_valid && patrol.req_ready) begin
        if (patrol.req_refused) begin
          patrol_refused++;
          patrol_q.push_back(patrol_q[0]);
          patrol_where.push_back(patrol_where[0]);
        end
        void'(patrol_q.pop_front());
        void'(patrol_where.pop_front());
      end
      req_valid <= host_q.size() > 0;
      if (host_q.size() > 0) req <= host_q[0];
      member.req_valid <= member_q.size() > 0;
      if (member_q.size() > 0) begin
        member.req_parent   <= JOB_W'(rb_parent);
        member.req_acc      <= '0;
        member.req_die      <= DIE_W'(member_q[0]);
        member.req_block    <= rb_stripe.block;
        member.req_page     <= rb_stripe.page;
        member.req_cw       <= rb_stripe.cw;
        member.req_ptype    <= rb_stripe.ptype;
        member.req_deadline <= rb_stripe.deadline;
      end
      patrol.req_valid <= patrol_q.size() > 0;
      if (patrol_q.size() > 0) begin
        patrol.req_cursor <= CURSOR_W'(patrol_q[0]);
        patrol.req_die    <= patrol_where[0].die;
        patrol.req_block  <= patrol_where[0].block;
        patrol.req_page   <= '0;
        patrol.req_cw     <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stripe members and rebuild events (eu_xor)
  // ---------------------------------------------------------------------------
  // The ready follows a registered copy, so the DUT never samples a value the
  // bench changed at the same clock edge
  assign rebuild.req_ready = !rb_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      rebuild.evt_valid <= 1'b0;
      rb_active = 1'b0;
      rb_busy <= 1'b0;
    end else begin
      if (rebuild.req_valid && rebuild.req_ready) begin
        automatic int job = int'(rebuild.req_job);
        automatic eu_req_t host = host_req[int'(job_tag[job])];
        automatic
        longint
        late = longint'(rebuild.req_deadline) - longint'(host_time[int'(job_tag[job])]);
        rb_requests++;
        check(
            job_dest[job] == DEST_HOST && rebuild.req_die == host.die &&
              rebuild.req_block == host.block && rebuild.req_page == host.page &&
              rebuild.req_cw == host.cw && rebuild.req_ptype == host.ptype &&
              rebuild.req_group == host.stripe_group,
            $sformatf("rebuild request of job %0d carries its request fields", job));
        check(
            (host.deadline != '0) ? rebuild.req_deadline == host.deadline :
              (late >= longint'(cfg.deadline_default) - 1 && late <= longint'(cfg.deadline_default)),
            $sformatf("rebuild request of job %0d carries its deadline", job));
        rb_stripe.block    = rebuild.req_block;
        rb_stripe.page     = rebuild.req_page;
        rb_stripe.cw       = rebuild.req_cw;
        rb_stripe.ptype    = rebuild.req_ptype;
        rb_stripe.deadline = rebuild.req_deadline;
        if (rebuild.ended[job]) begin
          eq.push_back('{due: cycle + 2, job: job, kind: REBUILD_DROPPED});
        end else begin
          rb_active   = 1'b1;
          rb_parent   = job;
          rb_reported = 0;
          rb_aborted  = 1'b0;
          rb_members  = 0;
          foreach (group_dies[int'(host.stripe_group)][i]) begin
            automatic int die = group_dies[int'(host.stripe_group)][i];
            if (die != int'(host.die)) begin
              member_q.push_back(die);
              rb_members++;
            end
          end
        end
      end

      if (member.rpt_valid) begin
        automatic int slot = int'(member.rpt_slot);
        check(rb_active && int'(member.rpt_parent) == rb_parent && member.rpt_acc == '0, $sformatf(
              "member job %0d reports its parent", member.rpt_job));
        member_seen[job_die[int'(member.rpt_job)]].push_back(member.rpt_result);
        if (member.rpt_result == MEMBER_CLEAN) release_slot(slot, "eu_xor");
        if (member.rpt_result == MEMBER_FAILED && !rb_aborted) begin
          rb_aborted = 1'b1;
          eq.push_back('{due: cycle + 1, job: rb_parent, kind: REBUILD_ABORT});
        end
        rb_reported++;
        if (rb_reported == rb_members) begin
          if (rebuild.ended[rb_parent]) begin
            eq.push_back('{due: cycle + 3, job: rb_parent, kind: REBUILD_DROPPED});
          end else if (rb_aborted) begin
            eq.push_back('{due: cycle + 3, job: rb_parent, kind: REBUILD_FAILED});
          end else begin
            eq.push_back('{due: cycle + 3, job: rb_parent, kind: REBUILD_STREAMED});
            if (claim(rb_parent)) begin
              complete(rb_parent,
                       rb_result == NOTE_DONE ? OUTCOME_CORRECTED : OUTCOME_UNCORRECTABLE,
                       PATH_REBUILD, 1'b1, 1'b0);
            end
            nq.push_back('{due: cycle + 40, job: rb_parent, source: NOTE_DECODE,
                         result: rb_result});
          end
          rb_active = 1'b0;
        end
      end

      rb_busy <= rb_active;
      if (rebuild.evt_valid && rebuild.evt_ready) void'(eq.pop_front());
      rebuild.evt_valid <= 1'b0;
      if (eq.size() > 0 && !(rebuild.evt_valid && rebuild.evt_ready && eq.size() == 0)) begin
        if (eq[0].due <= cycle + 1) begin
          rebuild.evt_valid <= 1'b1;
          rebuild.evt_job   <= JOB_W'(eq[0].job);
          rebuild.evt_kind  <= eq[0].kind;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && patrol.rpt_valid) begin
      patrol_seen[int'(patrol.rpt_cursor)].push_back(patrol.rpt_result);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic host(input int tag, input int die, input int block, input bit stripe = 1'b0,
                      input int group = 0, input int deadline = 0);
    eu_req_t r = '0;
    r.tag          = TAG_W'(tag);
    r.die          = DIE_W'(die);
    r.block        = BLOCK_W'(block);
    r.page         = PAGE_W'(tag * 3);
    r.cw           = CWI_W'(tag);
    r.ptype        = PTYPE_W'(tag);
    r.stripe_en    = stripe;
    r.stripe_group = GROUP_W'(group);
    r.deadline     = DEADLINE_W'(deadline);
    host_q.push_back(r);
  endtask

  task automatic patrol_read(input int cursor, input int die, input int block);
    patrol_q.push_back(cursor);
    patrol_where.push_back('{die: DIE_W'(die), block: BLOCK_W'(block)});
  endtask

  task automatic idle(input int limit);
    int waited = 0;
    while ((stat.jobs_used != '0 || host_q.size() > 0 || patrol_q.size() > 0 ||
            member_q.size() > 0 || nq.size() > 0 || eq.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(stat.jobs_used == '0, $sformatf("job table empty within %0d cycles", limit));
  endtask

  // Request fields and admission time by host tag, for the rebuild request
  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      host_req[int'(req.tag)]  = req;
      host_time[int'(req.tag)] = time_us;
    end
  end

  // Hard and Retry reads at their table offsets, then the Soft rung around
  // the offset of the first lowest weight among them
  task automatic check_soft_offset(input int tag);
    int reads = weight_plan[tag].size();
    int lowest = 0;
    int offset[$];
    bit ladder = issued.exists(tag) && issued[tag].size() == reads + 1;
    for (int i = 0; i < reads; i++) begin
      offset.push_back((i == 0) ? 0 : int'(cfg.retry_offset[PTYPE_W'(tag)][i-1]));
      if (weight_plan[tag][i] < weight_plan[tag][lowest]) lowest = i;
    end
    if (ladder) begin
      for (int i = 0; i < reads; i++) begin
        ladder &= !issued[tag][i].sensings && issued[tag][i].offset == offset[i];
      end
    end
    check(ladder, $sformatf("job of tag %0d reads at offsets 0 and the retry table", tag));
    check(ladder && issued[tag][reads].sensings && issued[tag][reads].offset == offset[lowest],
          $sformatf(
          "soft rung of tag %0d at offset %0d of read %0d (weight %0d), issued at %0d",
          tag,
          offset[lowest],
          lowest,
          weight_plan[tag][lowest],
          ladder ? issued[tag][reads].offset : -1
          ));
    check(done_as(tag, OUTCOME_UNCORRECTABLE, PATH_MS), $sformatf(
          "tag %0d uncorrectable with the min-sum path after its soft rung", tag));
  endtask

  function automatic bit done_as(input int tag, input outcome_e outcome, input path_e path);
    return host_done.exists(tag) && host_done[tag].done && host_done[tag].count == 1 &&
        host_done[tag].outcome == outcome && host_done[tag].path == path;
  endfunction

  initial begin
    passed = 0;
    patrol_refused = 0;
    failed = 0;
    printed = 0;
    cycle = 0;
    next_slot = 0;
    set_offsets = 0;
    frees = 0;
    admitted = 0;
    member_status = 0;
    rb_result = NOTE_DONE;
    rb_requests = 0;
    ms_stall = 1'b0;
    hold_ended = 1'b0;
    foreach (die_mode[d]) die_mode[d] = MODE_CLEAN;
    die_mode[1]          = MODE_DECODE;
    die_mode[2]          = MODE_FAIL;
    die_mode[4]          = MODE_DECODE;
    die_mode[6]          = MODE_FAIL;
    die_mode[7]          = MODE_HOLD;
    die_mode[10]         = MODE_HOLD;
    die_mode[11]         = MODE_HOLD;
    die_mode[12]         = MODE_HOLD;
    die_mode[13]         = MODE_ERASED;
    group_dies[1]        = '{2, 3, 4, 5};
    group_dies[2]        = '{2, 6, 7};

    cfg                  = '0;
    cfg.retry_count      = 4'd1;
    cfg.die_credits      = 3'd2;
    cfg.host_limit       = (JOB_W + 1)'(NUM_JOBS);
    cfg.patrol_cap       = (JOB_W + 1)'(4);
    cfg.deadline_default = 32'd2000;
    cfg.break_even       = ERRCNT_W'(OVER_PAGES);
    for (int p = 0; p < NUM_PTYPES; p++) begin
      for (int r = 0; r < MAX_RETRIES; r++) cfg.retry_offset[p][r] = OFFSET_W'(8 * (r + 1));
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Host reads: clean, decoded, and the whole ladder without a stripe
    host(1, 0, 10);
    host(2, 1, 10);
    host(3, 2, 10);
    host(4, 13, 10);
    idle(20000);
    check(done_as(1, OUTCOME_CLEAN, PATH_BYPASS), "clean host read completes by the bypass");
    check(done_as(2, OUTCOME_CORRECTED, PATH_BF), "decoded host read completes by eu_out");
    check(done_as(3, OUTCOME_UNCORRECTABLE, PATH_MS),
          "failed soft rung without a stripe is uncorrectable with the min-sum path");
    check(done_as(4, OUTCOME_ERASED, PATH_BYPASS), "erased host read completes as erased");

    // Rebuild from members that are clean, decoded and clean
    host(5, 2, 11, 1'b1, 1);
    idle(20000);
    check(rb_requests == 1, "one rebuild request for the striped job");
    check(done_as(5, OUTCOME_CORRECTED, PATH_REBUILD), "rebuilt job completes by eu_out");
    check(member_seen[3].size() == 1 && member_seen[3][0] == MEMBER_CLEAN, "clean member");
    check(member_seen[4].size() == 1 && member_seen[4][0] == MEMBER_RELEASED, "released member");
    check(member_seen[5].size() == 1 && member_seen[5][0] == MEMBER_CLEAN, "second clean member");

    // A failed member aborts, the held member is ended by the sweep
    die_hold[7] = 1'b1;
    host(6, 2, 12, 1'b1, 2);
    idle(40000);
    check(done_as(6, OUTCOME_UNCORRECTABLE, PATH_REBUILD),
          "aborted rebuild is uncorrectable with the rebuild path");
    check(member_seen[6].size() == 1 && member_seen[6][0] == MEMBER_FAILED, "failed member");
    check(member_seen[7].size() == 1 && member_seen[7][0] == MEMBER_FAILED,
          "member ended after the abort");
    die_hold[7] = 1'b0;

    // A guard failure of the rebuilt codeword
    rb_result   = NOTE_GUARD_FAIL;
    host(7, 2, 13, 1'b1, 1);
    idle(20000);
    check(done_as(7, OUTCOME_UNCORRECTABLE, PATH_REBUILD),
          "guard failure of the rebuild is uncorrectable with the rebuild path");
    rb_result = NOTE_DONE;

    // Patrol results
    patrol_read(0, 8, 20);
    patrol_read(1, 1, 20);
    patrol_read(2, 9, DETECTED_BLOCK);
    patrol_read(3, 13, 20);
    idle(20000);
    check(patrol_seen[0].size() == 1 && patrol_seen[0][0] == PATROL_CLEAN, "patrol clean");
    check(patrol_seen[1].size() == 1 && patrol_seen[1][0] == PATROL_ERRORS, "patrol errors");
    check(patrol_seen[2].size() == 1 && patrol_seen[2][0] == PATROL_SKIP, "patrol skip");
    check(!patrol_offered.exists(2), "no read for a detected block");
    check(patrol_seen[3].size() == 1 && patrol_seen[3][0] == PATROL_ERRORS,
          "patrol of an erased codeword");

    // A host read lands on the die while the patrol lookup is out
    die_hold[10] = 1'b1;
    patrol_read(4, 10, SLOW_BLOCK);
    repeat (20) @(posedge clk);
    host(8, 10, 21);
    repeat (SLOW_LOOKUP + 600) @(posedge clk);
    check(!patrol_offered.exists(4), "patrol read waits while a host read holds its die");
    die_hold[10] = 1'b0;
    idle(20000);
    check(patrol_seen[4].size() == 1 && patrol_seen[4][0] == PATROL_CLEAN,
          "patrol read after the die became idle");
    check(done_as(8, OUTCOME_CLEAN, PATH_BYPASS), "host read ahead of the patrol read");

    // A host request held at the host limit and a patrol request wait
    // together, and the entry freed under the limit goes to one of them
    cfg.host_limit <= (JOB_W + 1)'(1);
    repeat (4) @(posedge clk);
    die_hold[10] = 1'b1;
    host(10, 10, 23);
    repeat (100) @(posedge clk);
    host(11, 14, 23);
    patrol_read(6, 15, 23);
    repeat (300) @(posedge clk);
    die_hold[10] = 1'b0;
    idle(20000);
    check(done_as(10, OUTCOME_CLEAN, PATH_BYPASS) && done_as(11, OUTCOME_CLEAN, PATH_BYPASS),
          "host reads under a host limit of one");
    check(patrol_seen[6].size() == 1 && patrol_seen[6][0] == PATROL_CLEAN,
          "patrol read while the host limit is reached");
    cfg.host_limit <= (JOB_W + 1)'(NUM_JOBS);

    // A patrol request for a busy die is refused, and taken once the die is idle
    die_hold[10] = 1'b1;
    host(16, 10, 24);
    repeat (200) @(posedge clk);
    refused_before = patrol_refused;
    patrol_read(7, 10, 25);
    repeat (300) @(posedge clk);
    check(patrol_refused > refused_before, "patrol request for a busy die refused");
    check(!patrol_offered.exists(7), "no patrol read while a host read holds its die");
    die_hold[10] = 1'b0;
    idle(20000);
    check(done_as(16, OUTCOME_CLEAN, PATH_BYPASS), "host read on the die of a refused request");
    check(patrol_seen[7].size() == 1 && patrol_seen[7][0] == PATROL_CLEAN,
          "refused patrol request read after its die became idle");

    // The Soft rung reads around the lowest weight seen, the first on a tie
    cfg.retry_count <= 4'd3;
    repeat (4) @(posedge clk);
    weight_plan[12] = '{90, 70, 40, 80};
    weight_plan[13] = '{30, 70, 50, 80};
    weight_plan[14] = '{90, 40, 60, 40};
    weight_plan[15] = '{90, 70, 60, 20};
    for (int tag = 12; tag < 16; tag++) begin
      die_mode[tag+4] = MODE_FAIL;
      host(tag, tag + 4, 30);
    end
    idle(20000);
    for (int tag = 12; tag < 16; tag++) check_soft_offset(tag);
    cfg.retry_count <= 4'd1;
    repeat (4) @(posedge clk);

    // Soft rung reads wait aside while every soft slot is spoken for, and a
    // later hard read of the same die still leaves
    cfg.retry_count <= 4'd0;
    ms_stall        <= 1'b1;
    repeat (4) @(posedge clk);
    for (int die = 24; die < 27; die++) die_mode[die] = MODE_FAIL;
    host(20, 24, 40);
    host(21, 25, 40);
    repeat (400) @(posedge clk);
    check(int'(u_seq.job_held) + int'(u_seq.ms_held) == NUM_SOFT, $sformatf(
          "two jobs queued for eu_ms hold every soft slot (%0d and %0d spoken for)",
          u_seq.job_held, u_seq.ms_held));
    host(22, 26, 40);
    repeat (400) @(posedge clk);
    check(issued.exists(22) && issued[22].size() == 1 && !issued[22][0].sensings,
          "soft rung read held while every soft slot is spoken for");
    check(u_seq.aside_valid && int'(job_tag[int'(u_seq.aside_job)]) == 22,
          "held read waits at the head of the aside queue");
    host(23, 26, 41);
    repeat (400) @(posedge clk);
    check(issued.exists(23) && issued[23].size() == 1 && !issued[23][0].sensings,
          "hard read of the die of a held read leaves");
    check(issued[22].size() == 1, "held read still waits with no room");
    ms_stall <= 1'b0;
    idle(20000);
    check(issued[22].size() == 2 && issued[22][1].sensings,
          "held soft rung read leaves once room opens");
    check(issued[23].size() == 2 && issued[23][1].sensings,
          "second held soft rung read leaves in turn");
    for (int tag = 20; tag < 24; tag++) begin
      check(done_as(tag, OUTCOME_UNCORRECTABLE, PATH_MS), $sformatf(
            "tag %0d uncorrectable with the min-sum path after a held soft rung", tag));
    end
    check(u_seq.job_held == '0 && u_seq.ms_held == '0, "no soft slot spoken for once idle");
    cfg.retry_count <= 4'd1;
    repeat (4) @(posedge clk);

    // Two first reads with sensings fail eu_bf while a third is still at its
    // die. One of them gives up its min-sum decode and goes on to Retry 1, and
    // its Soft rung read then waits with a soft slot spare until the third
    // read is in.
    ms_stall <= 1'b1;
    repeat (4) @(posedge clk);
    die_mode[28] = MODE_FAIL;
    die_mode[29] = MODE_FAIL;
    die_mode[30] = MODE_HOLD;
    die_hold[30] = 1'b1;
    host(26, 30, OVER_BLOCK);
    repeat (50) @(posedge clk);
    host(24, 28, OVER_BLOCK);
    host(25, 29, OVER_BLOCK);
    repeat (600) @(posedge clk);
    check(issued.exists(26) && issued[26].size() == 1 && issued[26][0].sensings,
          "first read with sensings waits at its die");
    for (int tag = 24; tag < 26; tag++) begin
      check(issued.exists(tag) && issued[tag][0].sensings, $sformatf(
            "failing first read of tag %0d has sensings", tag));
    end
    check((issued[24].size() == 1) != (issued[25].size() == 1),
          "exactly one failing first read gives up its min-sum decode");
    begin
      automatic int gave = (issued[24].size() == 1) ? 25 : 24;
      automatic int kept = 49 - gave;
      check(
          issued[gave].size() == 2 && !issued[gave][1].sensings &&
            issued[gave][1].offset == int'(cfg.retry_offset[PTYPE_W'(gave)][0]),
          $sformatf("tag %0d goes on at Retry 1 after giving up", gave));
      check(u_seq.aside_valid && int'(job_tag[int'(u_seq.aside_job)]) == gave, $sformatf(
            "soft rung read of tag %0d held with a slot spare", gave));
      die_hold[30] = 1'b0;
      repeat (400) @(posedge clk);
      check(done_as(26, OUTCOME_CLEAN, PATH_BYPASS), "read at the held die completes clean");
      check(issued[gave].size() == 3 && issued[gave][2].sensings, $sformatf(
            "soft rung read of tag %0d leaves once no uncounted read is out", gave));
      ms_stall <= 1'b0;
      idle(20000);
      check(ms_after.exists(gave) && ms_after[gave].size() == 1 && ms_after[gave][0] == 3,
            $sformatf("tag %0d decoded by eu_ms only after its soft rung read", gave));
      check(ms_after.exists(kept) && ms_after[kept].size() == 2 && ms_after[kept][0] == 1,
            $sformatf("tag %0d decoded by eu_ms after its first read", kept));
      for (int tag = 24; tag < 26; tag++) begin
        check(done_as(tag, OUTCOME_UNCORRECTABLE, PATH_MS), $sformatf(
              "tag %0d uncorrectable with the min-sum path after its soft rung", tag));
      end
    end
    check(u_seq.uncounted_reads == '0 && u_seq.job_held == '0 && u_seq.ms_held == '0,
          "no read uncounted or soft slot spoken for once idle");

    // A first read with sensings is taken by the channel and its job ends by
    // its deadline while the die still senses it. Two later first reads that
    // fail eu_bf must then leave a soft slot for it.
    ms_stall <= 1'b1;
    hold_ended   = 1'b1;
    die_mode[31] = MODE_HOLD;
    die_hold[31] = 1'b1;
    repeat (4) @(posedge clk);
    host(27, 31, OVER_BLOCK, 1'b0, 0, int'(time_us) + 30);
    repeat (100) @(posedge clk);
    check(issued.exists(27) && issued[27].size() == 1 && issued[27][0].sensings,
          "ended-read case: first read with sensings taken by the channel");
    check(u_seq.uncounted_reads == 1, "ended-read case: the read is uncounted while out");
    repeat (800) @(posedge clk);
    check(host_done.exists(27) && host_done[27].outcome == OUTCOME_DEADLINE,
          "ended-read case: job ended by its deadline while sensed");
    check(u_seq.uncounted_reads == 1 && held.size() == 1,
          "ended-read case: the read stays uncounted at its die after its job ended");
    host(28, 28, OVER_BLOCK);
    repeat (30) @(posedge clk);
    host(29, 29, OVER_BLOCK);
    repeat (600) @(posedge clk);
    check(int'(u_seq.ms_held) <= NUM_SOFT - 1, $sformatf(
          "ended-read case: %0d jobs wait for eu_ms in soft slots while a read with sensings is sensed at die 31",
          u_seq.ms_held
          ));
    hold_ended   = 1'b0;
    die_hold[31] = 1'b0;
    ms_stall <= 1'b0;
    idle(20000);
    check(u_seq.uncounted_reads == '0 && u_seq.job_held == '0 && u_seq.ms_held == '0,
          "ended-read case: counts zero once idle");

    // The same with a Soft rung read, which stays counted in C at its die
    cfg.retry_count <= 4'd0;
    ms_stall        <= 1'b1;
    hold_ended   = 1'b1;
    die_mode[20] = MODE_FAIL;
    die_mode[21] = MODE_FAIL;
    die_mode[22] = MODE_FAIL;
    repeat (4) @(posedge clk);
    host(30, 20, 40, 1'b0, 0, int'(time_us) + 40);
    for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
      if (issued.exists(30) && issued[30].size() == 2) break;
      @(posedge clk);
    end
    die_mode[20] = MODE_HOLD;
    die_hold[20] = 1'b1;
    check(issued.exists(30) && issued[30].size() == 2 && issued[30][1].sensings,
          "ended soft rung case: soft rung read taken by the channel");
    for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      if (host_done.exists(30)) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(host_done.exists(30) && host_done[30].outcome == OUTCOME_DEADLINE,
          "ended soft rung case: job ended by its deadline while sensed");
    check(u_seq.job_held == 1 && u_seq.uncounted_reads == '0 && held.size() == 1,
          "ended soft rung case: the read stays counted at its die after its job ended");
    host(31, 21, OVER_BLOCK);
    repeat (30) @(posedge clk);
    host(32, 22, OVER_BLOCK);
    repeat (600) @(posedge clk);
    check(int'(u_seq.ms_held) <= NUM_SOFT - 1, $sformatf(
          "ended soft rung case: %0d jobs wait for eu_ms in soft slots while a soft rung read is sensed at die 20",
          u_seq.ms_held
          ));
    hold_ended   = 1'b0;
    die_hold[20] = 1'b0;
    ms_stall <= 1'b0;
    idle(20000);
    check(u_seq.uncounted_reads == '0 && u_seq.job_held == '0 && u_seq.ms_held == '0,
          "ended soft rung case: counts zero once idle");
    cfg.retry_count <= 4'd1;
    repeat (4) @(posedge clk);

    // The configuration reaches the default deadline two cycles after a write
    cfg.deadline_default <= 32'd40;
    repeat (4) @(posedge clk);
    die_hold[11] = 1'b1;
    die_hold[12] = 1'b1;
    host(9, 11, 22);
    patrol_read(5, 12, 22);
    idle(20000);
    check(done_as(9, OUTCOME_DEADLINE, PATH_BF), "host deadline");
    check(patrol_seen[5].size() == 1 && patrol_seen[5][0] == PATROL_LOST, "patrol lost");
    die_hold[11] = 1'b0;
    die_hold[12] = 1'b0;

    // Every slot returned, every report once, no status for another kind
    repeat (100) @(posedge clk);
    foreach (slot_bound[s]) check(!slot_bound[s], $sformatf("slot %0d released", s));
    check(member_status == 0, "no status request for a member or patrol job");
    check(set_offsets == 0, "no best offset update for reads at offset 0");
    check(held.size() == 0 && vq.size() == 0 && aq.size() == 0, "every read delivered");
    check(frees == admitted, $sformatf("%0d entries freed for %0d jobs admitted", frees, admitted));

    `EU_UNIT_SUMMARY("tb_seq", passed, failed)
  end

endmodule
