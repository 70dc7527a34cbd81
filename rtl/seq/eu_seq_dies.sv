// =============================================================================
// eu_seq_dies.sv : per-die descriptor queues, credits and issue
// =============================================================================

module eu_seq_dies
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_DIES = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         2:0] die_credits,
    input logic [OFFSET_W-1:0] soft_delta,

    // Job fields and state
    input logic                       static_we,
    // The small build uses only the low bits of job numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [   JOB_W-1:0] static_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input job_static_t                static_data,
    input logic        [NUM_JOBS-1:0] ended_jobs,

    // Links from the job table
    input logic               link_valid,
    // The small build uses only the low bits of die numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [DIE_W-1:0] link_die,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [JOB_W-1:0] link_job,
    input issue_t             link_issue,

    // Queue head outcome to the job table
    output logic             head_valid,
    output logic [JOB_W-1:0] head_job,
    output logic             head_issued,
    input  logic             head_take,

    // Descriptors and die credits
    output logic                 desc_valid,
    input  logic                 desc_ready,
    output eu_desc_t             desc,
    output eu_ctx_t              desc_ctx,
    input  logic                 die_credit_valid,
    // The small build uses only the low bits of die numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [DIE_W-1:0] die_credit_die,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status
    output logic [MAX_DIES-1:0] die_idle,
    output logic [         8:0] credits_out
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int CREDIT_W = 3;
  localparam int TOTAL_W = $bits(credits_out);

  logic        [ NUM_DIES-1:0] nonempty;
  logic        [    JOB_W-1:0] head            [NUM_DIES];
  logic        [    JOB_W-1:0] tail            [NUM_DIES];
  logic        [ CREDIT_W-1:0] outstanding     [NUM_DIES];
  logic        [ CREDIT_W-1:0] outstanding_next[NUM_DIES];

  logic        [DIE_IDX_W-1:0] link_idx;
  logic        [DIE_IDX_W-1:0] return_idx;
  logic        [ NUM_DIES-1:0] eligible;
  // The one-hot grant is not needed, the index selects the die
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_DIES-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [DIE_IDX_W-1:0] pick_die;
  logic                        any;
  logic                        pop;
  logic        [    JOB_W-1:0] pick_job;

  logic                        sel_valid;
  logic        [DIE_IDX_W-1:0] sel_die;
  logic        [    JOB_W-1:0] sel_job;
  logic                        sel_ended;
  logic                        sel_only;
  logic                        issue;
  logic                        desc_full;

  logic        [    JOB_W-1:0] next_job;
  logic                        next_we;
  job_static_t                 fields;
  issue_t                      read_info;

  assign link_idx   = link_die[DIE_IDX_W-1:0];
  assign return_idx = die_credit_die[DIE_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Die arbiter
  // ---------------------------------------------------------------------------
  // A die being linked this cycle is held back, so the next-pointer write
  // never meets the head read of the same queue.
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      eligible[d] = nonempty[d] && (outstanding[d] < die_credits) &&
          !(link_valid && link_idx == DIE_IDX_W'(unsigned'(d)));
    end
  end

  assign pop      = any && !sel_valid && !head_valid && !desc_full;
  assign pick_job = head[pick_die];

  eu_rr_arb #(
      .N(NUM_DIES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .take   (pop),
      .gnt    (grant),
      .gnt_idx(pick_die),
      .any    (any)
  );

  // ---------------------------------------------------------------------------
  // Next pointers, request fields and read fields
  // ---------------------------------------------------------------------------
  assign next_we = link_valid && nonempty[link_idx];

  eu_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH(JOB_W)
  ) u_next (
      .clk  (clk),
      .re   (pop),
      .raddr(pick_job[JOB_IDX_W-1:0]),
      .rdata(next_job),
      .we   (next_we),
      .waddr(tail[link_idx][JOB_IDX_W-1:0]),
      .wdata(link_job)
  );

  // Macros at 64 jobs as well, for area
  eu_ram_1r1w #(
      .DEPTH       (NUM_JOBS),
      .WIDTH       ($bits(job_static_t)),
      .ALWAYS_MACRO(1'b1)
  ) u_static (
      .clk  (clk),
      .re   (pop),
      .raddr(pick_job[JOB_IDX_W-1:0]),
      .rdata(fields),
      .we   (static_we),
      .waddr(static_job[JOB_IDX_W-1:0]),
      .wdata(static_data)
  );

  eu_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(issue_t))
  ) u_issue (
      .clk  (clk),
      .re   (pop),
      .raddr(pick_job[JOB_IDX_W-1:0]),
      .rdata(read_info),
      .we   (link_valid),
      .waddr(link_job[JOB_IDX_W-1:0]),
      .wdata(link_issue)
  );

  // ---------------------------------------------------------------------------
  // Selected head
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_die   <= '0;
      sel_job   <= '0;
    end else begin
      sel_valid <= pop;
      sel_die   <= pick_die;
      sel_job   <= pick_job;
    end
  end

  assign sel_ended = ended_jobs[sel_job[JOB_IDX_W-1:0]];
  assign sel_only  = (tail[sel_die] == sel_job);
  assign issue     = sel_valid && !sel_ended;

  // ---------------------------------------------------------------------------
  // Queue heads and tails
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty <= '0;
      for (int d = 0; d < NUM_DIES; d++) begin
        head[d] <= '0;
        tail[d] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DIES; d++) begin
        if (sel_valid && sel_die == DIE_IDX_W'(unsigned'(d))) begin
          if (!sel_only) begin
            head[d] <= next_job;
          end else if (link_valid && link_idx == DIE_IDX_W'(unsigned'(d))) begin
            head[d] <= link_job;
          end else begin
            nonempty[d] <= 1'b0;
          end
        end else if (link_valid && link_idx == DIE_IDX_W'(unsigned'(d)) && !nonempty[d]) begin
          head[d]     <= link_job;
          nonempty[d] <= 1'b1;
        end
        if (link_valid && link_idx == DIE_IDX_W'(unsigned'(d))) begin
          tail[d] <= link_job;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die credits
  // ---------------------------------------------------------------------------
  // The counts are loaded every cycle rather than through an enable. With an
  // enable the mapped next-state logic let an unknown count through the reset
  // in a gate-level run from X.
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      outstanding_next[d] = outstanding[d] +
          CREDIT_W'(issue && sel_die == DIE_IDX_W'(unsigned'(d))) -
          CREDIT_W'(die_credit_valid && return_idx == DIE_IDX_W'(unsigned'(d)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_out <= '0;
      for (int d = 0; d < NUM_DIES; d++) begin
        outstanding[d] <= '0;
      end
    end else begin
      credits_out <= credits_out + TOTAL_W'(issue) - TOTAL_W'(die_credit_valid);
      for (int d = 0; d < NUM_DIES; d++) begin
        outstanding[d] <= outstanding_next[d];
      end
    end
  end

  always_comb begin
    die_idle = '1;
    for (int d = 0; d < NUM_DIES; d++) begin
      die_idle[d] = !nonempty[d] && (outstanding[d] == '0) &&
          !(sel_valid && sel_die == DIE_IDX_W'(unsigned'(d)));
    end
  end

  // ---------------------------------------------------------------------------
  // Head outcome and descriptor register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_job    <= '0;
      head_issued <= 1'b0;
      desc_full   <= 1'b0;
    end else begin
      if (sel_valid) begin
        head_valid  <= 1'b1;
        head_job    <= sel_job;
        head_issued <= !sel_ended;
      end else if (head_take) begin
        head_valid <= 1'b0;
      end
      if (issue) begin
        desc_full <= 1'b1;
      end else if (desc_valid && desc_ready) begin
        desc_full <= 1'b0;
      end
    end
  end

  // The descriptor is offered only once its issue event is in the job table,
  // so no result of its planes can overtake that event.
  assign desc_valid = desc_full && !head_valid;

  always_ff @(posedge clk) begin
    if (issue) begin
      desc.job          <= sel_job;
      desc.die          <= fields.die;
      desc.block        <= fields.block;
      desc.page         <= fields.page;
      desc.cw           <= fields.cw;
      desc.offset       <= read_info.offset;
      desc.sensings     <= read_info.sensings;
      desc.soft_delta   <= soft_delta;
      desc.pool         <= read_info.pool;
      desc.patrol       <= (fields.dest == DEST_PATROL);
      desc_ctx.pool     <= read_info.pool;
      desc_ctx.sensings <= read_info.sensings;
      desc_ctx.dest     <= fields.dest;
      desc_ctx.tag      <= fields.tag;
      desc_ctx.retries  <= read_info.retries;
    end
  end

endmodule
