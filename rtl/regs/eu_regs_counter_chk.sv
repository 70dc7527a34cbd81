// =============================================================================
// eu_regs_counter_chk.sv : statistics counter never wraps
// =============================================================================

module eu_regs_counter_chk
  import eu_regs_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               event_pulse,
    input logic [COUNT_W-1:0] count
);

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) &count && !clear |=> &count);

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count
  ) + COUNT_W'($past(
      event_pulse && !(&count)
  )));

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

endmodule

bind eu_regs_counter eu_regs_counter_chk u_eu_regs_counter_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .event_pulse(event_pulse),
    .count      (count)
);
