// =============================================================================
// eu_seq_admit.sv : job admission, entry counts and free list
// =============================================================================

module eu_seq_admit
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_ACC  = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [       JOB_W:0] host_limit,
    input logic [       JOB_W:0] patrol_cap,
    input logic [DEADLINE_W-1:0] default_deadline,

    // Host requests
    input  logic    req_valid,
    output logic    req_ready,
    input  eu_req_t req,

    // Member requests
    input  logic                  member_valid,
    output logic                  member_ready,
    input  logic [     JOB_W-1:0] member_parent,
    input  logic [     ACC_W-1:0] member_acc,
    input  logic [     DIE_W-1:0] member_die,
    input  logic [   BLOCK_W-1:0] member_block,
    input  logic [    PAGE_W-1:0] member_page,
    input  logic [     CWI_W-1:0] member_cw,
    input  logic [   PTYPE_W-1:0] member_ptype,
    input  logic [DEADLINE_W-1:0] member_deadline,

    // Patrol requests
    input  logic                patrol_valid,
    output logic                patrol_ready,
    output logic                patrol_refused,
    input  logic                patrol_die_idle,
    input  logic [CURSOR_W-1:0] patrol_cursor,
    input  logic [   DIE_W-1:0] patrol_die,
    input  logic [ BLOCK_W-1:0] patrol_block,
    input  logic [  PAGE_W-1:0] patrol_page,
    input  logic [   CWI_W-1:0] patrol_cw,

    // Job table side
    input  logic   slot_free,
    input  logic   room,
    output logic   turn,
    output logic   take,
    output admit_t admit,

    // Entries freed by the write stage
    input logic              free_valid,
    input logic  [JOB_W-1:0] free_job,
    input dest_e             free_dest,

    // Counts
    output logic [               JOB_W:0] used_jobs,
    output logic [               JOB_W:0] host_jobs,
    output logic [               JOB_W:0] patrol_jobs,
    output logic [               JOB_W:0] member_jobs,
    output logic [               JOB_W:0] fresh,
    output logic [$clog2(NUM_JOBS+1)-1:0] free_count
);

  localparam int COUNT_W = JOB_W + 1;
  localparam int HOST_MAX = NUM_JOBS - ACC_MEMBERS * NUM_ACC;

  localparam logic [COUNT_W-1:0] HOST_MAX_C = COUNT_W'(HOST_MAX);
  localparam logic [COUNT_W-1:0] JOBS_C = COUNT_W'(NUM_JOBS);

  logic [COUNT_W-1:0] host_cap;
  logic [COUNT_W-1:0] shared_jobs;
  logic               fresh_left;
  logic               free_ready;
  logic [  JOB_W-1:0] free_head;
  // Observed only by eu_seq_chk
  /* verilator lint_off UNUSEDSIGNAL */
  logic               free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               entry_ok;
  logic               shared_ok;
  logic               host_ok;
  logic               patrol_ok;
  logic               take_member;
  logic               take_host;
  logic               take_patrol;
  logic               member_turn;
  logic               host_turn;
  logic               patrol_turn;
  logic               patrol_held;
  logic               patrol_idle;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  // Member requests need only a free entry, because host and patrol jobs
  // leave ACC_MEMBERS entries an accumulator unused.
  assign host_cap   = (host_limit < HOST_MAX_C) ? host_limit : HOST_MAX_C;
  assign fresh_left = (fresh < JOBS_C);
  assign entry_ok   = room && (fresh_left || free_ready);
  assign shared_ok  = (shared_jobs < HOST_MAX_C);
  assign host_ok    = entry_ok && shared_ok && (host_jobs < host_cap);
  assign patrol_ok  = entry_ok && shared_ok && (patrol_jobs < patrol_cap);

  // ---------------------------------------------------------------------------
  // Source select, members first
  // ---------------------------------------------------------------------------
  // The source that may take a slot is chosen a cycle ahead from the valids,
  // which stay up until their handshake. No ready then depends on another
  // source's valid, at the cost of one cycle before a new source is served.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_turn <= 1'b0;
      host_turn   <= 1'b0;
      patrol_turn <= 1'b0;
    end else begin
      member_turn <= member_valid;
      host_turn   <= !member_valid && req_valid && host_ok;
      patrol_turn <= !member_valid && !(req_valid && host_ok) && patrol_valid;
    end
  end

  // The die of a patrol request is looked up a cycle before its handshake.
  // The lookup is used only while the request it was made for is still held,
  // and a request for a busy die, or one without a free patrol entry, is
  // refused rather than kept waiting.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_held <= 1'b0;
      patrol_idle <= 1'b0;
    end else begin
      patrol_held <= patrol_valid && !patrol_ready;
      patrol_idle <= patrol_die_idle;
    end
  end

  assign turn           = member_turn || host_turn || patrol_turn;
  assign member_ready   = slot_free && entry_ok && member_turn;
  assign req_ready      = slot_free && host_ok && host_turn;
  assign patrol_ready   = slot_free && patrol_turn && patrol_held;
  assign patrol_refused = !(patrol_idle && patrol_ok);

  assign take_member    = member_valid && member_ready;
  assign take_host      = req_valid && req_ready;
  assign take_patrol    = patrol_valid && patrol_ready && !patrol_refused;
  assign take           = take_member || take_host || take_patrol;

  always_comb begin
    admit     = '0;
    admit.job = fresh_left ? fresh[JOB_W-1:0] : free_head;
    if (member_turn) begin
      admit.dest     = DEST_MEMBER;
      admit.tag      = eu_member_tag_t'{zero: '0, acc: member_acc, parent: member_parent};
      admit.die      = member_die;
      admit.block    = member_block;
      admit.page     = member_page;
      admit.cw       = member_cw;
      admit.ptype    = member_ptype;
      admit.deadline = member_deadline;
      admit.parent   = member_parent;
    end else if (host_turn) begin
      admit.dest     = DEST_HOST;
      admit.tag      = req.tag;
      admit.die      = req.die;
      admit.block    = req.block;
      admit.page     = req.page;
      admit.cw       = req.cw;
      admit.ptype    = req.ptype;
      admit.stripe   = req.stripe_en;
      admit.group    = req.stripe_group;
      admit.deadline = (req.deadline != '0) ? req.deadline : default_deadline;
    end else begin
      admit.dest     = DEST_PATROL;
      admit.tag      = TAG_W'(patrol_cursor);
      admit.die      = patrol_die;
      admit.block    = patrol_block;
      admit.page     = patrol_page;
      admit.cw       = patrol_cw;
      admit.deadline = default_deadline;
    end
  end

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_JOBS)
  ) u_free_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_in_ready),
      .in_data  (free_job),
      .out_valid(free_ready),
      .out_ready(take && !fresh_left),
      .out_data (free_head),
      .count    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Entry counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh       <= '0;
      used_jobs   <= '0;
      shared_jobs <= '0;
      host_jobs   <= '0;
      patrol_jobs <= '0;
      member_jobs <= '0;
    end else begin
      if (take && fresh_left) begin
        fresh <= fresh + 1'b1;
      end
      used_jobs <= used_jobs + COUNT_W'(take) - COUNT_W'(free_valid);
      shared_jobs <= shared_jobs + COUNT_W'(take_host || take_patrol) -
          COUNT_W'(free_valid && free_dest != DEST_MEMBER);
      host_jobs <= host_jobs + COUNT_W'(take_host) - COUNT_W'(free_valid && free_dest == DEST_HOST);
      patrol_jobs <= patrol_jobs + COUNT_W'(take_patrol) -
          COUNT_W'(free_valid && free_dest == DEST_PATROL);
      member_jobs <= member_jobs + COUNT_W'(take_member) -
          COUNT_W'(free_valid && free_dest == DEST_MEMBER);
    end
  end

endmodule
