// =============================================================================
// eu_seq_end.sv : context pulses, deadline ends and status requests
// =============================================================================

module eu_seq_end
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256
) (
    input logic clk,
    input logic rst_n,

    // Descriptor handshake
    input logic                   desc_valid,
    input logic                   desc_take,
    input logic    [   JOB_W-1:0] desc_job,
    input eu_ctx_t                desc_ctx,
    input logic    [NUM_JOBS-1:0] ended_jobs,

    // Job table write stage
    input  logic                                    end_push,
    input  end_entry_t                              end_in,
    output logic                                    end_in_ready,
    output logic          [$clog2(END_DEPTH+1)-1:0] end_count,
    input  logic                                    step_push,
    input  status_entry_t                           step_status,

    // Context pulses
    output logic                ctx_valid,
    output logic                ctx_ended,
    output logic    [JOB_W-1:0] ctx_job,
    output eu_ctx_t             ctx_info,

    // Status requests to eu_out
    output logic                                   status_valid,
    input  logic                                   status_ready,
    output status_entry_t                          status_head,
    output logic                                   status_push,
    output status_entry_t                          status_in,
    output logic                                   status_in_ready,
    output logic          [$clog2(NUM_JOBS+1)-1:0] status_count,
    output logic                                   reend_valid
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);

  end_entry_t             end_head;
  logic                   end_valid;
  logic                   end_free;
  logic                   end_send;
  logic                   reend_send;
  logic                   told;
  logic                   issue_send;
  logic       [JOB_W-1:0] reend_job;
  eu_ctx_t                reend_ctx;

  // ---------------------------------------------------------------------------
  // Context pulses
  // ---------------------------------------------------------------------------
  // The issue pulse goes out in the first cycle in which a descriptor is
  // offered, so that the pulse does not wait for desc_ready. An offered
  // descriptor is always taken, so the context is never written for a read
  // that is not made. The end pulse of a deadline goes out as soon as the
  // port is free, even while the job still holds the descriptor register. The
  // deadline status is queued only with the end pulse, so that eu_out holds
  // the tag when it claims. The issue pulse of a descriptor offered after its
  // job ended clears the ended flag in eu_ingress again, so a second end pulse
  // follows it, in the next cycle because offers are at least two cycles
  // apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      told <= 1'b0;
    end else if (desc_take) begin
      told <= 1'b0;
    end else if (issue_send) begin
      told <= 1'b1;
    end
  end

  assign issue_send = desc_valid && !told;
  assign reend_send = reend_valid && !issue_send;
  assign end_free   = !issue_send && !reend_valid && !step_push;
  assign end_send   = end_valid && end_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reend_valid <= 1'b0;
    end else if (issue_send) begin
      reend_valid <= ended_jobs[desc_job[JOB_IDX_W-1:0]];
    end else if (reend_send) begin
      reend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_send) begin
      reend_job         <= desc_job;
      reend_ctx         <= '0;
      reend_ctx.pool    <= POOL_NORMAL;
      reend_ctx.dest    <= desc_ctx.dest;
      reend_ctx.tag     <= desc_ctx.tag;
      reend_ctx.retries <= desc_ctx.retries;
    end
  end

  always_comb begin
    ctx_valid = issue_send || reend_send || end_send;
    ctx_ended = !issue_send;
    if (issue_send) begin
      ctx_job  = desc_job;
      ctx_info = desc_ctx;
    end else if (reend_send) begin
      ctx_job  = reend_job;
      ctx_info = reend_ctx;
    end else begin
      ctx_job          = end_head.job;
      ctx_info         = '0;
      ctx_info.pool    = POOL_NORMAL;
      ctx_info.dest    = end_head.dest;
      ctx_info.tag     = end_head.tag;
      ctx_info.retries = end_head.retries;
    end
  end

  eu_fifo #(
      .WIDTH($bits(end_entry_t)),
      .DEPTH(END_DEPTH)
  ) u_end_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_in_ready),
      .in_data  (end_in),
      .out_valid(end_valid),
      .out_ready(end_send),
      .out_data (end_head),
      .count    (end_count)
  );

  // ---------------------------------------------------------------------------
  // Status requests
  // ---------------------------------------------------------------------------
  // Member and patrol jobs end without a status.
  assign status_push = step_push || (end_send && end_head.dest == DEST_HOST);

  always_comb begin
    if (step_push) begin
      status_in = step_status;
    end else begin
      status_in = '{
          job: end_head.job,
          outcome: OUTCOME_DEADLINE,
          path: end_head.path,
          iterations: '0
      };
    end
  end

  // RAM form at 64 jobs as well, for area
  eu_fifo #(
      .WIDTH       ($bits(status_entry_t)),
      .DEPTH       (NUM_JOBS),
      .ALWAYS_MACRO(1'b1)
  ) u_status_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_push),
      .in_ready (status_in_ready),
      .in_data  (status_in),
      .out_valid(status_valid),
      .out_ready(status_ready),
      .out_data (status_head),
      .count    (status_count)
  );

endmodule
