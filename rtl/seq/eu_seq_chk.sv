// =============================================================================
// eu_seq_chk.sv : eu_seq entry, queue and handshake invariants
// =============================================================================

module eu_seq_chk
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_DIES = 64,
    parameter int NUM_ACC  = 2,
    parameter int NUM_SOFT = 8
) (
    // Whole structs are observed and only some of their fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] die_credits,

    // Ports
    input logic                          req_valid,
    input logic                          req_ready,
    input logic                          member_valid,
    input logic                          member_ready,
    input logic          [    ACC_W-1:0] member_acc,
    input logic                          patrol_valid,
    input logic                          patrol_ready,
    input logic                          patrol_refused,
    input logic                          member_rpt_valid,
    input logic          [    JOB_W-1:0] member_rpt_job,
    input logic          [    ACC_W-1:0] member_rpt_acc,
    input logic                          patrol_rpt_valid,
    input logic                          rebuild_valid,
    input logic                          rebuild_ready,
    input logic          [    JOB_W-1:0] rebuild_job,
    input logic                          desc_valid,
    input logic                          desc_ready,
    input eu_desc_t                      desc,
    input logic                          ctx_valid,
    input logic                          ctx_ended,
    input logic          [    JOB_W-1:0] ctx_job,
    input eu_ctx_t                       ctx_ctx,
    input logic                          die_credit_valid,
    input logic          [    DIE_W-1:0] die_credit_die,
    input logic                          disp_valid,
    input logic                          disp_ready,
    input logic          [    JOB_W-1:0] disp_job,
    input logic          [   SLOT_W-1:0] disp_slot,
    input logic                          disp_keep,
    input logic                          ms_valid,
    input logic                          ms_ready,
    input logic          [    JOB_W-1:0] ms_job,
    input logic          [   SLOT_W-1:0] ms_slot,
    input logic          [LLR_SEL_W-1:0] ms_llr_sel,
    input logic                          rel_valid,
    input logic                          status_valid,
    input logic                          status_ready,
    input status_entry_t                 status_head,
    input logic                          rec_valid,
    input logic                          rec_ready,
    input rec_entry_t                    rec_head,
    input logic                          gate_clr_valid,
    input logic          [    JOB_W-1:0] gate_clr_job,
    input logic                          note_valid,
    input logic                          note_ready,
    input logic          [    JOB_W-1:0] note_job,
    input note_src_e                     note_source,
    input note_result_e                  note_result,

    // Queue pushes
    input logic                status_push,
    input status_entry_t       status_in,
    input logic          [9:0] push_valid,
    input logic          [9:0] push_ready,

    // Job table
    input logic         [          NUM_JOBS-1:0] active_jobs,
    input logic         [               JOB_W:0] fresh,
    input logic         [$clog2(NUM_JOBS+1)-1:0] free_count,
    input logic         [               JOB_W:0] used_jobs,
    input logic         [               JOB_W:0] host_jobs,
    input logic         [               JOB_W:0] patrol_jobs,
    input logic         [               JOB_W:0] member_jobs,
    input logic                                  b_valid,
    input seq_event_t                            b_ev,
    input job_state_t                            b_old,
    input logic                                  c_valid,
    input logic         [             JOB_W-1:0] c_job,
    input job_state_t                            c_state,
    input step_action_t                          c_act,
    input logic                                  skid_pop,
    input logic         [             JOB_W-1:0] skid_job,
    input logic                                  ms_skid_pop,
    input logic         [             JOB_W-1:0] ms_skid_job,
    input logic         [             JOB_W-1:0] sweep_ptr,
    input logic                                  end_space,
    input logic         [                   1:0] sweep_hold,
    input logic                                  sweep_want,
    input logic                                  take_sweep,
    input logic                                  reend_valid,
    input logic         [          NUM_JOBS-1:0] ended_jobs,

    // Die queues
    input logic [        NUM_DIES-1:0] nonempty,
    input logic [                 2:0] outstanding[NUM_DIES],
    input logic [                 8:0] credits_out,
    input logic                        sel_valid,
    input logic [           JOB_W-1:0] sel_job,
    input logic [$clog2(NUM_DIES)-1:0] sel_die,
    input logic                        issue,
    input logic                        link_valid,
    input logic [           DIE_W-1:0] link_die,
    input logic [           JOB_W-1:0] link_job,

    // Held reads with sensings
    input logic             aside_push,
    input logic             aside_in_ready,
    input logic             aside_valid,
    input logic [JOB_W-1:0] aside_job,
    input logic             take_leave,
    input logic [  JOB_W:0] job_held,
    input logic [  JOB_W:0] ms_held,
    input logic [  JOB_W:0] uncounted_reads,
    input logic             llr_release
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int DIE_IDX_W = $clog2(NUM_DIES);
  localparam int LEN_W = JOB_IDX_W + 1;
  localparam int MEMBER_MAX = ACC_MEMBERS * NUM_ACC;
  localparam int SHARED_MAX = NUM_JOBS - MEMBER_MAX;
  localparam int ACC_COUNT_W = $clog2(MEMBER_MAX + 1);

  logic  [   NUM_JOBS-1:0] allocated;
  logic  [   NUM_JOBS-1:0] status_seen;
  logic  [   NUM_JOBS-1:0] done_seen;
  logic  [   NUM_JOBS-1:0] ended_seen;
  logic  [   NUM_JOBS-1:0] in_queue;
  logic  [   NUM_JOBS-1:0] in_dispatch;
  logic  [   NUM_JOBS-1:0] in_ms;
  logic  [   NUM_JOBS-1:0] read_sensings;
  logic  [   NUM_JOBS-1:0] hard_pending;
  logic  [   NUM_JOBS-1:0] planes_pending;
  logic  [   NUM_JOBS-1:0] planes_good;
  logic  [   NUM_JOBS-1:0] decode_pending;
  logic  [   NUM_JOBS-1:0] released;
  dest_e                   kind_seen       [NUM_JOBS];
  logic  [   NUM_JOBS-1:0] reported;
  logic  [ACC_COUNT_W-1:0] acc_members     [ MAX_ACC];
  logic                    c_req;
  dest_e                   taken_dest;
  logic                    take_any;
  logic  [            2:0] sweep_gap;
  logic  [      JOB_W-1:0] last_ptr;
  logic                    hard_event;
  logic                    planes_event;
  logic                    decode_event;
  logic                    rebuild_note;
  logic                    rebuild_over;
  logic  [   NUM_JOBS-1:0] rebuild_pending;
  logic  [  JOB_IDX_W-1:0] b_idx;
  logic  [      LEN_W-1:0] queue_len       [NUM_DIES];
  logic  [        JOB_W:0] accepted;
  logic  [        JOB_W:0] active_count;
  logic  [        JOB_W:0] in_flight;
  logic  [            9:0] credit_sum;
  logic                    done_note;
  logic  [  JOB_IDX_W-1:0] c_idx;
  logic  [  JOB_IDX_W-1:0] gate_idx;
  logic  [  JOB_IDX_W-1:0] note_idx;
  logic  [  JOB_IDX_W-1:0] status_idx;
  logic  [  DIE_IDX_W-1:0] link_idx;
  logic  [  DIE_IDX_W-1:0] return_idx;

  assign c_idx = c_job[JOB_IDX_W-1:0];
  assign gate_idx = gate_clr_job[JOB_IDX_W-1:0];
  assign note_idx = note_job[JOB_IDX_W-1:0];
  assign status_idx = status_in.job[JOB_IDX_W-1:0];
  assign link_idx = link_die[DIE_IDX_W-1:0];
  assign return_idx = die_credit_die[DIE_IDX_W-1:0];
  assign done_note  = note_valid && note_ready && note_source != NOTE_STATUS &&
                      note_result == NOTE_DONE;
  assign b_idx = b_ev.job[JOB_IDX_W-1:0];
  assign take_any = (req_valid && req_ready) || (member_valid && member_ready) ||
      (patrol_valid && patrol_ready && !patrol_refused);

  // Results as the step stage takes them. A drained plane is the hard plane's
  // result while that is still due, which eu_ingress guarantees by order.
  assign hard_event = b_valid && (b_ev.kind == EV_VERDICT ||
      (b_ev.kind == EV_ARRIVAL && (b_ev.arrival == ARRIVAL_READ_FAIL ||
      (b_ev.arrival == ARRIVAL_DRAINED && hard_pending[b_idx]))));
  assign planes_event = b_valid && b_ev.kind == EV_ARRIVAL && !hard_event &&
      b_ev.arrival != ARRIVAL_READ_FAIL;
  assign decode_event = b_valid && (b_ev.kind == EV_DROP || b_ev.kind == EV_MS_DROP ||
      (b_ev.kind == EV_NOTE && b_ev.src == NOTE_DECODE && !rebuild_pending[b_idx]));
  assign rebuild_note = b_valid && b_ev.kind == EV_NOTE && b_ev.src == NOTE_DECODE &&
      rebuild_pending[b_idx];
  assign rebuild_over = b_valid && b_ev.kind == EV_REBUILD &&
      (b_ev.rebuild == REBUILD_FAILED || b_ev.rebuild == REBUILD_DROPPED);

  // ---------------------------------------------------------------------------
  // Shadow bookkeeping
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated       <= '0;
      status_seen     <= '0;
      done_seen       <= '0;
      ended_seen      <= '0;
      in_queue        <= '0;
      in_dispatch     <= '0;
      in_ms           <= '0;
      read_sensings   <= '0;
      hard_pending    <= '0;
      planes_pending  <= '0;
      planes_good     <= '0;
      decode_pending  <= '0;
      rebuild_pending <= '0;
      released        <= '0;
      last_ptr        <= '0;
      sweep_gap       <= '0;
      accepted        <= '0;
      reported        <= '0;
      c_req           <= 1'b0;
      taken_dest      <= DEST_HOST;
      for (int a = 0; a < MAX_ACC; a++) begin
        acc_members[a] <= '0;
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        kind_seen[j] <= DEST_HOST;
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        queue_len[d] <= '0;
      end
    end else begin
      accepted <= accepted + (JOB_W + 1)'(take_any) - (JOB_W + 1)'(gate_clr_valid);
      c_req <= b_valid && b_ev.kind == EV_REQ;
      if (member_valid && member_ready) begin
        taken_dest <= DEST_MEMBER;
      end else if (patrol_valid && patrol_ready && !patrol_refused) begin
        taken_dest <= DEST_PATROL;
      end else begin
        taken_dest <= DEST_HOST;
      end
      if (b_valid && b_ev.kind == EV_REQ) begin
        allocated[b_idx] <= 1'b1;
        kind_seen[b_idx] <= b_ev.dest;
        reported[b_idx]  <= 1'b0;
      end
      if (member_rpt_valid) begin
        reported[member_rpt_job[JOB_IDX_W-1:0]] <= 1'b1;
      end
      if (patrol_rpt_valid) begin
        reported[c_idx] <= 1'b1;
      end
      for (int a = 0; a < MAX_ACC; a++) begin
        acc_members[a] <= acc_members[a] +
            ACC_COUNT_W'(member_valid && member_ready && member_acc == ACC_W'(a)) -
            ACC_COUNT_W'(member_rpt_valid && member_rpt_acc == ACC_W'(a));
      end
      if (status_push) begin
        status_seen[status_idx] <= 1'b1;
      end
      if (c_valid && c_act.end_push) begin
        ended_seen[c_idx] <= 1'b1;
      end
      if (done_note) begin
        done_seen[note_idx] <= 1'b1;
      end
      if (gate_clr_valid) begin
        allocated[gate_idx]   <= 1'b0;
        status_seen[gate_idx] <= 1'b0;
        done_seen[gate_idx]   <= 1'b0;
        ended_seen[gate_idx]  <= 1'b0;
      end
      if (sel_valid) begin
        in_queue[sel_job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (link_valid) begin
        in_queue[link_job[JOB_IDX_W-1:0]] <= 1'b1;
      end
      if (skid_pop) begin
        in_dispatch[skid_job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (push_valid[1] && push_ready[1]) begin
        in_dispatch[c_idx] <= 1'b1;
      end
      if (ms_skid_pop) begin
        in_ms[ms_skid_job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (push_valid[8] && push_ready[8]) begin
        in_ms[c_idx] <= 1'b1;
      end

      // Outcomes due for the current read of each job
      if (ctx_valid && !ctx_ended) begin
        read_sensings[ctx_job[JOB_IDX_W-1:0]]  <= ctx_ctx.sensings;
        planes_pending[ctx_job[JOB_IDX_W-1:0]] <= ctx_ctx.sensings;
      end
      if (b_valid && b_ev.kind == EV_ISSUE) begin
        hard_pending[b_idx] <= 1'b1;
        planes_good[b_idx]  <= 1'b0;
      end
      if (hard_event) begin
        hard_pending[b_idx] <= 1'b0;
      end
      if (planes_event) begin
        planes_pending[b_idx] <= 1'b0;
        planes_good[b_idx]    <= b_ev.arrival == ARRIVAL_SOFT_DONE;
      end
      if (rebuild_note || rebuild_over) begin
        rebuild_pending[b_idx] <= 1'b0;
      end
      if (c_valid && c_act.rebuild_push) begin
        rebuild_pending[c_idx] <= 1'b1;
      end
      if (decode_event) begin
        decode_pending[b_idx] <= 1'b0;
      end
      if (c_valid && (c_act.dispatch_push || c_act.ms_push)) begin
        decode_pending[c_idx] <= 1'b1;
      end
      if (c_valid && c_act.link) begin
        released[c_idx] <= 1'b0;
      end else if (rel_valid) begin
        released[c_idx] <= 1'b1;
      end


      // Cycles since the sweep pointer last moved, counting only those in
      // which the end queue had room
      last_ptr <= sweep_ptr;
      if (sweep_ptr != last_ptr || !end_space) begin
        sweep_gap <= '0;
      end else if (sweep_gap != '1) begin
        sweep_gap <= sweep_gap + 1'b1;
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        queue_len[d] <= queue_len[d] +
            LEN_W'(link_valid && link_idx == DIE_IDX_W'(unsigned'(d))) -
            LEN_W'(sel_valid && sel_die == DIE_IDX_W'(unsigned'(d)));
      end
    end
  end

  always_comb begin
    active_count = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      active_count = active_count + (JOB_W + 1)'(active_jobs[j]);
    end
    credit_sum = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      credit_sum = credit_sum + 10'(outstanding[d]);
    end
  end

  assign in_flight = (JOB_W + 1)'(b_valid && b_ev.kind == EV_REQ) + (JOB_W + 1)'(c_req);

  // ---------------------------------------------------------------------------
  // Entry conservation
  // ---------------------------------------------------------------------------
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + NUM_JOBS - int'(fresh) + int'(used_jobs) == NUM_JOBS);

  a_entries_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) accepted == used_jobs);

  a_entries_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_count + in_flight == used_jobs);

  a_entries_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_jobs + patrol_jobs + member_jobs == used_jobs);

  a_entries_members :
  assert property (@(posedge clk) disable iff (!rst_n) int'(member_jobs) <= MEMBER_MAX);

  a_entries_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(host_jobs) + int'(patrol_jobs) <= SHARED_MAX);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_REQ |-> !allocated[b_idx]);

  a_clear_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) gate_clr_valid |-> allocated[gate_idx]);

  // ---------------------------------------------------------------------------
  // One completion or end per accepted job
  // ---------------------------------------------------------------------------
  a_one_status :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> !status_seen[status_idx]);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_note |-> !done_seen[note_idx]);

  a_freed_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_clr_valid && kind_seen[gate_idx] == DEST_HOST |->
      status_seen[gate_idx] || done_seen[gate_idx]);

  // ---------------------------------------------------------------------------
  // Member and patrol jobs
  // ---------------------------------------------------------------------------
  a_status_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_push |-> kind_seen[status_idx] == DEST_HOST);

  a_report_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_clr_valid |-> member_rpt_valid == (kind_seen[gate_idx] == DEST_MEMBER) &&
      patrol_rpt_valid == (kind_seen[gate_idx] == DEST_PATROL));

  a_report_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_rpt_valid || patrol_rpt_valid |-> gate_clr_valid && !reported[gate_idx] &&
      member_rpt_job == gate_clr_job);

  a_one_admission :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {req_valid && req_ready, member_valid && member_ready, patrol_valid && patrol_ready}
  ));

  a_admitted_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_REQ |-> b_ev.dest == taken_dest);

  a_acc_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid && member_ready |-> int'(acc_members[member_acc]) < ACC_MEMBERS);

  // Design review R4: patrol reads are one hard sensing at offset 0
  a_patrol_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc.patrol |->
      !desc.sensings && desc.offset == '0 && desc.pool == POOL_NORMAL);

  a_patrol_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.patrol == (kind_seen[desc.job[JOB_IDX_W-1:0]] == DEST_PATROL));

  a_read_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.sensings ? desc.pool == POOL_SOFT :
      desc.pool == ((kind_seen[desc.job[JOB_IDX_W-1:0]] == DEST_MEMBER) ? POOL_REBUILD :
      POOL_NORMAL));

  a_patrol_no_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && (c_act.dispatch_push || c_act.ms_push || c_act.rebuild_push) |->
      kind_seen[c_idx] != DEST_PATROL);

  // ---------------------------------------------------------------------------
  // Rebuild
  // ---------------------------------------------------------------------------
  a_rebuild_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.rebuild_push |-> kind_seen[c_idx] == DEST_HOST);

  a_rebuild_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_REBUILD |->
      b_old.active && b_old.rung == RUNG_REBUILD && b_old.rebuild_hold);

  a_rebuild_note :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_note |-> b_old.rebuild_wait && !decode_pending[b_idx]);

  a_rebuild_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_clr_valid && kind_seen[gate_idx] == DEST_HOST |->
      !c_state.rebuild_hold && !c_state.rebuild_wait);

  a_rebuild_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_valid && !rebuild_ready |=> rebuild_valid && $stable(
      rebuild_job
  ));

  a_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_clr_valid && !ended_seen[gate_idx] |-> !(status_seen[gate_idx] && done_seen[gate_idx]));

  // ---------------------------------------------------------------------------
  // Die credits
  // ---------------------------------------------------------------------------
  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) issue && $stable(
      die_credits
  ) |-> outstanding[sel_die] < die_credits);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_credit_valid |-> outstanding[return_idx] != '0);

  a_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sum == 10'(credits_out));

  // ---------------------------------------------------------------------------
  // Queues and FIFOs
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (push_valid & ~push_ready) == '0);

  a_queue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid |-> nonempty[sel_die] && queue_len[sel_die] != '0);

  a_link_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> !in_queue[link_job[JOB_IDX_W-1:0]]);

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid |-> in_queue[sel_job[JOB_IDX_W-1:0]]);

  a_dispatch_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid[1] |-> !in_dispatch[c_idx]);

  a_dispatch_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_pop |-> in_dispatch[skid_job[JOB_IDX_W-1:0]]);

  a_ms_dispatch_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid[8] |-> !in_ms[c_idx]);

  a_ms_dispatch_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_skid_pop |-> in_ms[ms_skid_job[JOB_IDX_W-1:0]]);

  generate
    for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
      a_queue_len :
      assert property (@(posedge clk) disable iff (!rst_n) nonempty[d] == (queue_len[d] != '0));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Events reach jobs in the expected state
  // ---------------------------------------------------------------------------
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_event |-> b_old.active && b_old.hard_out && hard_pending[b_idx]);

  a_planes_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      planes_event |-> b_old.active && b_old.planes_out && planes_pending[b_idx] &&
      b_old.sensings);

  a_drained_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_ARRIVAL && b_ev.arrival == ARRIVAL_DRAINED |-> b_old.ended);

  a_head_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && (b_ev.kind == EV_ISSUE || b_ev.kind == EV_SKIP) |-> b_old.queued);

  a_drop_decoding :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && (b_ev.kind == EV_DROP || b_ev.kind == EV_MS_DROP) |->
      b_old.decoding && b_old.ended && b_ev.slot == b_old.slot &&
      (b_ev.kind == EV_MS_DROP) == b_old.soft_decode);

  a_rsp_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_RSP |-> b_old.lookup);

  a_note_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ev.kind == EV_NOTE |->
      (b_ev.src == NOTE_BYPASS && b_old.bypass) ||
      (b_ev.src == NOTE_DECODE && (b_old.decoding || b_old.rebuild_wait)) ||
      (b_ev.src == NOTE_STATUS && b_old.status));

  // ---------------------------------------------------------------------------
  // Reads with sensings
  // ---------------------------------------------------------------------------
  a_keep_sensings :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.dispatch_push |-> c_act.keep == read_sensings[c_idx]);

  a_keep_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> disp_keep == read_sensings[disp_job[JOB_IDX_W-1:0]]);

  a_ms_after_planes :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.ms_push |->
      read_sensings[c_idx] && !planes_pending[c_idx] && planes_good[c_idx] &&
      !hard_pending[c_idx]);

  a_ms_port_planes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_valid |-> !planes_pending[ms_job[JOB_IDX_W-1:0]] && planes_good[ms_job[JOB_IDX_W-1:0]]);

  a_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && (c_act.dispatch_push || c_act.ms_push) |->
      !decode_pending[c_idx] && !(c_act.dispatch_push && c_act.ms_push));

  a_decode_expected :
  assert property (@(posedge clk) disable iff (!rst_n) decode_event |-> decode_pending[b_idx]);

  // The next read of a job is linked only once every outcome of its step is in
  a_step_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.link |->
      !hard_pending[c_idx] && !planes_pending[c_idx] && !decode_pending[c_idx]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !released[c_idx]);

  a_release_not_ms :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.ms_push |-> !c_act.release_slot);

  // ---------------------------------------------------------------------------
  // Soft slots spoken for and held reads
  // ---------------------------------------------------------------------------
  logic [NUM_JOBS-1:0] counted_seen;
  logic [NUM_JOBS-1:0] uncounted_seen;
  logic [NUM_JOBS-1:0] reserved_seen;
  logic [NUM_JOBS-1:0] soft_rung;
  logic [NUM_JOBS-1:0] left_uncounted;
  logic [NUM_JOBS-1:0] in_bf;
  logic [NUM_JOBS-1:0] bf_failed;
  logic [NUM_JOBS-1:0] in_aside;
  logic [NUM_JOBS-1:0] sensed_out;
  logic [     JOB_W:0] counted_total;
  logic [     JOB_W:0] uncounted_total;
  logic [     JOB_W:0] reserved_total;
  logic [     JOB_W:0] in_ms_total;
  logic                c_leave;
  logic [         1:0] leaves_open;
  logic [     JOB_W:0] spoken_open;
  logic [     JOB_W:0] spoken_before;
  logic [     JOB_W:0] uncounted_before;
  logic                bf_fail_note;

  assign bf_fail_note = decode_event && b_ev.kind == EV_NOTE && in_bf[b_idx] &&
      (b_ev.result == NOTE_GUARD_FAIL || b_ev.result == NOTE_DEC_FAIL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_seen     <= '0;
      uncounted_seen   <= '0;
      reserved_seen    <= '0;
      soft_rung        <= '0;
      left_uncounted   <= '0;
      in_bf            <= '0;
      bf_failed        <= '0;
      in_aside         <= '0;
      sensed_out       <= '0;
      c_leave          <= 1'b0;
      spoken_before    <= '0;
      uncounted_before <= '0;
    end else begin
      c_leave          <= b_valid && b_ev.kind == EV_LEAVE;
      spoken_before    <= spoken_open;
      uncounted_before <= uncounted_reads;
      if (c_valid) begin
        counted_seen[c_idx]   <= c_state.counted;
        uncounted_seen[c_idx] <= c_state.uncounted;
        reserved_seen[c_idx]  <= c_state.counted && c_state.rung == RUNG_SOFT;
        soft_rung[c_idx]      <= c_state.rung == RUNG_SOFT;
      end

      // How the read of each job left the held queue, and its eu_bf result
      if (c_valid && c_leave && !c_state.ended) begin
        left_uncounted[c_idx] <= !c_state.counted;
      end else if (c_valid && c_act.link) begin
        left_uncounted[c_idx] <= 1'b0;
      end
      if (b_valid && b_ev.kind == EV_ISSUE) begin
        bf_failed[b_idx] <= 1'b0;
      end
      if (decode_event) begin
        in_bf[b_idx] <= 1'b0;
      end
      if (bf_fail_note) begin
        bf_failed[b_idx] <= 1'b1;
      end
      if (c_valid && c_act.dispatch_push) begin
        in_bf[c_idx] <= 1'b1;
      end
      if (take_leave) begin
        in_aside[aside_job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (aside_push) begin
        in_aside[c_idx] <= 1'b1;
      end

      // Reads with sensings offered to the channel, until the hard plane
      if (hard_event) begin
        sensed_out[b_idx] <= 1'b0;
      end
      if (desc_valid && desc.sensings) begin
        sensed_out[desc.job[JOB_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    counted_total   = '0;
    uncounted_total = '0;
    reserved_total  = '0;
    in_ms_total     = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      counted_total   = counted_total + (JOB_W + 1)'(counted_seen[j]);
      uncounted_total = uncounted_total + (JOB_W + 1)'(uncounted_seen[j]);
      reserved_total  = reserved_total + (JOB_W + 1)'(reserved_seen[j]);
      in_ms_total     = in_ms_total + (JOB_W + 1)'(in_ms[j]);
    end
  end

  assign leaves_open = 2'(b_valid && b_ev.kind == EV_LEAVE) + 2'(c_leave);
  assign spoken_open = job_held + ms_held + (JOB_W + 1)'(leaves_open);

  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n) job_held == counted_total);

  // Every job in the min-sum dispatch queue holds its slot, and eu_llr frees
  // only slots of jobs it was given
  a_ms_held :
  assert property (@(posedge clk) disable iff (!rst_n) ms_held >= in_ms_total);

  a_ms_release :
  assert property (@(posedge clk) disable iff (!rst_n) llr_release |-> ms_held != '0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> !(c_act.count_up && c_act.count_down) &&
      (c_act.count_up == (c_state.counted && !counted_seen[c_idx])) &&
      (c_act.count_down == (!c_state.counted && counted_seen[c_idx])));

  a_count_freed :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.free |-> !c_state.counted);

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_jobs == '0 && !b_valid && !c_valid |-> job_held == '0 && ms_held == '0);

  // Reads with sensings that left the held queue uncounted
  a_uncounted_total :
  assert property (@(posedge clk) disable iff (!rst_n) uncounted_reads == uncounted_total);

  a_uncounted_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> !(c_act.uncounted_up && c_act.uncounted_down) &&
      (c_act.uncounted_up == (c_state.uncounted && !uncounted_seen[c_idx])) &&
      (c_act.uncounted_down == (!c_state.uncounted && uncounted_seen[c_idx])));

  a_uncounted_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.uncounted_up |->
      c_leave && c_state.sensings && c_state.rung != RUNG_SOFT && !c_state.counted);

  a_uncounted_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> !(c_state.counted && c_state.uncounted));

  a_uncounted_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.free |-> !c_state.uncounted);

  a_uncounted_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_jobs == '0 && !b_valid && !c_valid |-> uncounted_reads == '0);

  // A read with sensings offered to the channel stays in U or C until its
  // hard plane is in or drained, whether or not its job has ended, because
  // its die still senses it and then spends a soft credit
  a_offered_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sensed_out & ~(counted_seen | uncounted_seen)) == '0);

  a_offered_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && (c_act.count_down || c_act.uncounted_down) |-> !sensed_out[c_idx]);

  // While a read that left uncounted is out, the jobs queued for eu_ms and
  // the Soft rung reads counted for it leave one soft slot to spare
  a_soft_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncounted_total != '0 |-> int'(ms_held) + int'(reserved_total) <= NUM_SOFT - 1);

  // A give-up is the failed eu_bf decode of a read that left uncounted, with
  // both sensings in and good
  a_give_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.give_up |->
      left_uncounted[c_idx] && bf_failed[c_idx] && read_sensings[c_idx] &&
      !hard_pending[c_idx] && !planes_pending[c_idx] && planes_good[c_idx] &&
      !c_act.ms_push && c_act.release_slot);

  // A leave is decided on the count of the cycle before, which must hold
  // every earlier leave
  a_leave_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_leave && !ended_jobs[aside_job[JOB_IDX_W-1:0]] |->
      int'(spoken_before) < NUM_SOFT);

  // A Soft rung read also keeps a slot spare while an uncounted read is out
  a_leave_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_leave && !ended_jobs[aside_job[JOB_IDX_W-1:0]] &&
      soft_rung[aside_job[JOB_IDX_W-1:0]] |->
      int'(spoken_before) + int'(uncounted_before != '0) < NUM_SOFT);

  a_aside_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aside_push |-> aside_in_ready);

  a_aside_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      aside_push |-> !in_aside[c_idx] && !in_queue[c_idx] && c_state.sensings);

  a_leave_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_leave |-> in_aside[aside_job[JOB_IDX_W-1:0]]);

  a_held_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> !in_aside[link_job[JOB_IDX_W-1:0]]);

  a_sensings_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_act.link && c_act.issue.sensings |-> c_leave);

  // ---------------------------------------------------------------------------
  // Deadlines
  // ---------------------------------------------------------------------------
  a_sweep_share :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_gap < 3'd4);

  a_sweep_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sweep_hold) <= SWEEP_HOLD);

  // After SWEEP_HOLD cycles held off, a wanted sweep takes the table
  a_sweep_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(sweep_hold) == SWEEP_HOLD && sweep_want && end_space |-> take_sweep);

  a_sweep_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_sweep || !sweep_want) |=> sweep_hold == '0 && sweep_ptr != $past(
      sweep_ptr
  ));

  // First cycle of each descriptor offer, in which its issue pulse goes out
  logic desc_offered;
  logic desc_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_offered <= 1'b0;
    end else begin
      desc_offered <= desc_valid && !desc_ready;
    end
  end

  assign desc_first = desc_valid && !desc_offered;

  a_reend_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_first && ended_jobs[desc.job[JOB_IDX_W-1:0]] |=>
      ctx_valid && ctx_ended && ctx_job == $past(
      desc.job
  ));

  a_reend_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reend_valid |-> !desc_first);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  a_ctx_with_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_first |-> ctx_valid && !ctx_ended && ctx_job == desc.job &&
      ctx_ctx.pool == desc.pool && ctx_ctx.sensings == desc.sensings);

  a_ctx_only_with_desc :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid && !ctx_ended |-> desc_first);

  a_ms_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_valid && !ms_ready |=> ms_valid && $stable(
      ms_job
  ) && $stable(
      ms_slot
  ) && $stable(
      ms_llr_sel
  ));

  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=> disp_valid && $stable(
      disp_job
  ) && $stable(
      disp_slot
  ) && $stable(
      disp_keep
  ));

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status_head
  ));

  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_head
  ));

  // ---------------------------------------------------------------------------
  // Cover point state
  // ---------------------------------------------------------------------------
  localparam int RUNGS = 4;

  logic  [MAX_RETRIES-1:0] retry_entries;
  logic  [MAX_RETRIES-1:0] retry_entry;
  rung_e                   job_rung      [NUM_JOBS];
  logic  [        JOB_W:0] rung_jobs     [   RUNGS];
  logic  [      RUNGS-1:0] rung_live;
  logic  [   NUM_DIES-1:0] patrol_at_die;
  logic  [  DIE_IDX_W-1:0] desc_die_idx;

  assign retry_entry = (c_valid && c_act.evt.retry) ?
      MAX_RETRIES'(1) << (c_act.issue.retries - 1'b1) : '0;
  assign desc_die_idx = desc.die[DIE_IDX_W-1:0];

  // A patrol read counts as at its die from the handshake until its hard
  // plane is in. The sensing itself is not visible here, and lies within.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_entries <= '0;
      patrol_at_die <= '0;
      for (int r = 0; r < RUNGS; r++) begin
        rung_jobs[r] <= '0;
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        job_rung[j] <= RUNG_HARD;
      end
    end else begin
      retry_entries <= retry_entries | retry_entry;
      if (c_valid) begin
        job_rung[c_idx] <= c_state.rung;
        for (int r = 0; r < RUNGS; r++) begin
          rung_jobs[r] <= rung_jobs[r] +
              (JOB_W + 1)'(c_state.active && c_state.rung == rung_e'(r)) -
              (JOB_W + 1)'(active_jobs[c_idx] && job_rung[c_idx] == rung_e'(r));
        end
      end
      if (hard_event && kind_seen[b_idx] == DEST_PATROL) begin
        patrol_at_die[b_old.die[DIE_IDX_W-1:0]] <= 1'b0;
      end
      if (desc_valid && desc_ready && desc.patrol) begin
        patrol_at_die[desc_die_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RUNGS; r++) begin
      rung_live[r] = (rung_jobs[r] != '0);
    end
  end

  // Cover points
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.evt.retry);

  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.evt.uncorrectable);

  c_deadline_queue :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.end_push && c_act.evt.deadline && c_state.queued);

  c_deadline_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.end_push && c_act.evt.deadline && c_state.lookup);

  c_deadline_decode :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.end_push && c_act.evt.deadline && c_state.decoding);

  c_deadline_planes :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.end_push && c_act.evt.deadline && (c_state.hard_out || c_state.planes_out));

  c_guard_fail :
  cover property (@(posedge clk) disable iff (!rst_n) note_valid && note_ready && note_result == NOTE_GUARD_FAIL);

  c_note_lost :
  cover property (@(posedge clk) disable iff (!rst_n) note_valid && note_ready && note_result == NOTE_LOST);

  c_retry_each_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      retry_entry != '0 && retry_entries != '1 && (retry_entries | retry_entry) == '1);

  c_reset_rungs :
  cover property (@(posedge clk) rst_n ##1 !rst_n && &rung_live);

  c_patrol_preempt :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_first && kind_seen[desc.job[JOB_IDX_W-1:0]] == DEST_HOST && patrol_at_die[desc_die_idx]);

  c_read_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      aside_valid && !ended_jobs[aside_job[JOB_IDX_W-1:0]] && int'(job_held + ms_held) >= NUM_SOFT);

  c_read_spare :
  cover property (@(posedge clk) disable iff (!rst_n)
      aside_valid && !ended_jobs[aside_job[JOB_IDX_W-1:0]] && soft_rung[aside_job[JOB_IDX_W-1:0]] &&
      int'(job_held) + int'(ms_held) == NUM_SOFT - 1 && uncounted_reads != '0);

  c_give_up :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && c_act.give_up);

  c_ended_sensed :
  cover property (@(posedge clk) disable iff (!rst_n) (sensed_out & ended_jobs) != '0);

endmodule

bind eu_seq eu_seq_chk #(
    .NUM_JOBS(NUM_JOBS),
    .NUM_DIES(NUM_DIES),
    .NUM_ACC (NUM_ACC),
    .NUM_SOFT(NUM_SOFT)
) u_eu_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .die_credits(cfg_q.die_credits),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .member_valid(member.req_valid),
    .member_ready(member.req_ready),
    .member_acc(member.req_acc),
    .patrol_valid(patrol.req_valid),
    .patrol_ready(patrol.req_ready),
    .patrol_refused(patrol.req_refused),
    .member_rpt_valid(member.rpt_valid),
    .member_rpt_job(member.rpt_job),
    .member_rpt_acc(member.rpt_acc),
    .patrol_rpt_valid(patrol.rpt_valid),
    .rebuild_valid(rebuild.req_valid),
    .rebuild_ready(rebuild.req_ready),
    .rebuild_job(rebuild.req_job),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc(desc),
    .ctx_valid(ctx.valid),
    .ctx_ended(ctx.ended),
    .ctx_job(ctx.job),
    .ctx_ctx(ctx.info),
    .die_credit_valid(die_credit_valid),
    .die_credit_die(die_credit_die),
    .disp_valid(bf_dispatch.valid),
    .disp_ready(bf_dispatch.ready),
    .disp_job(bf_dispatch.job),
    .disp_slot(bf_dispatch.slot),
    .disp_keep(bf_dispatch.keep),
    .ms_valid(ms_dispatch.valid),
    .ms_ready(ms_dispatch.ready),
    .ms_job(ms_dispatch.job),
    .ms_slot(ms_dispatch.slot),
    .ms_llr_sel(ms_dispatch.llr_sel),
    .rel_valid(rel.valid),
    .status_valid(status_req.valid),
    .status_ready(status_req.ready),
    .status_head(status_head),
    .rec_valid(rec.req_valid),
    .rec_ready(rec.req_ready),
    .rec_head(rec_head),
    .gate_clr_valid(gate_clr.valid),
    .gate_clr_job(gate_clr.job),
    .note_valid(note.valid),
    .note_ready(note.ready),
    .note_job(note.job),
    .note_source(note.source),
    .note_result(note.result),
    .status_push(status_push),
    .status_in(status_in),
    .push_valid({
      c_valid && c_act.rebuild_push,
      c_valid && c_act.ms_push,
      rec.rsp_valid && rec.rsp_op == REC_LOOKUP,
      verdict.valid,
      arrival.valid,
      c_valid && c_act.free,
      c_valid && c_act.end_push,
      status_push,
      c_valid && c_act.dispatch_push,
      c_valid && c_act.rec_push
    }),
    .push_ready({
      rebuild_in_ready,
      ms_in_ready,
      rsp_in_ready,
      verdict_in_ready,
      arrival_in_ready,
      u_admit.free_in_ready,
      end_in_ready,
      status_in_ready,
      disp_in_ready,
      rec_in_ready
    }),
    .active_jobs(active_jobs),
    .fresh(fresh),
    .free_count(free_count),
    .used_jobs(used_jobs),
    .host_jobs(host_jobs),
    .patrol_jobs(patrol_jobs),
    .member_jobs(member_jobs),
    .b_valid(b_valid),
    .b_ev(b_ev),
    .b_old(b_old),
    .c_valid(c_valid),
    .c_job(c_job),
    .c_state(c_state),
    .c_act(c_act),
    .skid_pop(disp_pop),
    .skid_job(disp_head.job),
    .ms_skid_pop(ms_pop),
    .ms_skid_job(ms_head.job),
    .sweep_ptr(sweep_ptr),
    .end_space(end_space),
    .sweep_hold(u_arb.sweep_hold),
    .sweep_want(u_arb.sweep_want),
    .take_sweep(take_sweep),
    .reend_valid(reend_valid),
    .ended_jobs(ended_jobs),
    .nonempty(u_dies.nonempty),
    .outstanding(u_dies.outstanding),
    .credits_out(u_dies.credits_out),
    .sel_valid(u_dies.sel_valid),
    .sel_job(u_dies.sel_job),
    .sel_die(u_dies.sel_die),
    .issue(u_dies.issue),
    .link_valid(u_dies.link_valid),
    .link_die(u_dies.link_die),
    .link_job(u_dies.link_job),
    .aside_push(c_valid && c_act.aside),
    .aside_in_ready(aside_in_ready),
    .aside_valid(aside_valid),
    .aside_job(aside_job),
    .take_leave(take_leave),
    .job_held(job_held),
    .ms_held((JOB_W + 1)'(ms_held)),
    .uncounted_reads(uncounted_reads),
    .llr_release(llr_release_q)
);
