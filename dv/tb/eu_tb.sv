// =============================================================================
// eu_tb.sv : top-level testbench of the large or small build
// =============================================================================

module eu_tb;
  import eu_pkg::*;
  import eu_env_pkg::*;
  import eu_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and port bundles
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1.25ns clk = ~clk;

  eu_tb_clk_if clock (.clk(clk));
  eu_tb_apb_if apb (.clk(clk));
  eu_tb_req_if req (.clk(clk));
  eu_tb_chan_if chan (.clk(clk));
  eu_tb_host_if host (.clk(clk));
  eu_tb_axi_if axi (.clk(clk));
  eu_tb_enc_if enc (.clk(clk));

  always @(posedge clk) clock.cycle <= clock.cycle + 1;

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
`ifdef EU_SMALL
  `define EU_TB_TOP eu_top_small
`else
  `define EU_TB_TOP eu_top_large
`endif
  `EU_TB_TOP dut (
      .clk             (clk),
      .rst_n           (clock.rst_n),
      .paddr           (apb.paddr),
      .psel            (apb.psel),
      .penable         (apb.penable),
      .pwrite          (apb.pwrite),
      .pwdata          (apb.pwdata),
      .pstrb           (apb.pstrb),
      .pprot           (apb.pprot),
      .prdata          (apb.prdata),
      .pready          (apb.pready),
      .pslverr         (apb.pslverr),
      .irq             (clock.irq),
      .req_valid       (req.valid),
      .req_ready       (req.ready),
      .req_tag         (req.tag),
      .req_die         (req.die),
      .req_block       (req.block),
      .req_page        (req.page),
      .req_cw          (req.cw),
      .req_ptype       (req.ptype),
      .req_stripe_en   (req.stripe_en),
      .req_stripe_group(req.stripe_group),
      .req_deadline    (req.deadline),
      .desc_valid      (chan.desc_valid),
      .desc_ready      (chan.desc_ready),
      .desc_job        (chan.desc_job),
      .desc_die        (chan.desc_die),
      .desc_block      (chan.desc_block),
      .desc_page       (chan.desc_page),
      .desc_cw         (chan.desc_cw),
      .desc_offset     (chan.desc_offset),
      .desc_sensings   (chan.desc_sensings),
      .desc_soft_delta (chan.desc_soft_delta),
      .desc_pool       (chan.desc_pool),
      .desc_patrol     (chan.desc_patrol),
      .die_credit_valid(chan.die_credit_valid),
      .die_credit_die  (chan.die_credit_die),
      .slot_credit     (chan.slot_credit),
      .rd_tvalid       (chan.rd_tvalid),
      .rd_tready       (chan.rd_tready),
      .rd_tdata        (chan.rd_tdata),
      .rd_tuser_job    (chan.rd_tuser_job),
      .rd_tuser_plane  (chan.rd_tuser_plane),
      .rd_tuser_error  (chan.rd_tuser_error),
      .rd_tlast        (chan.rd_tlast),
      .host_tvalid     (host.tvalid),
      .host_tready     (host.tready),
      .host_tdata      (host.tdata),
      .host_tid        (host.tid),
      .host_tuser      (host.tuser),
      .host_tlast      (host.tlast),
      .m_axi_awid      (axi.awid),
      .m_axi_awaddr    (axi.awaddr),
      .m_axi_awlen     (axi.awlen),
      .m_axi_awsize    (axi.awsize),
      .m_axi_awburst   (axi.awburst),
      .m_axi_awvalid   (axi.awvalid),
      .m_axi_awready   (axi.awready),
      .m_axi_wdata     (axi.wdata),
      .m_axi_wstrb     (axi.wstrb),
      .m_axi_wlast     (axi.wlast),
      .m_axi_wvalid    (axi.wvalid),
      .m_axi_wready    (axi.wready),
      .m_axi_bid       (axi.bid),
      .m_axi_bresp     (axi.bresp),
      .m_axi_bvalid    (axi.bvalid),
      .m_axi_bready    (axi.bready),
      .m_axi_arid      (axi.arid),
      .m_axi_araddr    (axi.araddr),
      .m_axi_arlen     (axi.arlen),
      .m_axi_arsize    (axi.arsize),
      .m_axi_arburst   (axi.arburst),
      .m_axi_arvalid   (axi.arvalid),
      .m_axi_arready   (axi.arready),
      .m_axi_rid       (axi.rid),
      .m_axi_rdata     (axi.rdata),
      .m_axi_rresp     (axi.rresp),
      .m_axi_rlast     (axi.rlast),
      .m_axi_rvalid    (axi.rvalid),
      .m_axi_rready    (axi.rready),
      .enc_in_tvalid   (enc.in_tvalid),
      .enc_in_tready   (enc.in_tready),
      .enc_in_tdata    (enc.in_tdata),
      .enc_in_tid      (enc.in_tid),
      .enc_in_tlast    (enc.in_tlast),
      .enc_out_tvalid  (enc.out_tvalid),
      .enc_out_tready  (enc.out_tready),
      .enc_out_tdata   (enc.out_tdata),
      .enc_out_tid     (enc.out_tid),
      .enc_out_tuser   (enc.out_tuser),
      .enc_out_tlast   (enc.out_tlast)
  );

  eu_tb_plane_chk plane_chk (
      .clk           (clk),
      .rst_n         (clock.rst_n),
      .desc_valid    (chan.desc_valid),
      .desc_ready    (chan.desc_ready),
      .desc_job      (chan.desc_job),
      .desc_sensings (chan.desc_sensings),
      .rd_tvalid     (chan.rd_tvalid),
      .rd_tready     (chan.rd_tready),
      .rd_tuser_job  (chan.rd_tuser_job),
      .rd_tuser_plane(chan.rd_tuser_plane),
      .rd_tlast      (chan.rd_tlast)
  );

  // ---------------------------------------------------------------------------
  // Test selection and cycle watchdog
  // ---------------------------------------------------------------------------
  longint watchdog = 100_000;

  always @(posedge clk) begin
    if (clock.cycle > watchdog) begin
      $display("watchdog: test still running after %0d cycles", watchdog);
      eu_check::fail("cycle watchdog");
      eu_check::summary();
      $fatal(1, "cycle watchdog expired");
    end
  end

  initial begin
    string  name;
    int     seed;
    eu_env  env;
    eu_test test;

    clock.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef EU_SMALL
    env = new(1'b1, clock, apb, req, chan, host, axi, enc);
`else
    env = new(1'b0, clock, apb, req, chan, host, axi, enc);
`endif
    test = make_test(name, env);
    if (test == null) begin
      eu_check::fail($sformatf("no test named %s", name));
      eu_check::summary();
      $fatal(1, "unknown test %s", name);
    end
    watchdog = test.watchdog;
    $display("seed %0d", seed);
    test.run();
    eu_check::summary();
    if (eu_check::failed > 0 || eu_check::passed == 0) $fatal(1, "test %s failed", name);
    $finish;
  end
endmodule
