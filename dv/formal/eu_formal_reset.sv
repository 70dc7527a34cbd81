// =============================================================================
// eu_formal_reset.sv : reset of at least four cycles for a proof
// =============================================================================

module eu_formal_reset #(
    parameter int RESET_CYCLES = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  localparam int LOW_W = $clog2(RESET_CYCLES + 1);

  // The proof starts from these initial values, so it opens with a full
  // reset, and a later reset must last as long.
  logic [LOW_W-1:0] low_cycles = '0;
  logic             was_high = 1'b0;
  logic             begun = 1'b0;

  assign started = begun;

  always_ff @(posedge clk) begin
    begun    <= 1'b1;
    was_high <= rst_n;
    if (rst_n) begin
      low_cycles <= '0;
    end else if (int'(low_cycles) < RESET_CYCLES) begin
      low_cycles <= low_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !was_high) begin
      assume (int'(low_cycles) >= RESET_CYCLES);
    end
  end

endmodule
