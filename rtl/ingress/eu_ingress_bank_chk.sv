// =============================================================================
// eu_ingress_bank_chk.sv : bank write queue bounds
// =============================================================================

module eu_ingress_bank_chk #(
    parameter int QUEUE = 2,
    parameter int CNT_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < QUEUE || pop);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= QUEUE);

  // Cover points
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == QUEUE);

endmodule

bind eu_ingress_bank eu_ingress_bank_chk #(
    .QUEUE(QUEUE),
    .CNT_W(CNT_W)
) u_eu_ingress_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
