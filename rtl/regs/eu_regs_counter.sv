// =============================================================================
// eu_regs_counter.sv : saturating event counter
// =============================================================================

module eu_regs_counter
  import eu_regs_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               event_pulse,
    output logic [COUNT_W-1:0] count
);

  logic full;

  assign full = &count;

  // Clear wins over an event in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (event_pulse && !full) begin
      count <= count + 1'b1;
    end
  end

endmodule
