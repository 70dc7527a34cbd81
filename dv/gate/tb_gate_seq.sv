// =============================================================================
// tb_gate_seq.sv : eu_seq netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_seq;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 40;
  localparam int LOOKUP_DELAY = 4;
  localparam int CREDIT_DELAY = 10;
  localparam int STEP_WAIT = 600;
  localparam int WATCHDOG = 8_000;

  `include "eu_gate_unit.svh"
  // Sized constants, because Icarus drops a cast whose width is an expression
  localparam logic [JOB_W:0] HOST_LIMIT = 60;
  localparam logic [JOB_W:0] PATROL_CAP = 8;

  localparam logic [TAG_W-1:0] HOST_TAG = 16'h0077;
  localparam int REQ_DIE = 3;
  localparam int REQ_BLOCK = 100;
  localparam int REQ_PAGE = 7;
  localparam int REQ_CW = 1;
  localparam int VERDICT_SLOT = 5;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_seq_cfg_t                          cfg;
  logic           [   DEADLINE_W-1:0] time_us;

  logic                                 req_valid;
  logic                                 req_ready;
  eu_req_t                              req;
  logic                                 desc_valid;
  logic                                 desc_ready;
  eu_desc_t                             desc;
  logic                                 die_credit_valid;
  logic           [        DIE_W-1:0] die_credit_die;
  logic                                 llr_release;

  logic                                 ctx_valid;
  logic                                 ctx_ended;
  logic           [        JOB_W-1:0] ctx_job;
  eu_ctx_t                              ctx_info;

  logic                                 verdict_valid;
  logic           [        JOB_W-1:0] verdict_job;
  logic           [       SLOT_W-1:0] verdict_slot;
  verdict_e                             verdict_kind;
  logic           [     WEIGHT_W-1:0] verdict_weight;

  logic                                 arr_valid;
  logic           [        JOB_W-1:0] arr_job;
  arrival_e                             arr_kind;

  logic                                 rel_valid;
  logic           [       SLOT_W-1:0] rel_slot;

  logic                                 bf_valid;
  logic                                 bf_ready;
  logic           [        JOB_W-1:0] bf_job;
  logic           [       SLOT_W-1:0] bf_slot;
  logic                                 bf_keep;

  logic                                 ms_valid;
  logic                                 ms_ready;
  logic           [        JOB_W-1:0] ms_job;
  logic           [       SLOT_W-1:0] ms_slot;
  logic           [    LLR_SEL_W-1:0] ms_llr_sel;

  logic                                 note_valid;
  logic                                 note_ready;
  logic           [        JOB_W-1:0] note_job;
  note_src_e                            note_source;
  note_result_e                         note_result;
  logic           [       ITER_W-1:0] note_iterations;

  logic                                 st_valid;
  logic                                 st_ready;
  logic           [        JOB_W-1:0] st_job;
  outcome_e                             st_outcome;
  path_e                                st_path;
  logic           [       ITER_W-1:0] st_iterations;

  logic                                 clr_valid;
  logic           [        JOB_W-1:0] clr_job;

  logic                                 rec_req_valid;
  logic                                 rec_req_ready;
  rec_op_e                              rec_req_op;
  logic           [        JOB_W-1:0] rec_req_id;
  logic           [        DIE_W-1:0] rec_req_die;
  logic           [      BLOCK_W-1:0] rec_req_block;
  eu_record_t                           rec_req_record;
  logic                                 rec_rsp_valid;
  logic           [        JOB_W-1:0] rec_rsp_id;
  rec_op_e                              rec_rsp_op;
  eu_record_t                           rec_rsp_record;
  logic                                 rec_rsp_err;

  logic                                 rb_req_valid;
  logic                                 rb_req_ready;
  logic           [        JOB_W-1:0] rb_req_job;
  logic           [        DIE_W-1:0] rb_req_die;
  logic           [      BLOCK_W-1:0] rb_req_block;
  logic           [       PAGE_W-1:0] rb_req_page;
  logic           [        CWI_W-1:0] rb_req_cw;
  logic           [      PTYPE_W-1:0] rb_req_ptype;
  logic           [      GROUP_W-1:0] rb_req_group;
  logic           [   DEADLINE_W-1:0] rb_req_deadline;
  logic                                 rb_evt_valid;
  logic                                 rb_evt_ready;
  logic           [        JOB_W-1:0] rb_evt_job;
  rebuild_evt_e                         rb_evt_kind;
  logic           [     MAX_JOBS-1:0] rb_ended;

  logic                                 mb_req_valid;
  logic                                 mb_req_ready;
  logic           [        JOB_W-1:0] mb_req_parent;
  logic           [        ACC_W-1:0] mb_req_acc;
  logic           [        DIE_W-1:0] mb_req_die;
  logic           [      BLOCK_W-1:0] mb_req_block;
  logic           [       PAGE_W-1:0] mb_req_page;
  logic           [        CWI_W-1:0] mb_req_cw;
  logic           [      PTYPE_W-1:0] mb_req_ptype;
  logic           [   DEADLINE_W-1:0] mb_req_deadline;
  logic                                 mb_rpt_valid;
  logic           [        JOB_W-1:0] mb_rpt_job;
  logic           [        JOB_W-1:0] mb_rpt_parent;
  logic           [        ACC_W-1:0] mb_rpt_acc;
  member_result_e                       mb_rpt_result;
  logic           [       SLOT_W-1:0] mb_rpt_slot;

  logic                                 pt_req_valid;
  logic                                 pt_req_ready;
  logic           [     CURSOR_W-1:0] pt_req_cursor;
  logic           [        DIE_W-1:0] pt_req_die;
  logic           [      BLOCK_W-1:0] pt_req_block;
  logic           [       PAGE_W-1:0] pt_req_page;
  logic           [        CWI_W-1:0] pt_req_cw;
  logic                                 pt_req_refused;
  logic                                 pt_rpt_valid;
  logic           [     CURSOR_W-1:0] pt_rpt_cursor;
  patrol_result_e                       pt_rpt_result;
  logic           [     MAX_DIES-1:0] pt_die_idle;

  eu_seq_evt_t                          evt;
  eu_seq_stat_t                         stat;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .time_us               (time_us),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req                   (req),
      .desc_valid            (desc_valid),
      .desc_ready            (desc_ready),
      .desc                  (desc),
      .die_credit_valid      (die_credit_valid),
      .die_credit_die        (die_credit_die),
      .llr_release           (llr_release),
      .\ctx.valid            (ctx_valid),
      .\ctx.ended            (ctx_ended),
      .\ctx.job              (ctx_job),
      .\ctx.info             (ctx_info),
      .\verdict.valid        (verdict_valid),
      .\verdict.job          (verdict_job),
      .\verdict.slot         (verdict_slot),
      .\verdict.verdict      (verdict_kind),
      .\verdict.weight       (verdict_weight),
      .\arrival.valid        (arr_valid),
      .\arrival.job          (arr_job),
      .\arrival.kind         (arr_kind),
      .\rel.valid            (rel_valid),
      .\rel.slot             (rel_slot),
      .\bf_dispatch.valid    (bf_valid),
      .\bf_dispatch.ready    (bf_ready),
      .\bf_dispatch.job      (bf_job),
      .\bf_dispatch.slot     (bf_slot),
      .\bf_dispatch.keep     (bf_keep),
      .\ms_dispatch.valid    (ms_valid),
      .\ms_dispatch.ready    (ms_ready),
      .\ms_dispatch.job      (ms_job),
      .\ms_dispatch.slot     (ms_slot),
      .\ms_dispatch.llr_sel  (ms_llr_sel),
      .\note.valid           (note_valid),
      .\note.ready           (note_ready),
      .\note.job             (note_job),
      .\note.source          (note_source),
      .\note.result          (note_result),
      .\note.iterations      (note_iterations),
      .\status_req.valid     (st_valid),
      .\status_req.ready     (st_ready),
      .\status_req.job       (st_job),
      .\status_req.outcome   (st_outcome),
      .\status_req.path      (st_path),
      .\status_req.iterations (st_iterations),
      .\gate_clr.valid       (clr_valid),
      .\gate_clr.job         (clr_job),
      .\rec.req_valid        (rec_req_valid),
      .\rec.req_ready        (rec_req_ready),
      .\rec.req_op           (rec_req_op),
      .\rec.req_id           (rec_req_id),
      .\rec.req_die          (rec_req_die),
      .\rec.req_block        (rec_req_block),
      .\rec.req_record       (rec_req_record),
      .\rec.rsp_valid        (rec_rsp_valid),
      .\rec.rsp_id           (rec_rsp_id),
      .\rec.rsp_op           (rec_rsp_op),
      .\rec.rsp_record       (rec_rsp_record),
      .\rec.rsp_err          (rec_rsp_err),
      .\rebuild.req_valid    (rb_req_valid),
      .\rebuild.req_ready    (rb_req_ready),
      .\rebuild.req_job      (rb_req_job),
      .\rebuild.req_die      (rb_req_die),
      .\rebuild.req_block    (rb_req_block),
      .\rebuild.req_page     (rb_req_page),
      .\rebuild.req_cw       (rb_req_cw),
      .\rebuild.req_ptype    (rb_req_ptype),
      .\rebuild.req_group    (rb_req_group),
      .\rebuild.req_deadline (rb_req_deadline),
      .\rebuild.evt_valid    (rb_evt_valid),
      .\rebuild.evt_ready    (rb_evt_ready),
      .\rebuild.evt_job      (rb_evt_job),
      .\rebuild.evt_kind     (rb_evt_kind),
      .\rebuild.ended        (rb_ended),
      .\member.req_valid     (mb_req_valid),
      .\member.req_ready     (mb_req_ready),
      .\member.req_parent    (mb_req_parent),
      .\member.req_acc       (mb_req_acc),
      .\member.req_die       (mb_req_die),
      .\member.req_block     (mb_req_block),
      .\member.req_page      (mb_req_page),
      .\member.req_cw        (mb_req_cw),
      .\member.req_ptype     (mb_req_ptype),
      .\member.req_deadline  (mb_req_deadline),
      .\member.rpt_valid     (mb_rpt_valid),
      .\member.rpt_job       (mb_rpt_job),
      .\member.rpt_parent    (mb_rpt_parent),
      .\member.rpt_acc       (mb_rpt_acc),
      .\member.rpt_result    (mb_rpt_result),
      .\member.rpt_slot      (mb_rpt_slot),
      .\patrol.req_valid     (pt_req_valid),
      .\patrol.req_ready     (pt_req_ready),
      .\patrol.req_cursor    (pt_req_cursor),
      .\patrol.req_die       (pt_req_die),
      .\patrol.req_block     (pt_req_block),
      .\patrol.req_page      (pt_req_page),
      .\patrol.req_cw        (pt_req_cw),
      .\patrol.req_refused   (pt_req_refused),
      .\patrol.rpt_valid     (pt_rpt_valid),
      .\patrol.rpt_cursor    (pt_rpt_cursor),
      .\patrol.rpt_result    (pt_rpt_result),
      .\patrol.die_idle      (pt_die_idle),
      .evt                   (evt),
      .stat                  (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control output and status level, and each payload while valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(req_ready) && !$isunknown(desc_valid) && !$isunknown(ctx_valid
          ) && !$isunknown(rel_valid), $sformatf(
          "%s: req_ready %b, desc_valid %b, ctx.valid %b, rel.valid %b",
          phase,
          req_ready,
          desc_valid,
          ctx_valid,
          rel_valid
          ));
    check_x(!$isunknown(bf_valid) && !$isunknown(ms_valid) && !$isunknown(note_ready
            ) && !$isunknown(st_valid) && !$isunknown(clr_valid), $sformatf(
          "%s: bf %b, ms %b, note.ready %b, status %b, gate_clr %b",
          phase,
          bf_valid,
          ms_valid,
          note_ready,
          st_valid,
          clr_valid
          ));
    check_x(!$isunknown(rec_req_valid) && !$isunknown(rb_req_valid) && !$isunknown(rb_evt_ready
          ) && !$isunknown(rb_ended), $sformatf(
          "%s: rec.req_valid %b, rebuild.req_valid %b, rebuild.evt_ready %b, ended unknown %b",
          phase,
          rec_req_valid,
          rb_req_valid,
          rb_evt_ready,
          $isunknown(rb_ended)
          ));
    check_x(!$isunknown(mb_req_ready) && !$isunknown(mb_rpt_valid) && !$isunknown(pt_req_ready
          ) && !$isunknown(pt_req_refused) && !$isunknown(pt_rpt_valid) && !$isunknown(pt_die_idle),
          $sformatf("%s: member ready %b rpt %b, patrol ready %b refused %b rpt %b idle %h", phase,
                    mb_req_ready, mb_rpt_valid, pt_req_ready, pt_req_refused, pt_rpt_valid,
                    pt_die_idle));
    check_x(!$isunknown(evt) && !$isunknown(stat), $sformatf("%s: evt %b, stat %h", phase, evt,
                                                             stat));
    if (desc_valid === 1'b1) begin
      check_x(!$isunknown(desc), $sformatf("%s: descriptor %h", phase, desc));
    end
    if (ctx_valid === 1'b1) begin
      check_x(!$isunknown(ctx_ended) && !$isunknown(ctx_job) && !$isunknown(ctx_info), {
            phase, ": context fields unknown"});
    end
    if (rec_req_valid === 1'b1) begin
      check_x(!$isunknown(rec_req_op) && !$isunknown(rec_req_id) && !$isunknown(rec_req_die
            ) && !$isunknown(rec_req_block), {phase, ": record request fields unknown"});
    end
    if (clr_valid === 1'b1) begin
      check_x(!$isunknown(clr_job), {phase, ": gate_clr.job unknown"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record cache, channel sequencer and completion models
  // ---------------------------------------------------------------------------
  // Each answers in its own fixed delay. The models drive at the falling
  // edge, so a take seen there happens at the next rising edge.
  int               lookups;
  int               lookup_due;
  logic [JOB_W-1:0] lookup_id;
  rec_op_e          lookup_op;
  bit               lookup_pending;
  int               descs;
  int               contexts;
  int               credit_due;
  bit               credit_pending;
  logic [JOB_W-1:0] desc_job;
  eu_desc_t         desc_seen;
  eu_ctx_t          ctx_seen;
  int               clears;
  logic [JOB_W-1:0] clear_job;
  int               accepted;

  always @(negedge clk) begin
    if (watch) begin
      rec_rsp_valid    = 1'b0;
      die_credit_valid = 1'b0;
      if ((rec_req_valid === 1'b1) && (rec_req_ready === 1'b1)) begin
        lookups        = lookups + 1;
        lookup_pending = 1'b1;
        lookup_due     = cycle + LOOKUP_DELAY;
        lookup_id      = rec_req_id;
        lookup_op      = rec_req_op;
        check((rec_req_op === REC_LOOKUP) && (rec_req_die === DIE_W'(REQ_DIE)) && (
              rec_req_block === BLOCK_W'(REQ_BLOCK)), $sformatf(
              "record request op %0d die %0d block %0d", rec_req_op, rec_req_die, rec_req_block));
      end
      if (lookup_pending && (cycle >= lookup_due)) begin
        rec_rsp_valid  = 1'b1;
        rec_rsp_id     = lookup_id;
        rec_rsp_op     = lookup_op;
        rec_rsp_record = '0;
        rec_rsp_err    = 1'b0;
        lookup_pending = 1'b0;
      end
      if ((desc_valid === 1'b1) && (desc_ready === 1'b1)) begin
        descs          = descs + 1;
        desc_seen      = desc;
        desc_job       = desc.job;
        credit_pending = 1'b1;
        credit_due     = cycle + CREDIT_DELAY;
      end
      if (credit_pending && (cycle >= credit_due)) begin
        die_credit_valid = 1'b1;
        die_credit_die   = DIE_W'(REQ_DIE);
        credit_pending   = 1'b0;
      end
      if (ctx_valid === 1'b1) begin
        contexts = contexts + 1;
        ctx_seen = ctx_info;
      end
      if (clr_valid === 1'b1) begin
        clears    = clears + 1;
        clear_job = clr_job;
      end
      accepted = accepted + int'(evt.accepted === 1'b1);
    end
  end

  // Waits for one more record lookup (0), descriptor (1) or gate clear (2)
  function automatic int counter(input int which);
    case (which)
      0:       return lookups;
      1:       return descs;
      default: return clears;
    endcase
  endfunction

  task automatic wait_for(input int which, input int target, input string what);
    int waited;
    waited = 0;
    while ((counter(which) < target) && (waited < STEP_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    check(counter(which) == target, $sformatf(
          "%s: %0d, expected %0d", what, counter(which), target));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    cfg              = 'x;
    time_us          = 'x;
    req_valid        = 1'bx;
    req              = 'x;
    desc_ready       = 1'bx;
    die_credit_valid = 1'bx;
    die_credit_die   = 'x;
    llr_release      = 1'bx;
    verdict_valid    = 1'bx;
    verdict_job      = 'x;
    verdict_slot     = 'x;
    verdict_kind     = verdict_e'('x);
    verdict_weight   = 'x;
    arr_valid        = 1'bx;
    arr_job          = 'x;
    arr_kind         = arrival_e'('x);
    bf_ready         = 1'bx;
    ms_ready         = 1'bx;
    note_valid       = 1'bx;
    note_job         = 'x;
    note_source      = note_src_e'('x);
    note_result      = note_result_e'('x);
    note_iterations  = 'x;
    st_ready         = 1'bx;
    rec_req_ready    = 1'bx;
    rec_rsp_valid    = 1'bx;
    rec_rsp_id       = 'x;
    rec_rsp_op       = rec_op_e'('x);
    rec_rsp_record   = 'x;
    rec_rsp_err      = 1'bx;
    rb_req_ready     = 1'bx;
    rb_evt_valid     = 1'bx;
    rb_evt_job       = 'x;
    rb_evt_kind      = rebuild_evt_e'('x);
    mb_req_valid     = 1'bx;
    mb_req_parent    = 'x;
    mb_req_acc       = 'x;
    mb_req_die       = 'x;
    mb_req_block     = 'x;
    mb_req_page      = 'x;
    mb_req_cw        = 'x;
    mb_req_ptype     = 'x;
    mb_req_deadline  = 'x;
    pt_req_valid     = 1'bx;
    pt_req_cursor    = 'x;
    pt_req_die       = 'x;
    pt_req_block     = 'x;
    pt_req_page      = 'x;
    pt_req_cw        = 'x;
  endtask

  // Register reset values of the small build
  task automatic drive_reset();
    cfg.retry_count      <= RETRY_W'(8);
    cfg.retry_offset     <= {NUM_PTYPES{64'hE0E4_E8EC_F0F4_F8FC}};
    cfg.soft_delta       <= OFFSET_W'(4);
    cfg.break_even       <= '0;
    cfg.host_limit       <= HOST_LIMIT;
    cfg.patrol_cap       <= PATROL_CAP;
    cfg.die_credits      <= 3'd2;
    cfg.tick_prescale    <= 16'd400;
    cfg.deadline_default <= DEADLINE_W'(100_000);
    cfg.deadline_guard   <= '0;
    time_us          <= DEADLINE_W'(1_000);
    req_valid        <= 1'b0;
    req              <= '0;
    desc_ready       <= 1'b0;
    die_credit_valid <= 1'b0;
    die_credit_die   <= '0;
    llr_release      <= 1'b0;
    verdict_valid    <= 1'b0;
    verdict_job      <= '0;
    verdict_slot     <= '0;
    verdict_kind     <= VERDICT_CLEAN;
    verdict_weight   <= '0;
    arr_valid        <= 1'b0;
    arr_job          <= '0;
    arr_kind         <= ARRIVAL_READ_FAIL;
    bf_ready         <= 1'b0;
    ms_ready         <= 1'b0;
    note_valid       <= 1'b0;
    note_job         <= '0;
    note_source      <= NOTE_BYPASS;
    note_result      <= NOTE_DONE;
    note_iterations  <= '0;
    st_ready         <= 1'b0;
    rec_req_ready    <= 1'b0;
    rec_rsp_valid    <= 1'b0;
    rec_rsp_id       <= '0;
    rec_rsp_op       <= REC_LOOKUP;
    rec_rsp_record   <= '0;
    rec_rsp_err      <= 1'b0;
    rb_req_ready     <= 1'b0;
    rb_evt_valid     <= 1'b0;
    rb_evt_job       <= '0;
    rb_evt_kind      <= REBUILD_ABORT;
    mb_req_valid     <= 1'b0;
    mb_req_parent    <= '0;
    mb_req_acc       <= '0;
    mb_req_die       <= '0;
    mb_req_block     <= '0;
    mb_req_page      <= '0;
    mb_req_cw        <= '0;
    mb_req_ptype     <= '0;
    mb_req_deadline  <= '0;
    pt_req_valid     <= 1'b0;
    pt_req_cursor    <= '0;
    pt_req_die       <= '0;
    pt_req_block     <= '0;
    pt_req_page      <= '0;
    pt_req_cw        <= '0;
  endtask

  task automatic check_idle();
    check((desc_valid === 1'b0) && (rec_req_valid === 1'b0) && (bf_valid === 1'b0) && (
          ms_valid === 1'b0) && (st_valid === 1'b0), "activity after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    lookups        = 0;
    lookup_pending = 1'b0;
    descs          = 0;
    contexts       = 0;
    credit_pending = 1'b0;
    clears         = 0;
    accepted       = 0;

    reset();
    idle_after_reset();
    check(stat.jobs_used === '0, $sformatf("%0d jobs used after reset", stat.jobs_used));

    // One host read: lookup, descriptor with its context, clean verdict and
    // the bypass notice of eu_out
    watch = 1'b1;
    @(negedge clk);
    desc_ready    = 1'b1;
    rec_req_ready = 1'b1;
    bf_ready      = 1'b1;
    ms_ready      = 1'b1;
    st_ready      = 1'b1;
    rb_req_ready  = 1'b1;
    req_valid     = 1'b1;
    req.tag       = HOST_TAG;
    req.die       = DIE_W'(REQ_DIE);
    req.block     = BLOCK_W'(REQ_BLOCK);
    req.page      = PAGE_W'(REQ_PAGE);
    req.cw        = CWI_W'(REQ_CW);
    @(posedge clk);
    while (req_ready !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;

    wait_for(0, 1, "record lookups");
    wait_for(1, 1, "descriptors");
    check((desc_seen.die === DIE_W'(REQ_DIE)) && (desc_seen.block === BLOCK_W'(REQ_BLOCK)) && (
          desc_seen.page === PAGE_W'(REQ_PAGE)) && (desc_seen.cw === CWI_W'(REQ_CW)) && (
          desc_seen.offset === '0) && (desc_seen.sensings === 1'b0) && (
          desc_seen.pool === POOL_NORMAL) && (desc_seen.patrol === 1'b0), $sformatf(
          "descriptor %h", desc_seen));
    check(contexts >= 1, "no context for the descriptor");
    check((ctx_seen.tag === HOST_TAG) && (ctx_seen.dest === DEST_HOST) && (
          ctx_seen.pool === POOL_NORMAL), $sformatf("context %h", ctx_seen));
    repeat (CREDIT_DELAY + 4) @(posedge clk);

    @(negedge clk);
    verdict_valid  = 1'b1;
    verdict_job    = desc_job;
    verdict_slot   = SLOT_W'(VERDICT_SLOT);
    verdict_kind   = VERDICT_CLEAN;
    verdict_weight = '0;
    @(negedge clk);
    verdict_valid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    note_valid      = 1'b1;
    note_job        = desc_job;
    note_source     = NOTE_BYPASS;
    note_result     = NOTE_DONE;
    note_iterations = '0;
    @(posedge clk);
    while (note_ready !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    note_valid = 1'b0;

    wait_for(2, 1, "gate clears");
    check(clear_job === desc_job, $sformatf("gate clear of job %0d, expected %0d", clear_job,
                                            desc_job));
    repeat (IDLE_CYCLES) @(posedge clk);
    check(stat.jobs_used === '0, $sformatf("%0d jobs used at the end", stat.jobs_used));
    check(accepted == 1, $sformatf("%0d accepted events", accepted));
    check((bf_valid === 1'b0) && (ms_valid === 1'b0) && (st_valid === 1'b0),
          "decode or status after a clean read");

    finish_bench();
  end

endmodule
