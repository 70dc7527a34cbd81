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
    // The tick prescaler belongs to eu_regs, and the patrol cap has no
    // patrol request to limit in this build
    /* verilator lint_off UNUSEDSIGNAL */
    input eu_seq_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [DEADLINE_W-1:0] time_us,

    // Requests
    input  logic    req_valid,
    output logic    req_ready,
    // Stripe fields are for the rebuild rung
    /* verilator lint_off UNUSEDSIGNAL */
    input  eu_req_t req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptors and die credits
    output logic                 desc_valid,
    input  logic                 desc_ready,
    output eu_desc_t             desc,
    input  logic                 die_credit_valid,
    input  logic     [DIE_W-1:0] die_credit_die,

    // Unit links
    eu_ctx_if.src        ctx,
    eu_verdict_if.dst    verdict,
    eu_arrival_if.dst    arrival,
    eu_slot_rel_if.src   rel,
    eu_dispatch_if.src   bf_dispatch,
    eu_ms_dispatch_if.src ms_dispatch,
    eu_note_if.dst       note,
    eu_status_req_if.src status_req,
    eu_gate_clr_if.src   gate_clr,
    eu_rec_if.client     rec,

    // Events and status
    output eu_seq_evt_t  evt,
    output eu_seq_stat_t stat
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int COUNT_W = JOB_W + 1;
  localparam int HOST_MAX = NUM_JOBS - 4 * NUM_ACC;
  localparam int LOOKUP_W = $clog2(LOOKUP_CAP + 1);

  localparam logic [COUNT_W-1:0] HOST_MAX_C = COUNT_W'(HOST_MAX);
  localparam logic [COUNT_W-1:0] JOBS_C = COUNT_W'(NUM_JOBS);
  localparam logic [JOB_W-1:0] LAST_JOB = JOB_W'(NUM_JOBS - 1);
  localparam logic [LOOKUP_W-1:0] LOOKUP_CAP_C = LOOKUP_W'(LOOKUP_CAP);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Queue counts and input-side readies are observed only by eu_seq_chk.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          rsp_in_ready;
  logic                                          verdict_in_ready;
  logic                                          arrival_in_ready;
  logic                                          disp_in_ready;
  logic                                          ms_in_ready;
  logic                                          status_in_ready;
  logic                                          free_in_ready;
  logic                                          end_in_ready;
  logic                                          rec_in_ready;
  logic            [   $clog2(LOOKUP_CAP+1)-1:0] rsp_count;
  logic            [$clog2(VERDICT_DEPTH+1)-1:0] verdict_count;
  logic            [$clog2(ARRIVAL_DEPTH+1)-1:0] arrival_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] disp_count;
  logic            [     $clog2(MS_DEPTH+1)-1:0] ms_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] status_count;
  logic            [     $clog2(NUM_JOBS+1)-1:0] free_count;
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
  logic            [                COUNT_W-1:0] fresh;
  logic                                          fresh_left;
  logic            [                  JOB_W-1:0] free_head;
  logic                                          free_valid;
  logic            [                  JOB_W-1:0] alloc_job;
  logic            [                COUNT_W-1:0] host_jobs;
  logic            [                COUNT_W-1:0] host_cap;
  logic            [               LOOKUP_W-1:0] lookups;
  logic            [                COUNT_W-1:0] recovering;
  logic                                          rec_space;
  logic                                          end_space;
  logic                                          admit_ok;

  logic            [                  JOB_W-1:0] sweep_ptr;
  logic                                          sweep_want;
  logic                                          sweep_step;
  logic            [                        1:0] sweep_hold;
  logic                                          sweep_force;
  logic            [             DEADLINE_W-1:0] guard_time;
  logic            [             DEADLINE_W-1:0] default_deadline;
  logic            [             DEADLINE_W-1:0] deadline_rdata;
  logic            [             DEADLINE_W-1:0] deadline_left;

  dispatch_entry_t                               skid_in;
  logic                                          skid_in_valid;
  logic                                          skid_in_ready;
  dispatch_entry_t                               skid_head;
  logic                                          skid_valid;
  logic                                          skid_ready;
  logic                                          drop_req;
  logic                                          disp_load;
  logic                                          disp_valid;
  dispatch_entry_t                               disp_reg;

  ms_entry_t                                     ms_in;
  ms_entry_t                                     ms_skid_in;
  logic                                          ms_skid_in_valid;
  logic                                          ms_skid_in_ready;
  ms_entry_t                                     ms_skid_head;
  logic                                          ms_skid_valid;
  logic                                          ms_skid_ready;
  logic                                          ms_drop_req;
  logic                                          ms_load;
  logic                                          ms_valid;
  ms_entry_t                                     ms_reg;

  end_entry_t                                    end_head;
  logic            [                  JOB_W-1:0] reend_job;
  logic            [                  TAG_W-1:0] reend_tag;
  logic            [                RETRY_W-1:0] reend_retries;
  logic                                          reend_valid;
  logic                                          reend_send;
  logic                                          end_free;
  status_entry_t                                 status_in;
  logic                                          status_push;
  logic                                          end_valid;
  logic                                          end_send;
  logic                                          desc_take;
  rec_entry_t                                    rec_head;
  status_entry_t                                 status_head;

  logic                                          pulse_busy;
  logic                                          head_busy;
  logic                                          take_head;
  logic                                          take_rsp;
  logic                                          take_verdict;
  logic                                          take_arrival;
  logic                                          take_drop;
  logic                                          take_ms_drop;
  logic                                          take_note;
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

  logic                                          c_valid;
  logic            [                  JOB_W-1:0] c_job;
  logic            [                 SLOT_W-1:0] c_slot;
  job_state_t                                    c_state;
  step_action_t                                  c_act;
  job_state_t                                    d_state;

  // ---------------------------------------------------------------------------
  // Pulse inputs
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(LOOKUP_CAP)
  ) u_rsp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec.rsp_valid && rec.rsp_op == REC_LOOKUP),
      .in_ready (rsp_in_ready),
      .in_data  ({
        rec.rsp_id, rec.rsp_record.best_retry, rec.rsp_record.error_pages, rec.rsp_record.llr_field
      }),
      .out_valid(rsp_valid),
      .out_ready(take_rsp),
      .out_data (rsp_head),
      .count    (rsp_count)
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
  // Admission limits
  // ---------------------------------------------------------------------------
  assign host_cap = (cfg.host_limit < HOST_MAX_C) ? cfg.host_limit : HOST_MAX_C;
  assign fresh_left = (fresh < JOBS_C);
  assign alloc_job = fresh_left ? fresh[JOB_W-1:0] : free_head;
  assign rec_space = (int'(rec_count) <= REC_DEPTH - 3);
  assign end_space = (int'(end_count) <= END_DEPTH - 3);
  assign admit_ok   = (host_jobs < host_cap) && (fresh_left || free_valid) &&
                      (lookups < LOOKUP_CAP_C) && rec_space;

  assign sweep_want = active_jobs[sweep_ptr[JOB_IDX_W-1:0]] && !ended_jobs[sweep_ptr[JOB_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Event arbiter, fixed priority
  // ---------------------------------------------------------------------------
  // Pulse inputs go first, so their queues stay short. Descriptor issue
  // follows, and every later source can wait. After SWEEP_HOLD cycles
  // without a sweep slot the sweep takes the table ahead of everything, so
  // every job is checked at least once in 4 x NUM_JOBS cycles.
  assign sweep_force = (sweep_hold == 2'(SWEEP_HOLD)) && sweep_want && end_space;

  assign pulse_busy = verdict_valid || arrival_valid || rsp_valid;
  assign head_busy = pulse_busy || head_valid || drop_req || ms_drop_req;

  assign take_verdict = !sweep_force && verdict_valid;
  assign take_arrival = !sweep_force && !verdict_valid && arrival_valid;
  assign take_rsp = !sweep_force && !verdict_valid && !arrival_valid && rsp_valid;
  assign take_head = !sweep_force && !pulse_busy && head_valid;
  assign take_drop = !sweep_force && !pulse_busy && !head_valid && drop_req;
  assign take_ms_drop = !sweep_force && !pulse_busy && !head_valid && !drop_req && ms_drop_req;
  assign note.ready = !sweep_force && !head_busy && rec_space;
  assign take_note = note.valid && note.ready;
  assign req_ready = !sweep_force && !head_busy && !note.valid && admit_ok;
  assign take_req = req_valid && req_ready;
  assign take_sweep = sweep_force ||
      (!head_busy && !note.valid && !take_req && sweep_want && end_space);
  assign a_valid = take_verdict || take_arrival || take_rsp || take_head || take_drop ||
      take_ms_drop || take_note || take_req || take_sweep;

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
      a_ev.best_retry  = rsp_head.best_retry;
      a_ev.error_pages = rsp_head.error_pages;
      a_ev.llr_field   = rsp_head.llr_field;
    end else if (take_head) begin
      a_ev.kind = head_issued ? EV_ISSUE : EV_SKIP;
      a_ev.job  = head_job;
    end else if (take_drop) begin
      a_ev.kind = EV_DROP;
      a_ev.job  = skid_head.job;
      a_ev.slot = skid_head.slot;
    end else if (take_ms_drop) begin
      a_ev.kind = EV_MS_DROP;
      a_ev.job  = ms_skid_head.job;
      a_ev.slot = ms_skid_head.slot;
    end else if (take_note) begin
      a_ev.kind       = EV_NOTE;
      a_ev.job        = note.job;
      a_ev.src        = note.source;
      a_ev.result     = note.result;
      a_ev.iterations = note.iterations;
    end else if (take_req) begin
      a_ev.kind  = EV_REQ;
      a_ev.job   = alloc_job;
      a_ev.die   = req.die;
      a_ev.block = req.block;
      a_ev.ptype = req.ptype;
      a_ev.tag   = req.tag;
    end else begin
      a_ev.kind = EV_SWEEP;
      a_ev.job  = sweep_ptr;
    end
  end

  assign a_job = a_ev.job[JOB_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Job table, deadlines and free list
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
      .WIDTH(DEADLINE_W)
  ) u_deadlines (
      .clk  (clk),
      .re   (take_sweep),
      .raddr(sweep_ptr[JOB_IDX_W-1:0]),
      .rdata(deadline_rdata),
      .we   (take_req),
      .waddr(alloc_job[JOB_IDX_W-1:0]),
      .wdata((req.deadline != '0) ? req.deadline : default_deadline)
  );

  eu_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_JOBS)
  ) u_free_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.free),
      .in_ready (free_in_ready),
      .in_data  (c_job),
      .out_valid(free_valid),
      .out_ready(take_req && !fresh_left),
      .out_data (free_head),
      .count    (free_count)
  );

  assign default_deadline = time_us + cfg.deadline_default;
  assign sweep_step = !sweep_want || take_sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_time <= '0;
    end else begin
      guard_time <= time_us + cfg.deadline_guard;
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
  assign b_old         = b_hit_c ? c_state : (b_hit_d ? d_state : job_rdata);
  assign deadline_left = deadline_rdata - guard_time;
  assign b_expired     = deadline_left[DEADLINE_W-1];

  eu_seq_step u_step (
      .retry_count (cfg.retry_count),
      .retry_offset(cfg.retry_offset),
      .break_even  (cfg.break_even),
      .ev          (b_ev),
      .old         (b_old),
      .expired     (b_expired),
      .nxt         (b_nxt),
      .act         (b_act)
  );

  // ---------------------------------------------------------------------------
  // Write stage state and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_jobs <= '0;
      ended_jobs  <= '0;
      fresh       <= '0;
      host_jobs   <= '0;
      lookups     <= '0;
      recovering  <= '0;
      sweep_ptr   <= '0;
      sweep_hold  <= '0;
    end else begin
      if (c_valid) begin
        active_jobs[c_job[JOB_IDX_W-1:0]] <= c_state.active;
        ended_jobs[c_job[JOB_IDX_W-1:0]]  <= c_state.ended;
      end
      if (take_req && fresh_left) begin
        fresh <= fresh + 1'b1;
      end
      if (take_req && !(c_valid && c_act.free)) begin
        host_jobs <= host_jobs + 1'b1;
      end else if (!take_req && c_valid && c_act.free) begin
        host_jobs <= host_jobs - 1'b1;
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
      .die_credits     (cfg.die_credits),
      .soft_delta      (cfg.soft_delta),
      .static_we       (take_req),
      .static_job      (alloc_job),
      .static_data     ({req.tag, req.die, req.block, req.page, req.cw}),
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

  // Context pulses: the issue takes the cycle of its handshake and the end
  // pulse of a deadline goes out as soon as the port is free, even while the
  // job still holds the descriptor register. The deadline status is queued
  // only with the end pulse, so that eu_out holds the tag when it claims.
  // The issue pulse of a descriptor taken after its job ended clears the
  // ended flag in eu_ingress again, so a second end pulse follows it, in the
  // next cycle because descriptor handshakes are at least four cycles apart.
  assign desc_take  = desc_valid && desc_ready;
  assign reend_send = reend_valid && !desc_take;
  assign end_free   = !desc_take && !reend_valid && !(c_valid && c_act.status_push);
  assign end_send   = end_valid && end_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reend_valid <= 1'b0;
    end else if (desc_take) begin
      reend_valid <= ended_jobs[desc.job[JOB_IDX_W-1:0]];
    end else if (reend_send) begin
      reend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      reend_job     <= desc.job;
      reend_tag     <= desc_ctx.tag;
      reend_retries <= desc_ctx.retries;
    end
  end

  always_comb begin
    ctx.valid = desc_take || reend_send || end_send;
    ctx.ended = !desc_take;
    ctx.info  = desc_ctx;
    if (desc_take) begin
      ctx.job = desc.job;
    end else if (reend_send) begin
      ctx.job          = reend_job;
      ctx.info         = '0;
      ctx.info.pool    = POOL_NORMAL;
      ctx.info.dest    = DEST_HOST;
      ctx.info.tag     = reend_tag;
      ctx.info.retries = reend_retries;
    end else begin
      ctx.job          = end_head.job;
      ctx.info         = '0;
      ctx.info.pool    = POOL_NORMAL;
      ctx.info.dest    = DEST_HOST;
      ctx.info.tag     = end_head.tag;
      ctx.info.retries = end_head.retries;
    end
  end

  eu_fifo #(
      .WIDTH($bits(end_entry_t)),
      .DEPTH(END_DEPTH)
  ) u_end_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.end_push),
      .in_ready (end_in_ready),
      .in_data  ({c_job, c_state.tag, c_state.retries, c_act.path}),
      .out_valid(end_valid),
      .out_ready(end_send),
      .out_data (end_head),
      .count    (end_count)
  );

  // ---------------------------------------------------------------------------
  // Decoder dispatch
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH($bits(dispatch_entry_t)),
      .DEPTH(NUM_JOBS)
  ) u_disp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.dispatch_push),
      .in_ready (disp_in_ready),
      .in_data  ({c_job, c_slot, c_act.keep}),
      .out_valid(skid_in_valid),
      .out_ready(skid_in_ready),
      .out_data (skid_in),
      .count    (disp_count)
  );

  eu_skid #(
      .WIDTH($bits(dispatch_entry_t))
  ) u_disp_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_head)
  );

  assign drop_req   = skid_valid && ended_jobs[skid_head.job[JOB_IDX_W-1:0]];
  assign disp_load  = skid_valid && !drop_req && (!disp_valid || bf_dispatch.ready);
  assign skid_ready = disp_load || take_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disp_valid <= 1'b0;
    end else if (disp_load) begin
      disp_valid <= 1'b1;
    end else if (bf_dispatch.ready) begin
      disp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_load) begin
      disp_reg <= skid_head;
    end
  end

  assign bf_dispatch.valid = disp_valid;
  assign bf_dispatch.job   = disp_reg.job;
  assign bf_dispatch.slot  = disp_reg.slot;
  assign bf_dispatch.keep  = disp_reg.keep;

  // ---------------------------------------------------------------------------
  // Soft decode dispatch
  // ---------------------------------------------------------------------------
  assign ms_in = '{job: c_job, slot: c_state.slot, llr_sel: {c_state.ptype, c_state.llr_field}};

  eu_fifo #(
      .WIDTH($bits(ms_entry_t)),
      .DEPTH(MS_DEPTH)
  ) u_ms_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid && c_act.ms_push),
      .in_ready (ms_in_ready),
      .in_data  (ms_in),
      .out_valid(ms_skid_in_valid),
      .out_ready(ms_skid_in_ready),
      .out_data (ms_skid_in),
      .count    (ms_count)
  );

  eu_skid #(
      .WIDTH($bits(ms_entry_t))
  ) u_ms_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ms_skid_in_valid),
      .in_ready (ms_skid_in_ready),
      .in_data  (ms_skid_in),
      .out_valid(ms_skid_valid),
      .out_ready(ms_skid_ready),
      .out_data (ms_skid_head)
  );

  assign ms_drop_req   = ms_skid_valid && ended_jobs[ms_skid_head.job[JOB_IDX_W-1:0]];
  assign ms_load       = ms_skid_valid && !ms_drop_req && (!ms_valid || ms_dispatch.ready);
  assign ms_skid_ready = ms_load || take_ms_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ms_valid <= 1'b0;
    end else if (ms_load) begin
      ms_valid <= 1'b1;
    end else if (ms_dispatch.ready) begin
      ms_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ms_load) begin
      ms_reg <= ms_skid_head;
    end
  end

  assign ms_dispatch.valid   = ms_valid;
  assign ms_dispatch.job     = ms_reg.job;
  assign ms_dispatch.slot    = ms_reg.slot;
  assign ms_dispatch.llr_sel = ms_reg.llr_sel;

  // ---------------------------------------------------------------------------
  // Status requests
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH($bits(status_entry_t)),
      .DEPTH(NUM_JOBS)
  ) u_status_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_push),
      .in_ready (status_in_ready),
      .in_data  (status_in),
      .out_valid(status_req.valid),
      .out_ready(status_req.ready),
      .out_data (status_head),
      .count    (status_count)
  );

  assign status_push = (c_valid && c_act.status_push) || end_send;

  always_comb begin
    if (end_send) begin
      status_in = '{
          job: end_head.job,
          outcome: OUTCOME_DEADLINE,
          path: end_head.path,
          iterations: '0
      };
    end else begin
      status_in = '{
          job: c_job,
          outcome: c_act.outcome,
          path: c_act.path,
          iterations: c_act.iterations
      };
    end
  end

  assign status_req.job        = status_head.job;
  assign status_req.outcome    = status_head.outcome;
  assign status_req.path       = status_head.path;
  assign status_req.iterations = status_head.iterations;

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
  // Releases, gate clears, events and status
  // ---------------------------------------------------------------------------
  assign rel.valid            = c_valid && c_act.release_slot;
  assign rel.slot             = c_act.release_index;
  assign gate_clr.valid       = c_valid && c_act.free;
  assign gate_clr.job         = c_job;

  assign evt                  = c_valid ? c_act.evt : '0;
  assign stat.jobs_used       = host_jobs;
  assign stat.jobs_recovering = recovering;

endmodule
