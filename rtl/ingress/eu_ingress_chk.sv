// =============================================================================
// eu_ingress_chk.sv : read stream rules and one result a descriptor part
// =============================================================================

module eu_ingress_chk
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rd_tvalid,
    input logic                     rd_tready,
    input logic        [BEAT_W-1:0] rd_tdata,
    input eu_rd_user_t              rd_tuser,
    input logic                     rd_tlast,
    input logic                     ctx_valid,
    input logic                     ctx_ended,
    input logic        [ JOB_W-1:0] ctx_job,
    input logic                     ctx_sensings,
    input logic                     beat_valid,
    input logic                     beat_last,
    input logic                     beat_err,
    input logic        [ JOB_W-1:0] beat_job,
    input logic                     arrival_valid,
    input logic        [ JOB_W-1:0] arrival_job,
    input arrival_e                 arrival_kind
);

  // ---------------------------------------------------------------------------
  // AXI4-Stream input
  // ---------------------------------------------------------------------------
  logic               mid_plane;
  logic   [JOB_W-1:0] plane_job;
  plane_e             plane_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_plane  <= 1'b0;
      plane_job  <= '0;
      plane_kind <= PLANE_HARD;
    end else if (rd_tvalid && rd_tready) begin
      mid_plane <= !rd_tlast;
      if (!mid_plane) begin
        plane_job  <= rd_tuser.job;
        plane_kind <= rd_tuser.plane;
      end
    end
  end

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tvalid && !rd_tready |=> rd_tvalid && $stable(
      rd_tdata
  ) && $stable(
      rd_tuser
  ) && $stable(
      rd_tlast
  ));

  a_rd_plane_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tvalid && mid_plane |-> rd_tuser.job == plane_job && rd_tuser.plane == plane_kind);

  // ---------------------------------------------------------------------------
  // Exactly one result for each descriptor part
  // ---------------------------------------------------------------------------
  logic   [MAX_JOBS-1:0] hard_open;
  logic   [MAX_JOBS-1:0] pair_open;
  logic                  ended_q;
  plane_e                ended_plane_q;
  logic                  verdict_due;
  logic                  hard_result;
  logic                  pair_result;

  assign verdict_due = beat_valid && beat_last && !beat_err;
  assign hard_result = arrival_valid && ended_plane_q == PLANE_HARD;
  assign pair_result = arrival_valid && ended_plane_q != PLANE_HARD;

  // Results leave two cycles after the last beat, behind the decision stage
  logic   ended_d;
  plane_e ended_plane_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_d       <= 1'b0;
      ended_plane_d <= PLANE_HARD;
      ended_q       <= 1'b0;
      ended_plane_q <= PLANE_HARD;
    end else begin
      ended_d       <= rd_tvalid && rd_tready && rd_tlast;
      ended_plane_d <= mid_plane ? plane_kind : rd_tuser.plane;
      ended_q       <= ended_d;
      ended_plane_q <= ended_plane_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hard_open <= '0;
      pair_open <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (ctx_valid && !ctx_ended && int'(ctx_job) == j) begin
          hard_open[j] <= 1'b1;
          pair_open[j] <= ctx_sensings;
        end else begin
          if ((verdict_due && int'(beat_job) == j) || (hard_result && int'(arrival_job) == j)) begin
            hard_open[j] <= 1'b0;
          end
          if (pair_result && int'(arrival_job) == j) begin
            pair_open[j] <= 1'b0;
          end
        end
      end
    end
  end

  a_descriptor_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_ended |-> int'(ctx_job) < NUM_JOBS && !hard_open[ctx_job] &&
                                  !pair_open[ctx_job]);

  a_result_at_plane_end :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid |-> ended_q);

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_due |-> int'(beat_job) < NUM_JOBS && hard_open[beat_job]);

  a_hard_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_result |-> int'(arrival_job) < NUM_JOBS && hard_open[arrival_job] &&
                      arrival_kind inside {ARRIVAL_READ_FAIL, ARRIVAL_DRAINED});

  a_pair_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_result |-> int'(arrival_job) < NUM_JOBS && pair_open[arrival_job] &&
                      arrival_kind inside {ARRIVAL_SOFT_DONE, ARRIVAL_SOFT_FAIL, ARRIVAL_DRAINED});

  // Cover points
  c_read_fail :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_valid && arrival_kind == ARRIVAL_READ_FAIL);

  c_drained :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_valid && arrival_kind == ARRIVAL_DRAINED);

  c_beat_error :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_err);

endmodule

bind eu_ingress eu_ingress_chk #(
    .NUM_JOBS(NUM_JOBS)
) u_eu_ingress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_tvalid    (rd_tvalid),
    .rd_tready    (rd_tready),
    .rd_tdata     (rd_tdata),
    .rd_tuser     (rd_tuser),
    .rd_tlast     (rd_tlast),
    .ctx_valid    (ctx.valid),
    .ctx_ended    (ctx.ended),
    .ctx_job      (ctx.job),
    .ctx_sensings (ctx.info.sensings),
    .beat_valid   (beat.valid),
    .beat_last    (beat.last),
    .beat_err     (beat.err),
    .beat_job     (beat.job),
    .arrival_valid(arrival.valid),
    .arrival_job  (arrival.job),
    .arrival_kind (arrival.kind)
);
