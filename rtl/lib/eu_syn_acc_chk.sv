// =============================================================================
// eu_syn_acc_chk.sv : eu_syn_acc input rules and done timing
// =============================================================================

module eu_syn_acc_chk #(
    parameter int LAT = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          valid,
    input logic                          last,
    input logic [eu_pkg::BEAT_IDX_W-1:0] beat,
    input logic                          done
);

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> int'(beat) < eu_pkg::CW_BEATS);

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) valid && last |-> ##LAT done);

endmodule

bind eu_syn_acc eu_syn_acc_chk #(
    .LAT(LAT)
) u_eu_syn_acc_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid),
    .last (last),
    .beat (beat),
    .done (done)
);
