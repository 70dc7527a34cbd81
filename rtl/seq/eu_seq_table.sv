// =============================================================================
// eu_seq_table.sv : job table pipeline, step and write stages
// =============================================================================

module eu_seq_table
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256
) (
    input logic clk,
    input logic rst_n,

    // Configuration and time
    input logic [   RETRY_W-1:0]                                retry_count,
    input logic [NUM_PTYPES-1:0][MAX_RETRIES-1:0][OFFSET_W-1:0] retry_offset,
    input logic [  ERRCNT_W-1:0]                                break_even,
    input logic [DEADLINE_W-1:0]                                deadline_guard,
    input logic [DEADLINE_W-1:0]                                deadline_default,
    input logic [DEADLINE_W-1:0]                                time_us,

    // Winning event, sweep read and admission
    input  logic                        a_valid,
    input  seq_event_t                  a_ev,
    input  logic                        take_sweep,
    // The small build reads the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [     JOB_W-1:0] sweep_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        take_req,
    input  logic                        take_rsp,
    // Only the job, parent and deadline of an admission are stored here
    /* verilator lint_off UNUSEDSIGNAL */
    input  admit_t                      admit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [DEADLINE_W-1:0] default_deadline,

    // Die state for patrol reads
    input logic [MAX_DIES-1:0] die_idle,

    // Room for a read not counted at its leave to wait for eu_ms
    input logic ms_room,

    // Step and write stages
    output logic                      b_valid,
    output seq_event_t                b_ev,
    output job_state_t                b_old,
    output logic                      c_valid,
    output logic         [ JOB_W-1:0] c_job,
    output logic         [SLOT_W-1:0] c_slot,
    output job_state_t                c_state,
    output step_action_t              c_act,

    // Table state
    output logic [            NUM_JOBS-1:0] active_jobs,
    output logic [            NUM_JOBS-1:0] ended_jobs,
    output logic [$clog2(LOOKUP_CAP+1)-1:0] lookups,
    output logic [                 JOB_W:0] recovering
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int COUNT_W = JOB_W + 1;

  logic         [ JOB_IDX_W-1:0] a_job;
  logic                          b_hit_c;
  logic                          b_hit_d;
  job_state_t                    job_rdata;
  job_state_t                    b_nxt;
  step_action_t                  b_act;
  logic                          b_expired;
  logic                          b_parent_gone;
  logic                          b_die_free;
  job_state_t                    d_state;
  logic         [  NUM_JOBS-1:0] stopped_jobs;
  logic         [DEADLINE_W-1:0] guard_time;
  sweep_info_t                   sweep_rdata;
  logic         [DEADLINE_W-1:0] deadline_left;
  logic         [ JOB_IDX_W-1:0] parent_idx;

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

  // Macros at 64 jobs as well, for area
  eu_ram_1r1w #(
      .DEPTH       (NUM_JOBS),
      .WIDTH       ($bits(sweep_info_t)),
      .ALWAYS_MACRO(1'b1)
  ) u_sweep_info (
      .clk  (clk),
      .re   (take_sweep),
      .raddr(sweep_ptr[JOB_IDX_W-1:0]),
      .rdata(sweep_rdata),
      .we   (take_req),
      .waddr(admit.job[JOB_IDX_W-1:0]),
      .wdata({admit.parent, admit.deadline})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_time       <= '0;
      default_deadline <= '0;
    end else begin
      guard_time       <= time_us + deadline_guard;
      default_deadline <= time_us + deadline_default;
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
  assign b_die_free = die_idle[b_old.die] && !(c_valid && c_act.link && c_state.die == b_old.die);

  eu_seq_step u_step (
      .retry_count (retry_count),
      .retry_offset(retry_offset),
      .break_even  (break_even),
      .ev          (b_ev),
      .old         (b_old),
      .expired     (b_expired),
      .parent_gone (b_parent_gone),
      .die_free    (b_die_free),
      .ms_room     (ms_room),
      .nxt         (b_nxt),
      .act         (b_act)
  );

  // ---------------------------------------------------------------------------
  // Write stage state and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_jobs  <= '0;
      ended_jobs   <= '0;
      stopped_jobs <= '0;
      lookups      <= '0;
      recovering   <= '0;
    end else begin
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
    end
  end

endmodule
