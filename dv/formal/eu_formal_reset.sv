// =============================================================================
// eu_formal_reset.sv : reset held in the first cycle of a proof
// =============================================================================

module eu_formal_reset (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  // The proof starts from the flop initial value, so reset can be asserted
  // in any later cycle as well.
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
