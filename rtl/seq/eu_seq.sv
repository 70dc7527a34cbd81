// =============================================================================
// eu_seq.sv : job table, recovery ladder and descriptor issue
// =============================================================================

module eu_seq
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_DIES = 64,
    parameter int NUM_ACC  = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input eu_seq_cfg_t                  cfg,
    input logic        [DEADLINE_W-1:0] time_us,

    // Requests
    input  logic    req_valid,
    output logic    req_ready,
    input  eu_req_t req,

    // Descriptors and die credits
    output logic                 desc_valid,
    input  logic                 desc_ready,
    output eu_desc_t             desc,
    input  logic                 die_credit_valid,
    input  logic     [DIE_W-1:0] die_credit_die,

    // Unit links
    eu_ctx_if.src         ctx,
    eu_verdict_if.dst     verdict,
    eu_arrival_if.dst     arrival,
    eu_slot_rel_if.src    rel,
    eu_dispatch_if.src    bf_dispatch,
    eu_ms_dispatch_if.src ms_dispatch,
    eu_note_if.dst        note,
    eu_status_req_if.src  status_req,
    eu_gate_clr_if.src    gate_clr,
    eu_rec_if.client      rec,
    eu_rebuild_if.seq     rebuild,
    eu_member_if.seq      member,
    eu_patrol_if.seq      patrol,

    // Events and status
    output eu_seq_evt_t  evt,
    output eu_seq_stat_t stat
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int COUNT_W = JOB_W + 1;
  localparam int LOOKUP_W = $clog2(LOOKUP_CAP + 1);

  localparam logic [JOB_W-1:0] LAST_JOB = JOB_W'(NUM_JOBS - 1);
  localparam logic [LOOKUP_W-1:0] LOOKUP_CAP_C = LOOKUP_W'(LOOKUP_CAP);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Queue counts, input-side readies and the unused fields of queue heads and
  // tags are observed only by eu_seq_chk.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          rsp_in_ready;
  logic                                          verdict_in_ready;
  logic                                          arrival_in_ready;
  logic                                          disp_in_ready;
  logic                                          ms_in_ready;
  logic                                          status_in_ready;
  logic                                          end_in_ready;
  logic                                          rec_in_ready;
  logic                                          rebuild_in_ready;
  logic            [   $clog2(LOOKUP_CAP+1)-1:0] rsp_count;
  logic            [$clog2(VERDICT_DEPTH+1)-1:0] verdict_count;
  logic            [$clog2(ARRIVAL_DEPTH+1)-1:0] arrival_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] disp_count;
  logic            [     $clog2(MS_DEPTH+1)-1:0] ms_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] status_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] free_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] rebuild_count;
  logic            [                COUNT_W-1:0] fresh;
  logic            [                COUNT_W-1:0] host_jobs;
  logic            [                COUNT_W-1:0] patrol_jobs;
  logic            [                COUNT_W-1:0] member_jobs;
  logic                                          disp_pop;
  logic                                          ms_pop;
  dispatch_entry_t                               disp_head;
  ms_entry_t                                     ms_head;
  eu_member_tag_t                                freed_tag;
  logic                                          reend_valid;
  status_entry_t                                 status_in;
  logic                                          status_push;
  /* verilator lint_on UNUSEDSIGNAL */
  // The tick prescaler belongs to eu_regs
  /* verilator lint_off UNUSEDSIGNAL */
  eu_seq_cfg_t                                   cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    $clog2(END_DEPTH+1)-1:0] end_count;
  logic            [    $clog2(REC_DEPTH+1)-1:0] rec_count;

  rsp_entry_t                                    rsp_head;
  logic                                          rsp_valid;
  verdict_entry_t                                verdict_head;
  logic                                          verdict_valid;
  arrival_entry_t                                arrival_head;
  logic                                          arrival_valid;

  logic                                          head_valid;
  logic            [                  JOB_W-1:0] head_job;
  logic                                          head_issued;
  eu_ctx_t                                       desc_ctx;

  logic            [               NUM_JOBS-1:0] active_jobs;
  logic            [               NUM_JOBS-1:0] ended_jobs;
  logic            [               NUM_JOBS-1:0] stopped_jobs;
  logic            [                COUNT_W-1:0] used_jobs;
  logic            [               LOOKUP_W-1:0] lookups;
  logic            [                COUNT_W-1:0] recovering;
  logic                                          rec_space;
  logic                                          end_space;
  logic                                          admit_room;
  logic                                          admit_slot;
  logic                                          admit_turn;
  logic                                          rebuild_wait;
  logic                                          note_wait;
  logic                                          table_free;
  admit_t                                        admit;

  logic            [                  JOB_W-1:0] sweep_ptr;
  logic                                          sweep_want;
  logic                                          sweep_step;
  logic            [                        1:0] sweep_hold;
  logic                                          sweep_force;
  logic            [             DEADLINE_W-1:0] guard_time;
  logic            [             DEADLINE_W-1:0] default_deadline;
  sweep_info_t                                   sweep_rdata;
  logic            [             DEADLINE_W-1:0] deadline_left;
  logic            [              JOB_IDX_W-1:0] parent_idx;

  logic                                          disp_drop;
  ms_entry_t                                     ms_in;
  logic                                          ms_drop;

  rec_entry_t                                    rec_head;
  status_entry_t                                 status_head;
  logic                                          freed;

  logic                                          pulse_busy;
  logic                                          head_busy;
  logic                                          take_head;
  logic                                          take_rsp;
  logic                                          take_verdict;
  logic                                          take_arrival;
  logic                                          take_drop;
  logic                                          take_ms_drop;
  logic                                          take_note;
  logic                                          take_rebuild;
  logic                                          take_req;
  logic                                          take_sweep;
  logic                                          a_valid;
  seq_event_t                                    a_ev;
  logic            [              JOB_IDX_W-1:0] a_job;

  logic                                          b_valid;
  seq_event_t                                    b_ev;
  logic                                          b_hit_c;
  logic                                          b_hit_d;
  job_state_t                                    job_rdata;
  job_state_t                                    b_old;
  job_state_t                                    b_nxt;
  step_action_t                                  b_act;
  logic                                          b_expired;
  logic                                          b_parent_gone;
  logic                                          b_die_free;

  logic                                          c_valid;
  logic            [                  JOB_W-1:0] c_job;
  logic            [                 SLOT_W-1:0] c_slot;
  job_state_t                                    c_state;
  step_action_t                                  c_act;
  job_state_t                                    d_state;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The registers are sampled on entry, so no path starts at eu_regs. The
  // copy is loaded in every cycle of the reset as well.
  always_ff @(posedge clk) begin
    cfg_q <= cfg;
  end

  // ---------------------------------------------------------------------------
  // Pulse inputs
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(LOOKUP_CAP)
  ) u_rsp_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rec.rsp_valid && rec.rsp_op == REC_LOOKUP),
      .in_ready(rsp_in_ready),
      .in_data({
        rec.rsp_id,
        rec.rsp_record.detected,
        rec.rsp_record.best_retry,
        rec.rsp_record.error_pages,
        rec.rsp_record.llr_field
      }),
      .out_valid(rsp_valid),
      .out_ready(take_rsp),
      .out_data(rsp_head),
      .count(rsp_count)
  );

  eu_fifo #(
      .WIDTH($bits(verdict_entry_t)),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdict_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (verdict.valid),
      .in_ready (verdict_in_ready),
      .in_data  ({verdict.job, verdict.slot, verdict.verdict, verdict.weight}),
      .out_valid(verdict_valid),
      .out_ready(take_verdict),
      .out_data (verdict_head),
      .count    (verdict_count)
  );

  eu_fifo #(
      .WIDTH($bits(arrival_entry_t)),
      .DEPTH(ARRIVAL_DEPTH)
  ) u_arrival_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arrival.valid),
      .in_ready (arrival_in_ready),
      .in_data  ({arrival.job, arrival.kind}),
      .out_valid(arrival_valid),
      .out_ready(take_arrival),
      .out_data (arrival_head),
      .count    (arrival_count)
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  assign rec_space  = (int'(rec_count) <= REC_SHARED - 3);
  assign end_space  = (int'(end_count) <= END_DEPTH - 3);
  assign admit_room = (lookups < LOOKUP_CAP_C) && rec_space;

  eu_seq_admit #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_ACC (NUM_ACC)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_limit      (cfg_q.host_limit),
      .patrol_cap      (cfg_q.patrol_cap),
      .default_deadline(default_deadline),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .member_valid    (member.req_valid),
      .member_ready    (member.req_ready),
      .member_parent   (member.req_parent),
      .member_acc      (member.req_acc),
      .member_die      (member.req_die),
      .member_block    (member.req_block),
      .member_page     (member.req_page),
      .member_cw       (member.req_cw),
      .member_ptype    (member.req_ptype),
      .member_deadline (member.req_deadline),
      .patrol_valid    (patrol.req_valid),
      .patrol_ready    (patrol.req_ready),
      .patrol_refused  (patrol.req_refused),
      .patrol_die_idle (stat.die_idle[patrol.req_die]),
      .patrol_cursor   (patrol.req_cursor),
      .patrol_die      (patrol.req_die),
      .patrol_block    (patrol.req_block),
      .patrol_page     (patrol.req_page),
      .patrol_cw       (patrol.req_cw),
      .slot_free       (admit_slot),
      .room            (admit_room),
      .turn            (admit_turn),
      .take            (take_req),
      .admit           (admit),
      .free_valid      (freed),
      .free_job        (c_job),
      .free_dest       (c_state.kind),
      .used_jobs       (used_jobs),
      .host_jobs       (host_jobs),
      .patrol_jobs     (patrol_jobs),
      .member_jobs     (member_jobs),
      .fresh           (fresh),
      .free_count      (free_count)
  );

  assign sweep_want = active_jobs[sweep_ptr[JOB_IDX_W-1:0]] && !ended_jobs[sweep_ptr[JOB_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Event arbiter, fixed priority
  // ---------------------------------------------------------------------------
  // Pulse inputs go first, so their queues stay short. Descriptor issue
  // follows, and every later source can wait. After SWEEP_HOLD cycles
  // without a sweep slot the sweep takes the table ahead of everything, so
  // every job is checked at least once in 4 x NUM_JOBS cycles. Notes,
  // rebuild events and admissions share the next slot by registered wait
  // flags instead of each other's valids, so that no ready of these ports
  // depends on another port. A note gives way to an admission turn or a
  // waiting rebuild event once, and a rebuild event always waits a cycle.
  assign sweep_force = (sweep_hold == 2'(SWEEP_HOLD)) && sweep_want && end_space;

  assign pulse_busy = verdict_valid || arrival_valid || rsp_valid;
  assign head_busy = pulse_busy || head_valid || disp_drop || ms_drop;

  assign take_verdict = !sweep_force && verdict_valid;
  assign take_arrival = !sweep_force && !verdict_valid && arrival_valid;
  assign take_rsp = !sweep_force && !verdict_valid && !arrival_valid && rsp_valid;
  assign take_head = !sweep_force && !pulse_busy && head_valid;
  assign take_drop = !sweep_force && !pulse_busy && !head_valid && disp_drop;
  assign take_ms_drop = !sweep_force && !pulse_busy && !head_valid && !disp_drop && ms_drop;
  assign table_free = !sweep_force && !head_busy;
  assign note.ready = table_free && rec_space && (note_wait || (!rebuild_wait && !admit_turn));
  assign take_note = note.valid && note.ready;
  assign rebuild.evt_ready = table_free && !note_wait && rebuild_wait;
  assign take_rebuild = rebuild.evt_valid && rebuild.evt_ready;
  assign admit_slot = table_free && !note_wait && !rebuild_wait;
  assign take_sweep = sweep_force ||
      (!head_busy && !take_note && !take_rebuild && !take_req && sweep_want && end_space);
  assign a_valid = take_verdict || take_arrival || take_rsp || take_head || take_drop ||
      take_ms_drop || take_note || take_rebuild || take_req || take_sweep;

  always_comb begin
    a_ev = '0;
    if (take_verdict) begin
      a_ev.kind    = EV_VERDICT;
      a_ev.job     = verdict_head.job;
      a_ev.slot    = verdict_head.slot;
      a_ev.verdict = verdict_head.verdict;
      a_ev.weight  = verdict_head.weight;
    end else if (take_arrival) begin
      a_ev.kind    = EV_ARRIVAL;
      a_ev.job     = arrival_head.job;
      a_ev.arrival = arrival_head.kind;
    end else if (take_rsp) begin
      a_ev.kind        = EV_RSP;
      a_ev.job         = rsp_head.job;
      a_ev.detected    = rsp_head.detected;
      a_ev.best_retry  = rsp_head.best_retry;
      a_ev.error_pages = rsp_head.error_pages;
      a_ev.llr_field   = rsp_head.llr_field;
    end else if (take_head) begin
      a_ev.kind = head_issued ? EV_ISSUE : EV_SKIP;
      a_ev.job  = head_job;
    end else if (take_drop) begin
      a_ev.kind = EV_DROP;
      a_ev.job  = disp_head.job;
      a_ev.slot = disp_head.slot;
    end else if (take_ms_drop) begin
      a_ev.kind = EV_MS_DROP;
      a_ev.job  = ms_head.job;
      a_ev.slot = ms_head.slot;
    end else if (take_note) begin
      a_ev.kind       = EV_NOTE;
      a_ev.job        = note.job;
      a_ev.src        = note.source;
      a_ev.result     = note.result;
      a_ev.iterations = note.iterations;
    end else if (take_rebuild) begin
      a_ev.kind    = EV_REBUILD;
      a_ev.job     = rebuild.evt_job;
      a_ev.rebuild = rebuild.evt_kind;
    end else if (take_req) begin
      a_ev.kind   = EV_REQ;
      a_ev.dest   = admit.dest;
      a_ev.job    = admit.job;
      a_ev.die    = admit.die;
      a_ev.block  = admit.block;
      a_ev.ptype  = admit.ptype;
      a_ev.tag    = admit.tag;
      a_ev.stripe = admit.stripe;
    end else begin
      a_ev.kind = EV_SWEEP;
      a_ev.job  = sweep_ptr;
    end
  end

  assign a_job = a_ev.job[JOB_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Job table and sweep fields
  // ---------------------------------------------------------------------------
  // The read is dropped when the write stage holds the same job, whose new
  // state is then taken from the forwarding register instead.
  eu_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(job_state_t))
  ) u_jobs (
      .clk  (clk),
      .re   (a_valid && !(c_valid && c_job[JOB_IDX_W-1:0] == a_job)),
      .raddr(a_job),
      .rdata(job_rdata),
      .we   (c_valid),
      .waddr(c_job[JOB_IDX_W-1:0]),
      .wdata(c_state)
  );

  eu_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(sweep_info_t))
  ) u_sweep_info (
      .clk  (clk),
      .re   (take_sweep),
      .raddr(sweep_ptr[JOB_IDX_W-1:0]),
      .rdata(sweep_rdata),
      .we   (take_req),
      .waddr(admit.job[JOB_IDX_W-1:0]),
      .wdata({admit.parent, admit.deadline})
  );

  assign sweep_step = !sweep_want || take_sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_time       <= '0;
      default_deadline <= '0;
    end else begin
      guard_time       <= time_us + cfg_q.deadline_guard;
      default_deadline <= time_us + cfg_q.deadline_default;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_ev    <= '0;
      b_hit_c <= 1'b0;
      b_hit_d <= 1'b0;
      c_valid <= 1'b0;
      c_job   <= '0;
      c_slot  <= '0;
      c_state <= '0;
      c_act   <= '0;
      d_state <= '0;
    end else begin
      b_valid <= a_valid;
      b_ev    <= a_ev;
      b_hit_c <= b_valid && (b_ev.job[JOB_IDX_W-1:0] == a_job);
      b_hit_d <= c_valid && (c_job[JOB_IDX_W-1:0] == a_job);
      c_valid <= b_valid;
      c_job   <= b_ev.job;
      c_slot  <= b_ev.slot;
      c_state <= b_nxt;
      c_act   <= b_valid ? b_act : '0;
      d_state <= c_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Step stage
  // ---------------------------------------------------------------------------
  assign b_old = b_hit_c ? c_state : (b_hit_d ? d_state : job_rdata);
  assign deadline_left = sweep_rdata.deadline - guard_time;
  assign b_expired = deadline_left[DEADLINE_W-1];
  assign parent_idx = sweep_rdata.parent[JOB_IDX_W-1:0];
  assign b_parent_gone = ended_jobs[parent_idx] || stopped_jobs[parent_idx];
  assign b_die_free    = stat.die_idle[b_old.die] && !(c_valid && c_act.link && c_state.die == b_old.die);

  eu_seq_step u_step (
      .retry_count (cfg_q.retry_count),
      .retry_offset(cfg_q.retry_offset),
      .break_even  (cfg_q.break_even),
      .ev          (b_ev),
      .old         (b_old),
      .expired     (b_expired),
      .parent_gone (b_parent_gone),
      .die_free    (b_die_free),
      .nxt         (b_nxt),
      .act         (b_act)
  );

  // ---------------------------------------------------------------------------
  // Write stage state and counters
  // ---------------------------------------------------------------------------
  assign freed = c_valid && c_act.free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_jobs  <= '0;
      ended_jobs   <= '0;
      stopped_jobs <= '0;
      rebuild_wait <= 1'b0;
      note_wait    <= 1'b0;
      lookups      <= '0;
      recovering   <= '0;
      sweep_ptr    <= '0;
      sweep_hold   <= '0;
    end else begin
      rebuild_wait <= rebuild.evt_valid && !take_rebuild;
      note_wait    <= note.valid && !take_note;
      if (c_valid) begin
        active_jobs[c_job[JOB_IDX_W-1:0]] <= c_state.active;
        ended_jobs[c_job[JOB_IDX_W-1:0]]  <= c_state.ended;
      end
      if (c_valid && c_act.stop_set) begin
        stopped_jobs[c_job[JOB_IDX_W-1:0]] <= 1'b1;
      end else if (c_valid && c_act.stop_clear) begin
        stopped_jobs[c_job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (take_req) begin
        lookups <= lookups + 1'b1;
      end else if (take_rsp) begin
        lookups <= lookups - 1'b1;
      end
      recovering <= recovering + COUNT_W'(c_act.recover_start) - COUNT_W'(c_act.recover_end);
      if (sweep_step) begin
        sweep_ptr  <= (sweep_ptr == LAST_JOB) ? '0 : sweep_ptr + 1'b1;
        sweep_hold <= '0;
      end else if (sweep_hold != 2'(SWEEP_HOLD)) begin
        sweep_hold <= sweep_hold + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die queues and descriptor issue
  // ---------------------------------------------------------------------------
  eu_seq_dies #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_dies (
      .clk             (clk),
      .rst_n           (rst_n),
      .die_credits     (cfg_q.die_credits),
      .soft_delta      (cfg_q.soft_delta),
      .static_we       (take_req),
      .static_job      (admit.job),
      .static_data     ({admit.dest, admit.tag, admit.die, admit.block, admit.page, admit.cw}),
      .ended_jobs      (ended_jobs),
      .link_valid      (c_valid && c_act.link),
      .link_die        (c_state.die),
      .link_job        (c_job),
      .link_issue      (c_act.issue),
      .head_valid      (head_valid),
      .head_job        (head_job),
      .head_issued     (head_issued),
      .head_take       (take_head),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc            (desc),
      .desc_ctx        (desc_ctx),
      .die_credit_valid(die_credit_valid),
      .die_credit_die  (die_credit_die),
      .die_idle        (stat.die_idle),
      .credits_out     (stat.die_credits_out)
  );

  assign patrol.die_idle = stat.die_idle;

  // ---------------------------------------------------------------------------
  // Context pulses and status requests
  // ---------------------------------------------------------------------------
  eu_seq_end #(
      .NUM_JOBS(NUM_JOBS)
  ) u_end (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_take      (desc_valid && desc_ready),
      .desc_job       (desc.job),
      .desc_ctx       (desc_ctx),
      .ended_jobs     (ended_jobs),
      .end_push       (c_valid && c_act.end_push),
      .end_in         ({c_job, c_state.tag, c_state.retries, c_act.path, c_state.kind}),
      .end_in_ready   (end_in_ready),
      .end_count      (end_count),
      .step_push      (c_valid && c_act.status_push),
      .step_status    ({c_job, c_act.outcome, c_act.path, c_act.iterations}),
      .ctx_valid      (ctx.valid),
      .ctx_ended      (ctx.ended),
      .ctx_job        (ctx.job),
      .ctx_info       (ctx.info),
      .status_valid   (status_req.valid),
      .status_ready   (status_req.ready),
      .status_head    (status_head),
      .status_push    (status_push),
      .status_in      (status_in),
      .status_in_ready(status_in_ready),
      .status_count   (status_count),
      .reend_valid    (reend_valid)
  );

  assign status_req.job        = status_head.job;
  assign status_req.outcome    = status_head.outcome;
  assign status_req.path       = status_head.path;
  assign status_req.iterations = status_head.iterations;

  // ---------------------------------------------------------------------------
  // Decoder dispatch
  // ---------------------------------------------------------------------------
  eu_seq_disp #(
      .NUM_JOBS(NUM_JOBS),
      .WIDTH   ($bits(dispatch_entry_t)),
      .DEPTH   (NUM_JOBS)
  ) u_disp (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (c_valid && c_act.dispatch_push),
      .in_ready  (disp_in_ready),
      .in_data   ({c_job, c_slot, c_act.keep}),
      .count     (disp_count),
      .ended_jobs(ended_jobs),
      .head_data (disp_head),
      .head_pop  (disp_pop),
      .drop_req  (disp_drop),
      .drop_take (take_drop),
      .out_valid (bf_dispatch.valid),
      .out_ready (bf_dispatch.ready),
      .out_data  ({bf_dispatch.job, bf_dispatch.slot, bf_dispatch.keep})
  );

  assign ms_in = '{job: c_job, slot: c_state.slot, llr_sel: {c_state.ptype, c_state.llr_field}};

  eu_seq_disp #(
      .NUM_JOBS(NUM_JOBS),
      .WIDTH   ($bits(ms_entry_t)),
      .DEPTH   (MS_DEPTH)
  ) u_ms (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (c_valid && c_act.ms_push),
      .in_ready  (ms_in_ready),
      .in_data   (ms_in),
      .count     (ms_count),
      .ended_jobs(ended_jobs),
      .head_data (ms_head),
      .head_pop  (ms_pop),
      .drop_req  (ms_drop),
      .drop_take (take_ms_drop),
      .out_valid (ms_dispatch.valid),
      .out_ready (ms_dispatch.ready),
      .out_data  ({ms_dispatch.job, ms_dispatch.slot, ms_dispatch.llr_sel})
  );

  // ---------------------------------------------------------------------------
  // Record requests
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH($bits(rec_entry_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.rec_push),
      .in_ready (rec_in_ready),
      .in_data  ({c_act.rec_op, c_job, c_state.die, c_state.block, c_act.rec_best}),
      .out_valid(rec.req_valid),
      .out_ready(rec.req_ready),
      .out_data (rec_head),
      .count    (rec_count)
  );

  always_comb begin
    rec.req_op                = rec_head.op;
    rec.req_id                = rec_head.job;
    rec.req_die               = rec_head.die;
    rec.req_block             = rec_head.block;
    rec.req_record            = '0;
    rec.req_record.best_retry = rec_head.best_retry;
  end

  // ---------------------------------------------------------------------------
  // Rebuild requests
  // ---------------------------------------------------------------------------
  eu_seq_rebuild #(
      .NUM_JOBS(NUM_JOBS)
  ) u_rebuild (
      .clk(clk),
      .rst_n(rst_n),
      .info_we(take_req && admit.dest == DEST_HOST),
      .info_job(admit.job),
      .info({
        admit.die, admit.block, admit.page, admit.cw, admit.ptype, admit.group, admit.deadline
      }),
      .push_valid(c_valid && c_act.rebuild_push),
      .push_job(c_job),
      .push_ready(rebuild_in_ready),
      .pending(rebuild_count),
      .req_valid(rebuild.req_valid),
      .req_ready(rebuild.req_ready),
      .req_job(rebuild.req_job),
      .req_info({
        rebuild.req_die,
        rebuild.req_block,
        rebuild.req_page,
        rebuild.req_cw,
        rebuild.req_ptype,
        rebuild.req_group,
        rebuild.req_deadline
      })
  );

  assign rebuild.ended        = MAX_JOBS'(ended_jobs);

  // ---------------------------------------------------------------------------
  // Member and patrol results
  // ---------------------------------------------------------------------------
  assign freed_tag            = eu_member_tag_t'(c_state.tag);

  assign member.rpt_valid     = freed && c_state.kind == DEST_MEMBER;
  assign member.rpt_job       = c_job;
  assign member.rpt_parent    = freed_tag.parent;
  assign member.rpt_acc       = freed_tag.acc;
  assign member.rpt_result    = member_result_e'(c_state.result);
  assign member.rpt_slot      = c_state.slot;

  assign patrol.rpt_valid     = freed && c_state.kind == DEST_PATROL;
  assign patrol.rpt_cursor    = c_state.tag[CURSOR_W-1:0];
  assign patrol.rpt_result    = patrol_result_e'(c_state.result);

  // ---------------------------------------------------------------------------
  // Releases, gate clears, events and status
  // ---------------------------------------------------------------------------
  assign rel.valid            = c_valid && c_act.release_slot;
  assign rel.slot             = c_act.release_index;
  assign gate_clr.valid       = freed;
  assign gate_clr.job         = c_job;

  assign evt                  = c_valid ? c_act.evt : '0;
  assign stat.jobs_used       = used_jobs;
  assign stat.jobs_recovering = recovering;

endmodule
