// =============================================================================
// eu_rec_wait_chk.sv : eu_rec_wait answers, fills and fairness
// =============================================================================

module eu_rec_wait_chk
  import eu_pkg::*;
#(
    parameter int WAITERS = 16,
    parameter int IDX_W   = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alloc,
    input logic                                alloc_ready,
    input logic    [            IDX_W-1:0]     alloc_idx,
    input logic                                fill,
    input logic    [            IDX_W-1:0]     fill_idx,
    input logic                                flush_done,
    input logic                                flush_port,
    input logic    [            JOB_W-1:0]     flush_id,
    input logic    [$clog2(WAITERS+1)-1:0]     free_count,
    input logic                                valid      [WAITERS],
    input logic                                ready      [WAITERS],
    input logic                                port       [WAITERS],
    input logic    [            IDX_W-1:0]     idx        [WAITERS],
    input logic    [                  1:0][WAITERS-1:0] answer_req,
    input logic    [                  1:0]     answer_take,
    input logic    [          WAITERS-1:0]     answered,
    input logic    [                  1:0]     rsp_valid,
    input logic    [                  1:0][JOB_W-1:0] rsp_id,
    input rec_op_e [                  1:0]     rsp_op
);

  localparam int PASS_W = $clog2(WAITERS + 1) + 1;

  logic [WAITERS-1:0]             live;
  logic [WAITERS-1:0][PASS_W-1:0] passed_over;

  always_comb begin
    for (int i = 0; i < WAITERS; i++) begin
      live[i] = valid[i];
    end
  end

  // Answers given on a waiter's port while it was ready and unanswered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int i = 0; i < WAITERS; i++) begin
        if (!valid[i] || !ready[i] || answered[i]) begin
          passed_over[i] <= '0;
        end else if (answer_take[port[i]]) begin
          passed_over[i] <= passed_over[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment of the waiters
  // ---------------------------------------------------------------------------
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_count != '0);

  a_alloc_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && !alloc_ready |-> !(fill && fill_idx == alloc_idx));

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + $countones(live) == WAITERS);

  for (genvar i = 0; i < WAITERS; i++) begin : g_waiter
    a_fill_reaches :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill && valid[i] && !ready[i] && idx[i] == fill_idx |=> valid[i] && ready[i]);

    a_answered_freed :
    assert property (@(posedge clk) disable iff (!rst_n) answered[i] |=> !valid[i]);

    a_answer_ready :
    assert property (@(posedge clk) disable iff (!rst_n) answered[i] |-> valid[i] && ready[i]);

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(passed_over[i]) < WAITERS);
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_flush_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_done && flush_port == p[0] |=> rsp_valid[p] && rsp_op[p] == REC_FLUSH &&
        rsp_id[p] == $past(flush_id));

    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_req[p] != '0 && !(flush_done && flush_port == p[0]) |=>
        rsp_valid[p] && rsp_op[p] != REC_FLUSH);

    a_rsp_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[p] |-> $past(answer_take[p] || (flush_done && flush_port == p[0])));
  end

endmodule

bind eu_rec_wait eu_rec_wait_chk #(
    .WAITERS(WAITERS),
    .IDX_W  (IDX_W)
) u_eu_rec_wait_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_ready(alloc_ready),
    .alloc_idx  (alloc_idx),
    .fill       (fill),
    .fill_idx   (fill_idx),
    .flush_done (flush_done),
    .flush_port (flush_port),
    .flush_id   (flush_id),
    .free_count (free_count),
    .valid      (valid),
    .ready      (ready),
    .port       (port),
    .idx        (idx),
    .answer_req (answer_req),
    .answer_take(answer_take),
    .answered   (answered),
    .rsp_valid  (rsp_valid),
    .rsp_id     (rsp_id),
    .rsp_op     (rsp_op)
);
