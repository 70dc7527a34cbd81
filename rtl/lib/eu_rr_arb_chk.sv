// =============================================================================
// eu_rr_arb_chk.sv : eu_rr_arb grant and fairness invariants
// =============================================================================

module eu_rr_arb_chk #(
    parameter int N = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                              N-1:0] req,
    input logic                                       take,
    input logic [                              N-1:0] gnt,
    input logic [($clog2(N) > 0 ? $clog2(N) : 1)-1:0] gnt_idx,
    input logic                                       any
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [N-1:0][WAIT_W-1:0] waits;

  // Takes a requester waits through while others are served
  eu_pass_count #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_waits (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .take  (take),
      .gnt   (gnt),
      .passed(waits)
  );

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_any :
  assert property (@(posedge clk) disable iff (!rst_n) any == (req != '0) && any == (gnt != '0));

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) any |-> gnt[gnt_idx]);

  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> any);

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(waits[i]) < N);
  end

endmodule

bind eu_rr_arb eu_rr_arb_chk #(
    .N(N)
) u_eu_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .take   (take),
    .gnt    (gnt),
    .gnt_idx(gnt_idx),
    .any    (any)
);
