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

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  logic                    req_valid;
  logic                    req_ready;
  logic [       TAG_W-1:0] req_tag;
  logic [       DIE_W-1:0] req_die;
  logic [     BLOCK_W-1:0] req_block;
  logic [      PAGE_W-1:0] req_page;
  logic [       CWI_W-1:0] req_cw;
  logic [     PTYPE_W-1:0] req_ptype;
  logic                    req_stripe_en;
  logic [     GROUP_W-1:0] req_stripe_group;
  logic [  DEADLINE_W-1:0] req_deadline;

  logic                    desc_valid;
  logic                    desc_ready;
  logic [       JOB_W-1:0] desc_job;
  logic [       DIE_W-1:0] desc_die;
  logic [     BLOCK_W-1:0] desc_block;
  logic [      PAGE_W-1:0] desc_page;
  logic [       CWI_W-1:0] desc_cw;
  logic [    OFFSET_W-1:0] desc_offset;
  logic                    desc_sensings;
  logic [    OFFSET_W-1:0] desc_soft_delta;
  logic [             1:0] desc_pool;
  logic                    desc_patrol;
  logic                    die_credit_valid;
  logic [       DIE_W-1:0] die_credit_die;
  logic [   NUM_POOLS-1:0] slot_credit;

  logic                    rd_tvalid;
  logic                    rd_tready;
  logic [      BEAT_W-1:0] rd_tdata;
  logic [       JOB_W-1:0] rd_tuser_job;
  logic [             1:0] rd_tuser_plane;
  logic                    rd_tuser_error;
  logic                    rd_tlast;

  logic                    host_tvalid;
  logic                    host_tready;
  logic [      BEAT_W-1:0] host_tdata;
  logic [       TAG_W-1:0] host_tid;
  logic [    STATUS_W-1:0] host_tuser;
  logic                    host_tlast;

  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [    AXI_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [    AXI_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [    AXI_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;

  logic                    enc_in_tvalid;
  logic                    enc_in_tready;
  logic [      BEAT_W-1:0] enc_in_tdata;
  logic [      WTAG_W-1:0] enc_in_tid;
  logic                    enc_in_tlast;
  logic                    enc_out_tvalid;
  logic                    enc_out_tready;
  logic [      BEAT_W-1:0] enc_out_tdata;
  logic [      WTAG_W-1:0] enc_out_tid;
  logic                    enc_out_tuser;
  logic                    enc_out_tlast;

  integer                  cycle;
  integer                  passed;
  integer                  failed;
  integer                  credits         [NUM_POOLS];
  bit                      watch;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
`ifdef EU_SMALL
  eu_top_small u_top (
`else
  eu_top_large u_top (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_tag         (req_tag),
      .req_die         (req_die),
      .req_block       (req_block),
      .req_page        (req_page),
      .req_cw          (req_cw),
      .req_ptype       (req_ptype),
      .req_stripe_en   (req_stripe_en),
      .req_stripe_group(req_stripe_group),
      .req_deadline    (req_deadline),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_job        (desc_job),
      .desc_die        (desc_die),
      .desc_block      (desc_block),
      .desc_page       (desc_page),
      .desc_cw         (desc_cw),
      .desc_offset     (desc_offset),
      .desc_sensings   (desc_sensings),
      .desc_soft_delta (desc_soft_delta),
      .desc_pool       (desc_pool),
      .desc_patrol     (desc_patrol),
      .die_credit_valid(die_credit_valid),
      .die_credit_die  (die_credit_die),
      .slot_credit     (slot_credit),
      .rd_tvalid       (rd_tvalid),
      .rd_tready       (rd_tready),
      .rd_tdata        (rd_tdata),
      .rd_tuser_job    (rd_tuser_job),
      .rd_tuser_plane  (rd_tuser_plane),
      .rd_tuser_error  (rd_tuser_error),
      .rd_tlast        (rd_tlast),
      .host_tvalid     (host_tvalid),
      .host_tready     (host_tready),
      .host_tdata      (host_tdata),
      .host_tid        (host_tid),
      .host_tuser      (host_tuser),
      .host_tlast      (host_tlast),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .enc_in_tvalid   (enc_in_tvalid),
      .enc_in_tready   (enc_in_tready),
      .enc_in_tdata    (enc_in_tdata),
      .enc_in_tid      (enc_in_tid),
      .enc_in_tlast    (enc_in_tlast),
      .enc_out_tvalid  (enc_out_tvalid),
      .enc_out_tready  (enc_out_tready),
      .enc_out_tdata   (enc_out_tdata),
      .enc_out_tid     (enc_out_tid),
      .enc_out_tuser   (enc_out_tuser),
      .enc_out_tlast   (enc_out_tlast)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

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

  // Control outputs, one vector so that a single test finds any X or Z
  function automatic logic [19:0] control();
    return {
      pready,
      pslverr,
      irq,
      req_ready,
      desc_valid,
      slot_credit,
      rd_tready,
      host_tvalid,
      host_tlast,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_wlast,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      enc_in_tready,
      enc_out_tvalid,
      enc_out_tlast
    };
  endfunction

  task automatic show_control();
    $display("  pready %b pslverr %b irq %b req_ready %b desc_valid %b slot_credit %b", pready,
             pslverr, irq, req_ready, desc_valid, slot_credit);
    $display("  rd_tready %b host_tvalid %b host_tlast %b enc_in_tready %b enc_out_tvalid %b",
             rd_tready, host_tvalid, host_tlast, enc_in_tready, enc_out_tvalid);
    $display("  enc_out_tlast %b awvalid %b wvalid %b wlast %b bready %b arvalid %b rready %b",
             enc_out_tlast, m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready,
             m_axi_arvalid, m_axi_rready);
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
  // Idle neighbours
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    paddr            = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    req_valid        = 1'b0;
    req_tag          = '0;
    req_die          = '0;
    req_block        = '0;
    req_page         = '0;
    req_cw           = '0;
    req_ptype        = '0;
    req_stripe_en    = 1'b0;
    req_stripe_group = '0;
    req_deadline     = '0;
    desc_ready       = 1'b1;
    die_credit_valid = 1'b0;
    die_credit_die   = '0;
    rd_tvalid        = 1'b0;
    rd_tdata         = '0;
    rd_tuser_job     = '0;
    rd_tuser_plane   = '0;
    rd_tuser_error   = 1'b0;
    rd_tlast         = 1'b0;
    host_tready      = 1'b1;
    m_axi_awready    = 1'b1;
    m_axi_wready     = 1'b1;
    m_axi_bid        = '0;
    m_axi_bresp      = '0;
    m_axi_bvalid     = 1'b0;
    m_axi_arready    = 1'b1;
    m_axi_rid        = '0;
    m_axi_rdata      = '0;
    m_axi_rresp      = '0;
    m_axi_rlast      = 1'b0;
    m_axi_rvalid     = 1'b0;
    enc_in_tvalid    = 1'b0;
    enc_in_tdata     = '0;
    enc_in_tid       = '0;
    enc_in_tlast     = 1'b0;
    enc_out_tready   = 1'b1;
  endtask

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
    drive_idle();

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
