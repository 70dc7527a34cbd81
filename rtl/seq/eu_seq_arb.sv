// =============================================================================
// eu_seq_arb.sv : job table event arbiter and sweep pointer
// =============================================================================

module eu_seq_arb
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256
) (
    input logic clk,
    input logic rst_n,

    // Table state and queue space
    input logic [NUM_JOBS-1:0] active_jobs,
    input logic [NUM_JOBS-1:0] ended_jobs,
    input logic                end_space,
    input logic                rec_space,

    // Pulse queues
    input  logic           verdict_valid,
    input  verdict_entry_t verdict_head,
    output logic           take_verdict,
    input  logic           arrival_valid,
    input  arrival_entry_t arrival_head,
    output logic           take_arrival,
    input  logic           rsp_valid,
    input  rsp_entry_t     rsp_head,
    output logic           take_rsp,

    // Descriptor head and dispatch drops
    input  logic                        head_valid,
    input  logic            [JOB_W-1:0] head_job,
    input  logic                        head_issued,
    output logic                        take_head,
    input  logic                        disp_drop,
    // Only the event fields of the heads and the admission are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dispatch_entry_t             disp_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        take_drop,
    input  logic                        ms_drop,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ms_entry_t                   ms_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        take_ms_drop,

    // Held reads with sensings
    input  logic             leave_valid,
    input  logic [JOB_W-1:0] leave_job,
    output logic             take_leave,

    // Notes and rebuild events
    input  logic                      note_valid,
    output logic                      note_ready,
    input  logic         [ JOB_W-1:0] note_job,
    input  note_src_e                 note_source,
    input  note_result_e              note_result,
    input  logic         [ITER_W-1:0] note_iterations,
    input  logic                      rebuild_valid,
    output logic                      rebuild_ready,
    input  logic         [ JOB_W-1:0] rebuild_job,
    input  rebuild_evt_e              rebuild_kind,

    // Admission
    input  logic   admit_turn,
    input  logic   take_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  admit_t admit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   admit_slot,

    // Sweep and the winning event
    output logic                   take_sweep,
    output logic       [JOB_W-1:0] sweep_ptr,
    output logic                   a_valid,
    output seq_event_t             a_ev
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);

  localparam logic [JOB_W-1:0] LAST_JOB = JOB_W'(NUM_JOBS - 1);

  logic       sweep_want;
  logic       sweep_step;
  logic [1:0] sweep_hold;
  logic       sweep_force;
  logic       rebuild_wait;
  logic       note_wait;
  logic       pulse_busy;
  logic       head_busy;
  logic       table_free;
  logic       take_note;
  logic       take_rebuild;

  assign sweep_want = active_jobs[sweep_ptr[JOB_IDX_W-1:0]] && !ended_jobs[sweep_ptr[JOB_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Fixed priority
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
  assign head_busy = pulse_busy || head_valid || disp_drop || ms_drop || leave_valid;

  assign take_verdict = !sweep_force && verdict_valid;
  assign take_arrival = !sweep_force && !verdict_valid && arrival_valid;
  assign take_rsp = !sweep_force && !verdict_valid && !arrival_valid && rsp_valid;
  assign take_head = !sweep_force && !pulse_busy && head_valid;
  assign take_drop = !sweep_force && !pulse_busy && !head_valid && disp_drop;
  assign take_ms_drop = !sweep_force && !pulse_busy && !head_valid && !disp_drop && ms_drop;
  assign take_leave = !sweep_force && !pulse_busy && !head_valid && !disp_drop && !ms_drop &&
      leave_valid;
  assign table_free = !sweep_force && !head_busy;
  assign note_ready = table_free && rec_space && (note_wait || (!rebuild_wait && !admit_turn));
  assign take_note = note_valid && note_ready;
  assign rebuild_ready = table_free && !note_wait && rebuild_wait;
  assign take_rebuild = rebuild_valid && rebuild_ready;
  assign admit_slot = table_free && !note_wait && !rebuild_wait;
  assign take_sweep = sweep_force ||
      (!head_busy && !take_note && !take_rebuild && !take_req && sweep_want && end_space);
  assign a_valid = take_verdict || take_arrival || take_rsp || take_head || take_drop ||
      take_ms_drop || take_leave || take_note || take_rebuild || take_req || take_sweep;

  // ---------------------------------------------------------------------------
  // Event fields
  // ---------------------------------------------------------------------------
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
    end else if (take_leave) begin
      a_ev.kind = EV_LEAVE;
      a_ev.job  = leave_job;
    end else if (take_note) begin
      a_ev.kind       = EV_NOTE;
      a_ev.job        = note_job;
      a_ev.src        = note_source;
      a_ev.result     = note_result;
      a_ev.iterations = note_iterations;
    end else if (take_rebuild) begin
      a_ev.kind    = EV_REBUILD;
      a_ev.job     = rebuild_job;
      a_ev.rebuild = rebuild_kind;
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

  // ---------------------------------------------------------------------------
  // Wait flags and sweep pointer
  // ---------------------------------------------------------------------------
  assign sweep_step = !sweep_want || take_sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebuild_wait <= 1'b0;
      note_wait    <= 1'b0;
      sweep_ptr    <= '0;
      sweep_hold   <= '0;
    end else begin
      rebuild_wait <= rebuild_valid && !take_rebuild;
      note_wait    <= note_valid && !take_note;
      if (sweep_step) begin
        sweep_ptr  <= (sweep_ptr == LAST_JOB) ? '0 : sweep_ptr + 1'b1;
        sweep_hold <= '0;
      end else if (sweep_hold != 2'(SWEEP_HOLD)) begin
        sweep_hold <= sweep_hold + 1'b1;
      end
    end
  end

endmodule
