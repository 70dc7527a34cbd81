// =============================================================================
// tb_rec_fw.sv : firmware record commands against sequencer lookups
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_rec_fw #(
    parameter int ENTRIES = 512,
    parameter int MSHRS   = 16
);
  import eu_pkg::*;
  import eu_regs_pkg::*;

  localparam longint WATCHDOG = 64'd200_000;
  localparam int SETS = ENTRIES / 4;
  localparam int WRITES = 4;
  localparam int POLL_LIMIT = 2000;
  localparam int RSP_LIMIT = 2000;
  localparam int BLOCK = 7;
  localparam int READ_LATENCY = 6;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  eu_regs_bus_t                 bus;
  logic        [APB_DATA_W-1:0] regs_rdata;
  eu_rec_cfg_t                  rec_cfg;
  logic                         fw_done;
  // verilator lint_off UNUSEDSIGNAL
  logic                         regs_hit;
  eu_rec_evt_t                  evt;
  eu_rec_stat_t                 stat;
  // verilator lint_on UNUSEDSIGNAL

  eu_rec_if regs_rec ();
  eu_rec_if patrol_rec ();
  eu_rec_if fw_rec ();
  eu_rec_if seq_rec ();

  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awvalid;
  logic                    awready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic [    AXI_ID_W-1:0] bid;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    bready;
  logic [    AXI_ID_W-1:0] arid;
  logic [  AXI_ADDR_W-1:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    arvalid;
  logic                    arready;
  logic [    AXI_ID_W-1:0] rid;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;

  // ---------------------------------------------------------------------------
  // Register block, arbiter and cache
  // ---------------------------------------------------------------------------
  eu_regs_rec u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .bus           (bus),
      .hit           (regs_hit),
      .rdata         (regs_rdata),
      .rec_cfg       (rec_cfg),
      .error_valid   (evt.record_error),
      .error_write_in(evt.error_write),
      .error_die_in  (evt.error_die),
      .error_block_in(evt.error_block),
      .done          (fw_done),
      .fw_rec        (regs_rec)
  );

  eu_rec_arb u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (regs_rec),
      .second(patrol_rec),
      .server(fw_rec)
  );

  eu_rec #(
      .ENTRIES(ENTRIES),
      .MSHRS  (MSHRS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (rec_cfg),
      .seq_port     (seq_rec),
      .fw_port      (fw_rec),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .evt          (evt),
      .stat         (stat)
  );

  assign patrol_rec.req_valid  = 1'b0;
  assign patrol_rec.req_op     = REC_SET_PATROL;
  assign patrol_rec.req_id     = '0;
  assign patrol_rec.req_die    = '0;
  assign patrol_rec.req_block  = '0;
  assign patrol_rec.req_record = '0;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  longint     cycle;
  int         passed;
  int         failed;
  longint     sweep_end;
  longint     reset_cycle;
  longint     fw_taken;
  longint     done_pulses;
  eu_record_t seq_answers [$];

  `EU_UNIT_CLOCK(clk)
  `EU_UNIT_WATCHDOG(clk, cycle, WATCHDOG, passed, failed, "tb_rec_fw: watchdog")

  function automatic void check(bit ok, string message);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endfunction

  // Handshakes at the firmware port of the cache and the end of the sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      fw_taken    <= 0;
      done_pulses <= 0;
      sweep_end   <= -1;
    end else begin
      if (fw_rec.req_valid && fw_rec.req_ready) fw_taken <= fw_taken + 1;
      if (fw_done) done_pulses <= done_pulses + 1;
      if (!dut.init_busy && sweep_end < 0) sweep_end <= cycle;
      if (seq_rec.rsp_valid) seq_answers.push_back(seq_rec.rsp_record);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory, all zero at the start
  // ---------------------------------------------------------------------------
  logic   [AXI_DATA_W-1:0] mem       [longint];
  longint                  r_due     [$];
  logic   [  AXI_ID_W-1:0] r_id      [$];
  longint                  r_word    [$];
  longint                  aw_word   [$];
  logic   [  AXI_ID_W-1:0] aw_id     [$];
  logic   [  AXI_ID_W-1:0] b_id      [$];

  function automatic logic [AXI_DATA_W-1:0] mem_word(longint word);
    return mem.exists(word) ? mem[word] : '0;
  endfunction

  assign arready = 1'b1;
  assign awready = 1'b1;
  assign wready  = aw_word.size() != 0;
  assign rresp   = 2'b00;
  assign rlast   = 1'b1;
  assign bresp   = 2'b00;

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      r_due.delete();
      r_id.delete();
      r_word.delete();
      aw_word.delete();
      aw_id.delete();
      b_id.delete();
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        void'(r_due.pop_front());
        void'(r_id.pop_front());
        void'(r_word.pop_front());
      end
      if (bvalid && bready) void'(b_id.pop_front());
      if (arvalid) begin
        r_due.push_back(cycle + longint'(READ_LATENCY));
        r_id.push_back(arid);
        r_word.push_back(longint'(araddr) >> 4);
      end
      if (wvalid && wready) begin
        automatic longint                  word = aw_word.pop_front();
        automatic logic   [AXI_DATA_W-1:0] value = mem_word(word);
        for (int lane = 0; lane < AXI_DATA_W / 8; lane++) begin
          if (wstrb[lane]) value[8*lane+:8] = wdata[8*lane+:8];
        end
        mem[word] = value;
        b_id.push_back(aw_id.pop_front());
      end
      if (awvalid) begin
        aw_word.push_back(longint'(awaddr) >> 4);
        aw_id.push_back(awid);
      end
      rvalid <= (r_due.size() != 0) && (r_due[0] <= cycle + 1);
      rid    <= (r_id.size() != 0) ? r_id[0] : '0;
      rdata  <= (r_word.size() != 0) ? mem_word(r_word[0]) : '0;
      bvalid <= b_id.size() != 0;
      bid    <= (b_id.size() != 0) ? b_id[0] : '0;
    end
  end
  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Register and port drivers, on the falling edge
  // ---------------------------------------------------------------------------
  task automatic bus_write(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] value);
    @(negedge clk);
    bus.wr     = 1'b1;
    bus.offset = offset;
    bus.wdata  = value;
    bus.wstrb  = 4'hF;
    @(negedge clk);
    bus.wr = 1'b0;
  endtask

  task automatic bus_read(input logic [APB_ADDR_W-1:0] offset, output logic [31:0] value);
    bus.wr     = 1'b0;
    bus.offset = offset;
    #1;
    value = regs_rdata;
    @(negedge clk);
  endtask

  // Command, then REC_STATUS polled every cycle until BUSY reads clear
  task automatic command(input int op, input int die, input int block, output longint done_cycle);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] status;
    // verilator lint_on UNUSEDSIGNAL
    int          polls;
    bus_write(REC_CMD_OFFSET, {block[15:0], 2'd0, die[5:0], 6'd0, op[1:0]});
    polls = 0;
    do begin
      bus_read(REC_STATUS_OFFSET, status);
      polls++;
    end while (status[0] && polls < POLL_LIMIT);
    check(!status[0], $sformatf("command %0d on die %0d block %0d ended", op, die, block));
    done_cycle = cycle;
  endtask

  task automatic lookup(input int die, input int block, output eu_record_t record);
    bit ready_now;
    int waited;
    int answers = seq_answers.size();
    @(negedge clk);
    seq_rec.req_valid = 1'b1;
    seq_rec.req_op    = REC_LOOKUP;
    seq_rec.req_id    = JOB_W'(3);
    seq_rec.req_die   = DIE_W'(die);
    seq_rec.req_block = BLOCK_W'(block);
    do begin
      ready_now = seq_rec.req_ready;
      @(negedge clk);
    end while (!ready_now);
    seq_rec.req_valid = 1'b0;
    waited = 0;
    while (seq_answers.size() == answers && waited < RSP_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(seq_answers.size() > answers, $sformatf("lookup of die %0d block %0d answered", die,
                                                  block));
    record = (seq_answers.size() > answers) ? seq_answers[answers] : '0;
  endtask

  function automatic eu_record_t written(int index);
    eu_record_t record;
    record             = '0;
    record.best_retry  = RETRY_W'(index + 1);
    record.llr_field   = LLR_FIELD_W'(index + 2);
    record.error_pages = ERRCNT_W'(200 + 16 * index);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Writes right after reset, then lookups from the sequencer port
  // ---------------------------------------------------------------------------
  // Four writes, as the probe of the top-level testbench issued them, then a
  // lookup of the last block after a gap. Every lookup must return the record
  // of the write that ended before it, and a write must have reached the
  // firmware port of the cache when REC_STATUS.BUSY reads clear.
  task automatic writes_then_lookups(input string name, input int settle, input int gap);
    longint     done_cycle  [WRITES];
    longint     taken_at    [WRITES];
    eu_record_t record;
    logic [31:0] data;
    longint     unused_cycle;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    repeat (settle) @(negedge clk);

    for (int i = 0; i < WRITES; i++) begin
      bus_write(REC_WDATA_OFFSET, written(i));
      command(1, i, BLOCK, done_cycle[i]);
      taken_at[i] = fw_taken;
      check(fw_taken >= longint'(i) + 1, $sformatf(
            "%s: write %0d ended at cycle %0d with %0d writes taken by the cache", name, i,
            done_cycle[i], fw_taken));
    end
    repeat (gap) @(negedge clk);

    lookup(WRITES - 1, BLOCK, record);
    check(record == written(WRITES - 1), $sformatf(
          "%s: lookup of die %0d at cycle %0d returned %h, written %h", name, WRITES - 1, cycle,
          record, written(WRITES - 1)));
    for (int i = 0; i < WRITES - 1; i++) begin
      lookup(i, BLOCK, record);
      check(record == written(i), $sformatf("%s: lookup of die %0d returned %h, written %h", name,
                                            i, record, written(i)));
    end

    command(0, WRITES - 1, BLOCK, unused_cycle);
    check(done_pulses == longint'(WRITES) + 1, $sformatf(
          "%s: %0d FW_DONE events for %0d commands", name, done_pulses, WRITES + 1));
    bus_read(REC_RDATA_OFFSET, data);
    check(eu_record_t'(data) == written(WRITES - 1), $sformatf(
          "%s: firmware read-back returned %h, written %h", name, data, written(WRITES - 1)));

    $display("%s: writes ended at cycles %0d %0d %0d %0d after reset, %0d %0d %0d %0d taken by the cache, sweep ended at %0d",
             name, done_cycle[0] - reset_cycle, done_cycle[1] - reset_cycle,
             done_cycle[2] - reset_cycle, done_cycle[3] - reset_cycle, taken_at[0], taken_at[1],
             taken_at[2], taken_at[3], sweep_end - reset_cycle);
  endtask

  initial begin
    bus                = '0;
    rst_n              = 1'b0;
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    seq_rec.req_valid  = 1'b0;
    seq_rec.req_op     = REC_LOOKUP;
    seq_rec.req_id     = '0;
    seq_rec.req_die    = '0;
    seq_rec.req_block  = '0;
    seq_rec.req_record = '0;
    reset_cycle        = 0;

    writes_then_lookups("in sweep, gap 0", 1, 0);
    writes_then_lookups("in sweep, gap 50", 1, 50);
    writes_then_lookups("after sweep, gap 0", SETS + 8, 0);

    $display("tb_rec_fw ENTRIES=%0d MSHRS=%0d, %0d cycles", ENTRIES, MSHRS, cycle);
    `EU_UNIT_SUMMARY("tb_rec_fw", passed, failed)
  end

endmodule
