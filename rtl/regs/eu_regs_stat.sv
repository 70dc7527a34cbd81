// =============================================================================
// eu_regs_stat.sv : statistics counters and their clear control
// =============================================================================

module eu_regs_stat
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  eu_regs_bus_t                  bus,
    output logic                          hit,
    output logic         [APB_DATA_W-1:0] rdata,
    input  logic         [NUM_COUNTS-1:0] events
);

  logic [NUM_COUNTS-1:0][COUNT_W-1:0] count;
  logic                               ctrl_sel;
  logic                               clear;
  logic [APB_DATA_W-1:0]              value;

  assign ctrl_sel = (bus.offset == STAT_CTRL_OFFSET);
  assign clear    = bus.wr && ctrl_sel && bus.wstrb[0] && bus.wdata[0];

  // Counters
  for (genvar n = 0; n < NUM_COUNTS; n++) begin : g_count
    eu_regs_counter u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .event_pulse(events[n]),
        .count      (count[n])
    );
  end

  // Read decode, the control word reads as zero
  always_comb begin
    hit   = ctrl_sel;
    value = '0;
    for (int n = 0; n < NUM_COUNTS; n++) begin
      if (bus.offset == STAT_COUNT_OFFSET + APB_ADDR_W'(unsigned'(4 * n))) begin
        hit   = 1'b1;
        value = count[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata <= '0;
    end else if (bus.rd) begin
      rdata <= value;
    end
  end

endmodule
