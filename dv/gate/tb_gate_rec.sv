// =============================================================================
// tb_gate_rec.sv : eu_rec netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_rec;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int DRAM_LATENCY = 6;
  localparam int RESPONSE_WAIT = 3_000;
  localparam int WATCHDOG = 12_000;
  localparam int MAX_OPEN = 8;

  `include "eu_gate_unit.svh"

  localparam logic [AXI_ADDR_W-1:0] TABLE_BASE = 40'h00_1000_0000;
  localparam int BLOCK_BITS = 12;
  localparam int LOOKUP_DIE = 5;
  localparam int LOOKUP_BLOCK = 16'h7123;
  localparam int FW_DIE = 9;
  localparam int FW_BLOCK = 16'h0042;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_rec_cfg_t                    cfg;

  // Record ports, index 0 for seq_port and 1 for fw_port
  logic        [             1:0] req_valid;
  logic        [             1:0] req_ready;
  rec_op_e                        req_op        [2];
  logic        [       JOB_W-1:0] req_id        [2];
  logic        [       DIE_W-1:0] req_die       [2];
  logic        [     BLOCK_W-1:0] req_block     [2];
  eu_record_t                     req_record    [2];
  logic        [             1:0] rsp_valid;
  logic        [       JOB_W-1:0] rsp_id        [2];
  rec_op_e                        rsp_op        [2];
  eu_record_t                     rsp_record    [2];
  logic        [             1:0] rsp_err;

  logic        [    AXI_ID_W-1:0] awid;
  logic        [  AXI_ADDR_W-1:0] awaddr;
  logic        [             7:0] awlen;
  logic        [             2:0] awsize;
  logic        [             1:0] awburst;
  logic                           awvalid;
  logic                           awready;
  logic        [  AXI_DATA_W-1:0] wdata;
  logic        [AXI_DATA_W/8-1:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           wready;
  logic        [    AXI_ID_W-1:0] bid;
  logic        [             1:0] bresp;
  logic                           bvalid;
  logic                           bready;
  logic        [    AXI_ID_W-1:0] arid;
  logic        [  AXI_ADDR_W-1:0] araddr;
  logic        [             7:0] arlen;
  logic        [             2:0] arsize;
  logic        [             1:0] arburst;
  logic                           arvalid;
  logic                           arready;
  logic        [    AXI_ID_W-1:0] rid;
  logic        [  AXI_DATA_W-1:0] rdata;
  logic        [             1:0] rresp;
  logic                           rlast;
  logic                           rvalid;
  logic                           rready;

  eu_rec_evt_t                    evt;
  eu_rec_stat_t                   stat;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_rec u_rec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .\seq_port.req_valid  (req_valid[0]),
      .\seq_port.req_ready  (req_ready[0]),
      .\seq_port.req_op     (req_op[0]),
      .\seq_port.req_id     (req_id[0]),
      .\seq_port.req_die    (req_die[0]),
      .\seq_port.req_block  (req_block[0]),
      .\seq_port.req_record (req_record[0]),
      .\seq_port.rsp_valid  (rsp_valid[0]),
      .\seq_port.rsp_id     (rsp_id[0]),
      .\seq_port.rsp_op     (rsp_op[0]),
      .\seq_port.rsp_record (rsp_record[0]),
      .\seq_port.rsp_err    (rsp_err[0]),
      .\fw_port.req_valid   (req_valid[1]),
      .\fw_port.req_ready   (req_ready[1]),
      .\fw_port.req_op      (req_op[1]),
      .\fw_port.req_id      (req_id[1]),
      .\fw_port.req_die     (req_die[1]),
      .\fw_port.req_block   (req_block[1]),
      .\fw_port.req_record  (req_record[1]),
      .\fw_port.rsp_valid   (rsp_valid[1]),
      .\fw_port.rsp_id      (rsp_id[1]),
      .\fw_port.rsp_op      (rsp_op[1]),
      .\fw_port.rsp_record  (rsp_record[1]),
      .\fw_port.rsp_err     (rsp_err[1]),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_bid            (bid),
      .m_axi_bresp          (bresp),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .m_axi_arid           (arid),
      .m_axi_araddr         (araddr),
      .m_axi_arlen          (arlen),
      .m_axi_arsize         (arsize),
      .m_axi_arburst        (arburst),
      .m_axi_arvalid        (arvalid),
      .m_axi_arready        (arready),
      .m_axi_rid            (rid),
      .m_axi_rdata          (rdata),
      .m_axi_rresp          (rresp),
      .m_axi_rlast          (rlast),
      .m_axi_rvalid         (rvalid),
      .m_axi_rready         (rready),
      .evt                  (evt),
      .stat                 (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control output, and the payload of each channel while it is valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(req_ready) && !$isunknown(rsp_valid), $sformatf(
          "%s: req readies %b, rsp valids %b", phase, req_ready, rsp_valid));
    check_x(!$isunknown(awvalid) && !$isunknown(wvalid) && !$isunknown(bready) && !$isunknown(
          arvalid) && !$isunknown(rready), $sformatf(
          "%s: awvalid %b wvalid %b bready %b arvalid %b rready %b",
          phase,
          awvalid,
          wvalid,
          bready,
          arvalid,
          rready
          ));
    // Members one by one, because Icarus misjudges a concatenation of them
    check_x(!$isunknown(evt.hit) && !$isunknown(evt.miss) && !$isunknown(evt.writeback
          ) && !$isunknown(evt.record_error) && !$isunknown(evt.error_write), $sformatf("%s: event pulses hit %b miss %b writeback %b record_error %b error_write %b",
                    phase, evt.hit, evt.miss, evt.writeback, evt.record_error, evt.error_write));
    check_x(!$isunknown(stat), $sformatf("%s: stat %b", phase, stat));
    if ((evt.record_error === 1'b1) || (evt.error_write === 1'b1)) begin
      check_x(!$isunknown(evt.error_die) && !$isunknown(evt.error_block), {
            phase, ": record error fields unknown"});
    end
    for (int p = 0; p < 2; p++) begin
      if (rsp_valid[p] === 1'b1) begin
        check_x(!$isunknown(rsp_id[p]) && !$isunknown(rsp_op[p]) && !$isunknown(rsp_record[p]
              ) && !$isunknown(rsp_err[p]), $sformatf("%s: response fields of port %0d", phase, p));
      end
    end
    if (arvalid === 1'b1) begin
      check_x(!$isunknown(arid) && !$isunknown(araddr) && !$isunknown(arlen), {
            phase, ": read address fields unknown"});
    end
    if (awvalid === 1'b1) begin
      check_x(!$isunknown(awid) && !$isunknown(awaddr) && !$isunknown(awlen), {
            phase, ": write address fields unknown"});
    end
    if (wvalid === 1'b1) begin
      check_x(!$isunknown(wlast) && !$isunknown(wstrb), {phase, ": write data flags unknown"});
    end
  endtask

  // Record of the DRAM table at a 4-byte aligned address
  function automatic logic [31:0] dram_record(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] word;
    word = addr[31:0] * 32'd2654435761;
    return word ^ (word >> 11);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_addr(input int die, input int block);
    return TABLE_BASE + AXI_ADDR_W'(((die << BLOCK_BITS) | (block % (1 << BLOCK_BITS))) * 4);
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model
  // ---------------------------------------------------------------------------
  // Takes every read address and answers it DRAM_LATENCY cycles later with
  // one 16-byte beat. A write is answered once its last data beat is taken.
  // The model drives at the falling edge, so a take seen there happens at the
  // next rising edge. The R and B readies are sampled a little after the
  // model's own valids change, because they may follow them.
  int                      dram_reads;
  int                      dram_writes;
  int                      open_count;
  int                      due         [MAX_OPEN];
  logic [  AXI_ID_W-1:0]   open_id     [MAX_OPEN];
  logic [AXI_ADDR_W-1:0]   open_addr   [MAX_OPEN];
  logic [AXI_ADDR_W-1:0]   read_addr_seen;
  int                      writes_due;
  logic [  AXI_ID_W-1:0]   write_id;
  bit                      r_taken;
  bit                      b_taken;

  always @(negedge clk) begin
    if (watch) begin
      if (r_taken) begin
        for (int i = 1; i < MAX_OPEN; i++) begin
          due[i-1]       = due[i];
          open_id[i-1]   = open_id[i];
          open_addr[i-1] = open_addr[i];
        end
        open_count = open_count - 1;
      end
      if (b_taken) begin
        writes_due = writes_due - 1;
      end
      if ((arvalid === 1'b1) && (arready === 1'b1)) begin
        check(arlen === 8'd0, $sformatf("read burst of %0d beats", arlen + 1));
        check(open_count < MAX_OPEN, "more reads open than the model holds");
        if (open_count < MAX_OPEN) begin
          due[open_count]       = cycle + DRAM_LATENCY;
          open_id[open_count]   = arid;
          open_addr[open_count] = araddr;
          open_count            = open_count + 1;
        end
        read_addr_seen = araddr;
        dram_reads     = dram_reads + 1;
      end
      if ((awvalid === 1'b1) && (awready === 1'b1)) begin
        write_id = awid;
      end
      if ((wvalid === 1'b1) && (wready === 1'b1) && (wlast === 1'b1)) begin
        writes_due  = writes_due + 1;
        dram_writes = dram_writes + 1;
      end

      rvalid = (open_count != 0) && (cycle >= due[0]);
      rid    = open_id[0];
      rresp  = 2'b00;
      rlast  = 1'b1;
      for (int b = 0; b < AXI_DATA_W / 32; b++) begin
        rdata[b*32+:32] = dram_record({open_addr[0][AXI_ADDR_W-1:4], 4'd0} + AXI_ADDR_W'(4 * b));
      end
      bvalid = (writes_due != 0);
      bid    = write_id;
      bresp  = 2'b00;
      #1;
      r_taken = (rvalid === 1'b1) && (rready === 1'b1);
      b_taken = (bvalid === 1'b1) && (bready === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Response watch
  // ---------------------------------------------------------------------------
  int               responses [2];
  logic [JOB_W-1:0] seen_id   [2];
  rec_op_e          seen_op   [2];
  eu_record_t       seen_rec  [2];
  logic             seen_err  [2];

  always @(negedge clk) begin
    if (watch) begin
      for (int p = 0; p < 2; p++) begin
        if (rsp_valid[p] === 1'b1) begin
          responses[p] = responses[p] + 1;
          seen_id[p]   = rsp_id[p];
          seen_op[p]   = rsp_op[p];
          seen_rec[p]  = rsp_record[p];
          seen_err[p]  = rsp_err[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // One request on a port, held until taken, then its response
  task automatic request(input int port, input rec_op_e op, input int id, input int die,
                         input int block);
    int earlier;
    int waited;
    earlier = responses[port];
    @(negedge clk);
    req_valid[port]  = 1'b1;
    req_op[port]     = op;
    req_id[port]     = JOB_W'(id);
    req_die[port]    = DIE_W'(die);
    req_block[port]  = BLOCK_W'(block);
    req_record[port] = '0;
    @(posedge clk);
    while (req_ready[port] !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    req_valid[port] = 1'b0;
    waited = 0;
    while ((responses[port] == earlier) && (waited < RESPONSE_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    check(responses[port] == earlier + 1, $sformatf(
          "%0d responses on port %0d for one request", responses[port] - earlier, port));
    check((seen_id[port] === JOB_W'(id)) && (seen_op[port] === op) && (seen_err[port] === 1'b0),
          $sformatf("response id %0d op %0d err %b, expected id %0d op %0d", seen_id[port],
                    seen_op[port], seen_err[port], id, op));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    cfg        = 'x;
    req_valid  = 'x;
    for (int p = 0; p < 2; p++) begin
      req_op[p]     = rec_op_e'('x);
      req_id[p]     = 'x;
      req_die[p]    = 'x;
      req_block[p]  = 'x;
      req_record[p] = 'x;
    end
    awready    = 1'bx;
    wready     = 1'bx;
    bid        = 'x;
    bresp      = 'x;
    bvalid     = 1'bx;
    arready    = 1'bx;
    rid        = 'x;
    rdata      = 'x;
    rresp      = 'x;
    rlast      = 1'bx;
    rvalid     = 1'bx;
  endtask

  task automatic drive_reset();
    cfg.table_base <= TABLE_BASE;
    cfg.block_bits <= 5'(BLOCK_BITS);
    req_valid      <= '0;
    for (int p = 0; p < 2; p++) begin
      req_op[p]     <= REC_LOOKUP;
      req_id[p]     <= '0;
      req_die[p]    <= '0;
      req_block[p]  <= '0;
      req_record[p] <= '0;
    end
    awready        <= 1'b0;
    wready         <= 1'b0;
    bid            <= '0;
    bresp          <= '0;
    bvalid         <= 1'b0;
    arready        <= 1'b0;
    rid            <= '0;
    rdata          <= '0;
    rresp          <= '0;
    rlast          <= 1'b0;
    rvalid         <= 1'b0;
  endtask

  task automatic check_idle();
    check((rsp_valid === 2'b00) && (awvalid === 1'b0) && (wvalid === 1'b0) && (
          arvalid === 1'b0), "activity after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int reads_before;

    dram_reads  = 0;
    dram_writes = 0;
    open_count  = 0;
    writes_due  = 0;
    r_taken     = 1'b0;
    b_taken     = 1'b0;
    responses[0] = 0;
    responses[1] = 0;

    reset();
    idle_after_reset();

    watch = 1'b1;
    @(negedge clk);
    awready = 1'b1;
    wready  = 1'b1;
    arready = 1'b1;

    // A lookup misses and fetches the word that holds its record
    request(0, REC_LOOKUP, 17, LOOKUP_DIE, LOOKUP_BLOCK);
    check(dram_reads == 1, $sformatf("%0d DRAM reads for a miss", dram_reads));
    check(read_addr_seen[AXI_ADDR_W-1:4] === record_addr(LOOKUP_DIE, LOOKUP_BLOCK) >> 4, $sformatf(
          "miss read at %h, record at %h", read_addr_seen, record_addr(LOOKUP_DIE, LOOKUP_BLOCK)));
    check(seen_rec[0] === dram_record(record_addr(LOOKUP_DIE, LOOKUP_BLOCK)), $sformatf(
          "lookup record %h, DRAM holds %h",
          seen_rec[0],
          dram_record(record_addr(LOOKUP_DIE, LOOKUP_BLOCK))
          ));

    // The same lookup hits
    reads_before = dram_reads;
    request(0, REC_LOOKUP, 18, LOOKUP_DIE, LOOKUP_BLOCK);
    check(dram_reads == reads_before, "DRAM read for a hit");
    check(seen_rec[0] === dram_record(record_addr(LOOKUP_DIE, LOOKUP_BLOCK)), $sformatf(
          "hit record %h", seen_rec[0]));

    // A firmware read of another block
    request(1, REC_FW_READ, 0, FW_DIE, FW_BLOCK);
    check(seen_rec[1] === dram_record(record_addr(FW_DIE, FW_BLOCK)), $sformatf(
          "firmware read record %h, DRAM holds %h",
          seen_rec[1],
          dram_record(record_addr(FW_DIE, FW_BLOCK))
          ));
    repeat (IDLE_CYCLES) @(posedge clk);
    check(open_count == 0, $sformatf("%0d DRAM reads not answered", open_count));

    $display("%0d DRAM reads, %0d DRAM writes", dram_reads, dram_writes);
    finish_bench();
  end

endmodule
