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

  localparam int WORD_W = STAT_PAGE_LSB - 2;
  localparam int PAGE_TAG_W = APB_ADDR_W - STAT_PAGE_LSB;
  localparam logic [PAGE_TAG_W-1:0] PAGE_TAG = STAT_COUNT_OFFSET[APB_ADDR_W-1:STAT_PAGE_LSB];
  localparam logic [WORD_W-1:0] FIRST_WORD = STAT_COUNT_OFFSET[STAT_PAGE_LSB-1:2];
  localparam logic [WORD_W-1:0] LAST_WORD = FIRST_WORD + WORD_W'(NUM_COUNTS - 1);

  logic [NUM_COUNTS-1:0][COUNT_W-1:0] count;
  logic                               ctrl_sel;
  logic                               count_sel;
  logic                               clear;
  logic [    WORD_W-1:0]              word;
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
  // A range compare within the 256-byte page finds the counters, because one
  // compare per counter put the PSLVERR decode on the worst path.
  assign word = bus.offset[STAT_PAGE_LSB-1:2];
  assign count_sel = (bus.offset[APB_ADDR_W-1:STAT_PAGE_LSB] == PAGE_TAG) && (word >= FIRST_WORD) &&
      (word <= LAST_WORD);
  assign hit = ctrl_sel || count_sel;

  // The words are exclusive, so the counters are ORed instead of chained
  always_comb begin
    value = '0;
    for (int n = 0; n < NUM_COUNTS; n++) begin
      value |= {COUNT_W{count_sel && (word == FIRST_WORD + WORD_W'(n))}} & count[n];
    end
  end

  assign rdata = value;

endmodule
