// =============================================================================
// eu_regs_time.sv : microsecond counter with cycle prescaler
// =============================================================================

module eu_regs_time
  import eu_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [          15:0] tick_prescale,
    output logic [DEADLINE_W-1:0] time_us
);

  logic [15:0] cycle_count;
  logic [16:0] cycle_next;
  logic        tick;

  // A prescaler of 0 or 1 ticks every cycle
  assign cycle_next = {1'b0, cycle_count} + 17'd1;
  assign tick       = (cycle_next >= {1'b0, tick_prescale});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
      time_us     <= '0;
    end else if (tick) begin
      cycle_count <= '0;
      time_us     <= time_us + 1'b1;
    end else begin
      cycle_count <= cycle_next[15:0];
    end
  end

endmodule
