// =============================================================================
// tb_gate_top.sv : build top netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

`ifndef EU_GATE_CYCLES
`define EU_GATE_CYCLES 120
`endif

module tb_gate_top;
  import eu_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = `EU_GATE_CYCLES;
  localparam int STATUS_W = $bits(eu_status_t);

  // Register offsets and values of the register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD_JOBS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY_COUNT = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOBS = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED = 16'h0050;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4555_4C44;
  localparam logic [APB_DATA_W-1:0] IRQ_ALL = 32'h0000_0FFF;

`ifdef EU_SMALL
  localparam logic [APB_DATA_W-1:0] BUILD_JOBS_VALUE = {16'd32, 16'd64};
  localparam int NORMAL_SLOTS = 10;
  localparam int SOFT_SLOTS = 2;
  localparam int REBUILD_SLOTS = 4;
`else
  localparam logic [APB_DATA_W-1:0] BUILD_JOBS_VALUE = {16'd64, 16'd256};
  localparam int NORMAL_SLOTS = 48;
  localparam int SOFT_SLOTS = 8;
  localparam int REBUILD_SLOTS = 8;
`endif

  `include "eu_gate_ports.svh"

  integer                  cycle;
  integer                  passed;
  integer                  failed;
  integer                  credits         [NUM_POOLS];
  bit                      watch;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
`ifdef EU_SMALL
  eu_top_small u_top (.*);
`else
  eu_top_large u_top (.*);
`endif

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  initial forever #1.25 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Sampled at the falling edge, when the outputs of the last rising edge have settled.
  // Icarus 13 gives $isunknown of a concatenation as 1 even when every bit is
  // known, so an unknown bit is found by reduction instead.
  always @(negedge clk) begin
    if (watch) begin
      if ((^control()) === 1'bx) begin
        check(1'b0, "control output unknown");
        show_control();
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
      passed = passed + 1;
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (slot_credit[p]) credits[p] = credits[p] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB, driven at the falling edge
  // ---------------------------------------------------------------------------
  // The response comes from flops loaded at the end of the setup phase, so it
  // is sampled at the falling edge inside the access phase.
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, input logic [APB_DATA_W-1:0] expected,
                     input logic expect_error);
    logic [APB_DATA_W-1:0] rdata;
    logic                  ready;
    logic                  error;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hf : 4'h0;
    @(negedge clk);
    ready   = pready;
    error   = pslverr;
    rdata   = prdata;
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    check(ready === 1'b1, $sformatf("PREADY %b in the access phase of %h", ready, addr));
    check(error === expect_error, $sformatf("PSLVERR %b at %h, expected %b", error, addr,
                                            expect_error));
    if (!write) begin
      check(rdata === expected, $sformatf("read %h returned %h, expected %h", addr, rdata,
                                          expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cycle  = 0;
    passed = 0;
    failed = 0;
    watch  = 1'b0;
    for (int p = 0; p < NUM_POOLS; p++) credits[p] = 0;
    drive_idle(1'b1);

    // Every flop starts unknown; reset is held with the inputs idle
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    watch = 1'b1;

    // A few register accesses with the streams idle
    apb(1'b0, ADDR_ID, '0, ID_VALUE, 1'b0);
    apb(1'b0, ADDR_BUILD_JOBS, '0, BUILD_JOBS_VALUE, 1'b0);
    apb(1'b1, ADDR_IRQ_ENABLE, IRQ_ALL, '0, 1'b0);
    apb(1'b0, ADDR_IRQ_ENABLE, '0, IRQ_ALL, 1'b0);
    apb(1'b1, ADDR_RETRY_COUNT, 32'd3, '0, 1'b0);
    apb(1'b0, ADDR_RETRY_COUNT, '0, 32'd3, 1'b0);
    apb(1'b0, ADDR_JOBS, '0, '0, 1'b0);
    apb(1'b1, ADDR_UNMAPPED, 32'hffff_ffff, '0, 1'b1);
    apb(1'b0, ADDR_UNMAPPED, '0, '0, 1'b1);
    while (cycle < RESET_CYCLES + RUN_CYCLES) @(negedge clk);

    // Wait 1 ns so that the watch of this edge is counted, because it runs
    // before or after this process depending on the simulator.
    #1;

    // Every slot credited once after reset, and no interrupt without an event
    check(credits[0] == NORMAL_SLOTS, $sformatf("%0d normal credits, expected %0d", credits[0],
                                                NORMAL_SLOTS));
    check(credits[1] == SOFT_SLOTS, $sformatf("%0d soft credits, expected %0d", credits[1],
                                              SOFT_SLOTS));
    check(credits[2] == REBUILD_SLOTS, $sformatf("%0d rebuild credits, expected %0d", credits[2],
                                                 REBUILD_SLOTS));
    check(irq === 1'b0, "irq low with every event enabled and none seen");
    $display("figures: %0d cycles after reset, every control output known", cycle - RESET_CYCLES);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
