// =============================================================================
// eu_rec_chk.sv : record cache pipeline and response rules
// =============================================================================

module eu_rec_chk
  import eu_pkg::*;
#(
    parameter int WAITERS = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic    [                  1:0] in_ready,
    input logic    [                  1:0] lookup_in,
    input logic    [                  1:0] flush_in,
    input logic    [                  1:0] rsp_valid,
    input rec_op_e [                  1:0] rsp_op,
    input logic                            accept,
    input logic                            accept_busy,
    input logic                            client_hit,
    input logic                            cam_hit,
    input logic                            fill_done,
    input logic                            fill_cached,
    input logic                            wait_alloc,
    input logic    [$clog2(WAITERS+1)-1:0] wait_free_count,
    input logic                            work_pending,
    input logic                            walk_busy,
    input logic                            stat_busy,
    input logic                            stat_flush_busy
);

  logic [1:0][8:0] lookups_open;
  logic [1:0]      flush_open;

  // ---------------------------------------------------------------------------
  // One response a lookup, one a flush
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_open <= '0;
      flush_open   <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        logic answer;
        answer = rsp_valid[p] && (rsp_op[p] != REC_FLUSH);
        lookups_open[p] <= lookups_open[p] + 9'(in_ready[p] && lookup_in[p]) - 9'(answer);
        if (in_ready[p] && flush_in[p]) begin
          flush_open[p] <= 1'b1;
        end else if (rsp_valid[p] && (rsp_op[p] == REC_FLUSH)) begin
          flush_open[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    a_answer_was_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] && rsp_op[p] != REC_FLUSH |-> lookups_open[p] != '0);

    a_answer_is_a_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] |-> rsp_op[p] inside {REC_LOOKUP, REC_FW_READ, REC_FLUSH});

    a_flush_answer_was_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] && rsp_op[p] == REC_FLUSH |-> flush_open[p]);
  end

  // ---------------------------------------------------------------------------
  // Pipeline invariants
  // ---------------------------------------------------------------------------
  a_no_set_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !accept_busy);

  a_hit_has_no_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) client_hit |-> !cam_hit);

  a_fill_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !fill_cached);

  a_waiter_room :
  assert property (@(posedge clk) disable iff (!rst_n) wait_alloc |-> wait_free_count != '0);

  // ---------------------------------------------------------------------------
  // Registered status
  // ---------------------------------------------------------------------------
  a_busy_covers_work :
  assert property (@(posedge clk) disable iff (!rst_n) work_pending |-> stat_busy);

  a_busy_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    !work_pending && !$past(work_pending) |-> !stat_busy);

  a_flush_busy_covers_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy |-> stat_flush_busy);

  a_flush_busy_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    !walk_busy && !$past(walk_busy) |-> !stat_flush_busy);

  // Cover points
  c_rec_hit :
  cover property (@(posedge clk) disable iff (!rst_n) client_hit);

  c_rec_merge :
  cover property (@(posedge clk) disable iff (!rst_n) cam_hit);

  c_rec_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fill_done);

endmodule

bind eu_rec eu_rec_chk #(
    .WAITERS(WAITERS)
) u_eu_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(u_accept.in_ready),
    .lookup_in(u_accept.in_lookup),
    .flush_in(u_accept.in_flush),
    .rsp_valid(rsp_valid),
    .rsp_op(rsp_op),
    .accept(accept),
    .accept_busy((p1_valid && p1.set == accept_op.set) || (p2_valid && p2.set == accept_op.set)),
    .client_hit(p3_valid && p3_look.hit),
    .cam_hit(u_update.cam_hit),
    .fill_done(fill_done),
    .fill_cached    (fill_done && ((p3_look.tags[0].valid && p3_look.tags[0].row == p3.row)
                                   || (p3_look.tags[1].valid && p3_look.tags[1].row == p3.row)
                                   || (p3_look.tags[2].valid && p3_look.tags[2].row == p3.row)
                                   || (p3_look.tags[3].valid && p3_look.tags[3].row == p3.row))),
    .wait_alloc(wait_alloc),
    .wait_free_count(wait_free_count),
    .work_pending(work_pending),
    .walk_busy(walk_busy),
    .stat_busy(stat.busy),
    .stat_flush_busy(stat.flush_busy)
);
