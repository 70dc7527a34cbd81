// =============================================================================
// eu_seq.sv : job table, recovery ladder and descriptor issue
// =============================================================================

module eu_seq
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_DIES = 64,
    parameter int NUM_ACC  = 2,
    parameter int NUM_SOFT = 8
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

    // Soft slot freed by eu_llr
    input logic llr_release,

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
  localparam int HELD_W = $clog2(NUM_JOBS + 1);

  localparam logic [LOOKUP_W-1:0] LOOKUP_CAP_C = LOOKUP_W'(LOOKUP_CAP);
  localparam logic [COUNT_W-1:0] SOFT_LIMIT = COUNT_W'(NUM_SOFT);
  // Cycles from a leave until its count reaches soft_room
  localparam logic [1:0] LEAVE_GAP = 2'd3;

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
  logic                                          aside_in_ready;
  logic            [     $clog2(NUM_JOBS+1)-1:0] aside_count;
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
  logic            [                COUNT_W-1:0] used_jobs;
  logic            [               LOOKUP_W-1:0] lookups;
  logic            [                COUNT_W-1:0] recovering;
  logic                                          rec_space;
  logic                                          end_space;
  logic                                          admit_room;
  logic                                          admit_slot;
  logic                                          admit_turn;
  admit_t                                        admit;

  logic            [                  JOB_W-1:0] sweep_ptr;
  logic            [             DEADLINE_W-1:0] default_deadline;

  logic                                          disp_drop;
  ms_entry_t                                     ms_in;
  logic                                          ms_drop;

  logic                                          aside_valid;
  aside_entry_t                                  aside_head;
  logic            [                  JOB_W-1:0] aside_job;
  logic                                          aside_ended;
  logic                                          aside_loose;
  logic                                          llr_release_q;
  logic            [                COUNT_W-1:0] job_held;
  logic            [                 HELD_W-1:0] ms_held;
  logic            [                COUNT_W-1:0] uncounted_reads;
  logic            [                COUNT_W-1:0] spoken;
  logic            [                COUNT_W-1:0] spare;
  logic                                          soft_room;
  logic                                          reserve_room;
  logic                                          ms_bound;
  logic                                          ms_room;
  logic            [                        1:0] leave_gap;
  logic                                          leave_valid;

  rec_entry_t                                    rec_head;
  status_entry_t                                 status_head;
  logic                                          freed;

  logic                                          take_head;
  logic                                          take_rsp;
  logic                                          take_verdict;
  logic                                          take_arrival;
  logic                                          take_drop;
  logic                                          take_ms_drop;
  logic                                          take_req;
  logic                                          take_sweep;
  logic                                          take_leave;
  logic                                          a_valid;
  seq_event_t                                    a_ev;

  // The step stage and the unused fields of the write stage are observed
  // only by eu_seq_chk
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          b_valid;
  seq_event_t                                    b_ev;
  job_state_t                                    b_old;

  logic                                          c_valid;
  logic            [                  JOB_W-1:0] c_job;
  logic            [                 SLOT_W-1:0] c_slot;
  job_state_t                                    c_state;
  step_action_t                                  c_act;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The registers are sampled on entry, so no path starts at eu_regs. The
  // copy is cleared by reset and loaded from the next cycle, and its zero
  // limits admit no job in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg;
    end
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

  // ---------------------------------------------------------------------------
  // Event arbiter
  // ---------------------------------------------------------------------------
  eu_seq_arb #(
      .NUM_JOBS(NUM_JOBS)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_jobs    (active_jobs),
      .ended_jobs     (ended_jobs),
      .end_space      (end_space),
      .rec_space      (rec_space),
      .verdict_valid  (verdict_valid),
      .verdict_head   (verdict_head),
      .take_verdict   (take_verdict),
      .arrival_valid  (arrival_valid),
      .arrival_head   (arrival_head),
      .take_arrival   (take_arrival),
      .rsp_valid      (rsp_valid),
      .rsp_head       (rsp_head),
      .take_rsp       (take_rsp),
      .head_valid     (head_valid),
      .head_job       (head_job),
      .head_issued    (head_issued),
      .take_head      (take_head),
      .disp_drop      (disp_drop),
      .disp_head      (disp_head),
      .take_drop      (take_drop),
      .ms_drop        (ms_drop),
      .ms_head        (ms_head),
      .take_ms_drop   (take_ms_drop),
      .leave_valid    (leave_valid),
      .leave_job      (aside_job),
      .take_leave     (take_leave),
      .note_valid     (note.valid),
      .note_ready     (note.ready),
      .note_job       (note.job),
      .note_source    (note.source),
      .note_result    (note.result),
      .note_iterations(note.iterations),
      .rebuild_valid  (rebuild.evt_valid),
      .rebuild_ready  (rebuild.evt_ready),
      .rebuild_job    (rebuild.evt_job),
      .rebuild_kind   (rebuild.evt_kind),
      .admit_turn     (admit_turn),
      .take_req       (take_req),
      .admit          (admit),
      .admit_slot     (admit_slot),
      .take_sweep     (take_sweep),
      .sweep_ptr      (sweep_ptr),
      .a_valid        (a_valid),
      .a_ev           (a_ev)
  );

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------
  eu_seq_table #(
      .NUM_JOBS(NUM_JOBS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .retry_count     (cfg_q.retry_count),
      .retry_offset    (cfg_q.retry_offset),
      .break_even      (cfg_q.break_even),
      .deadline_guard  (cfg_q.deadline_guard),
      .deadline_default(cfg_q.deadline_default),
      .time_us         (time_us),
      .a_valid         (a_valid),
      .a_ev            (a_ev),
      .take_sweep      (take_sweep),
      .sweep_ptr       (sweep_ptr),
      .take_req        (take_req),
      .take_rsp        (take_rsp),
      .admit           (admit),
      .default_deadline(default_deadline),
      .die_idle        (stat.die_idle),
      .ms_room         (ms_room),
      .b_valid         (b_valid),
      .b_ev            (b_ev),
      .b_old           (b_old),
      .c_valid         (c_valid),
      .c_job           (c_job),
      .c_slot          (c_slot),
      .c_state         (c_state),
      .c_act           (c_act),
      .active_jobs     (active_jobs),
      .ended_jobs      (ended_jobs),
      .lookups         (lookups),
      .recovering      (recovering)
  );

  assign freed = c_valid && c_act.free;

  // ---------------------------------------------------------------------------
  // Held reads with sensings
  // ---------------------------------------------------------------------------
  // A read with sensings waits here in arrival order and joins its die queue
  // only while the soft slots spoken for leave room, so no die senses a read
  // that must then wait for eu_llr to free a slot. job_held counts the jobs of
  // eu_seq_step, ms_held the jobs queued for eu_ms until eu_llr frees their
  // slot or an ended one is dropped, and uncounted_reads the first reads with
  // sensings that left uncounted. While one of those is out, a Soft rung read
  // leaves and a first read goes on to eu_ms only with a slot to spare.
  // After a leave the next one waits LEAVE_GAP cycles, until the counts
  // include that leave. A give-up decided within those cycles takes the
  // bound of a counted leave, because its counts may still miss the leave.
  eu_fifo #(
      .WIDTH($bits(aside_entry_t)),
      .DEPTH(NUM_JOBS)
  ) u_aside_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.aside),
      .in_ready (aside_in_ready),
      .in_data  ({c_job, c_state.rung == RUNG_SOFT}),
      .out_valid(aside_valid),
      .out_ready(take_leave),
      .out_data (aside_head),
      .count    (aside_count)
  );

  assign aside_job = aside_head.job;
  assign leave_valid = aside_valid && (leave_gap == '0) &&
      (aside_ended || (aside_loose ? soft_room : reserve_room));

  assign spoken = job_held + COUNT_W'(ms_held);
  assign spare = COUNT_W'(uncounted_reads != '0);
  assign ms_room = (leave_gap == '0) ? ms_bound : reserve_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_release_q   <= 1'b0;
      job_held        <= '0;
      ms_held         <= '0;
      uncounted_reads <= '0;
      soft_room       <= 1'b0;
      reserve_room    <= 1'b0;
      ms_bound        <= 1'b0;
      leave_gap       <= '0;
      aside_ended     <= 1'b0;
      aside_loose     <= 1'b0;
    end else begin
      llr_release_q <= llr_release;
      job_held <= job_held + COUNT_W'(c_valid && c_act.count_up) -
          COUNT_W'(c_valid && c_act.count_down);
      ms_held <= ms_held + HELD_W'(c_valid && c_act.ms_push) -
          HELD_W'(c_valid && c_act.ms_gone) - HELD_W'(llr_release_q);
      uncounted_reads <= uncounted_reads + COUNT_W'(c_valid && c_act.uncounted_up) -
          COUNT_W'(c_valid && c_act.uncounted_down);
      soft_room <= (spoken < SOFT_LIMIT);
      reserve_room <= (spoken + spare < SOFT_LIMIT);
      ms_bound <= (spoken + spare <= SOFT_LIMIT);
      if (take_leave) begin
        leave_gap <= LEAVE_GAP;
      end else if (leave_gap != '0) begin
        leave_gap <= leave_gap - 1'b1;
      end
      aside_ended <= aside_valid && !take_leave && ended_jobs[aside_job[JOB_IDX_W-1:0]];
      aside_loose <= aside_valid && !take_leave && !aside_head.reserve;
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
      .desc_valid     (desc_valid),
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
