// =============================================================================
// eu_syn_contrib_chk.sv : eu_syn_contrib input rules
// =============================================================================

module eu_syn_contrib_chk (
    input logic                          clk,
    input logic                          valid_in,
    input logic [eu_pkg::BEAT_IDX_W-1:0] beat
);

  a_beat_range :
  assert property (@(posedge clk) valid_in |-> int'(beat) < eu_pkg::CW_BEATS);

endmodule

bind eu_syn_contrib eu_syn_contrib_chk u_eu_syn_contrib_chk (
    .clk     (clk),
    .valid_in(valid_in),
    .beat    (beat)
);
