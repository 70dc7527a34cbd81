// =============================================================================
// eu_slice_pair_chk.sv : eu_slice_pair order count invariants
// =============================================================================

module eu_slice_pair_chk (
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      in_ready,
    input logic [1:0]      out_valid,
    input logic [1:0][1:0] held,
    input logic [1:0][1:0] behind
);

  // Only one head can be the later one
  a_one_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !(behind[0] != '0 && behind[1] != '0));

  for (genvar p = 0; p < 2; p++) begin : g_port
    a_behind_held :
    assert property (@(posedge clk) disable iff (!rst_n) behind[p] <= held[1-p]);

    a_behind_valid :
    assert property (@(posedge clk) disable iff (!rst_n) behind[p] != '0 |-> out_valid[p]);

    a_held_room :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready[p] == (held[p] != 2'd2));
  end

endmodule

bind eu_slice_pair eu_slice_pair_chk u_eu_slice_pair_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .held     (held),
    .behind   (behind)
);
