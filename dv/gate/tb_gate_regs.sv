// =============================================================================
// tb_gate_regs.sv : eu_regs netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_regs;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int RESPONSE_DELAY = 5;
  localparam int COMMAND_WAIT = 200;
  localparam int WATCHDOG = 3_000;

  `include "eu_gate_unit.svh"

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_ADDR = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_ADDR = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] RETRY_COUNT_ADDR = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] DEADLINE_GUARD_ADDR = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] REC_CMD_ADDR = 16'h0610;
  localparam logic [APB_ADDR_W-1:0] REC_STATUS_ADDR = 16'h0618;
  localparam logic [APB_ADDR_W-1:0] REC_RDATA_ADDR = 16'h061C;
  localparam logic [APB_ADDR_W-1:0] UNMAPPED_ADDR = 16'h0C00;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4555_4C44;
  localparam logic [APB_DATA_W-1:0] RETRY_COUNT_RESET = 32'h0000_0008;
  localparam logic [APB_DATA_W-1:0] GUARD_VALUE = 32'h0000_1234;
  localparam int FW_DONE_BIT = 9;

  // Firmware read of die 5, block 0x0077, and the record the cache answers
  localparam logic [APB_DATA_W-1:0] REC_READ_CMD = {16'h0077, 2'b00, 6'd5, 6'd0, 2'd0};
  localparam logic [31:0] RECORD_VALUE = 32'h0012_3456;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------

  logic             [  APB_ADDR_W-1:0] paddr;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic             [  APB_DATA_W-1:0] pwdata;
  logic             [             3:0] pstrb;
  logic             [             2:0] pprot;
  logic             [  APB_DATA_W-1:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;

  eu_bf_cfg_t                          bf_cfg;
  eu_ms_cfg_t                          ms_cfg;
  eu_llr_tables_t                      llr_tables;
  eu_stripe_cfg_t                      stripe_cfg;
  eu_patrol_cfg_t                      patrol_cfg;
  eu_pre_cfg_t                         pre_cfg;
  eu_seq_cfg_t                         seq_cfg;
  eu_rec_cfg_t                         rec_cfg;
  logic             [  DEADLINE_W-1:0] time_us;

  logic                                fw_req_valid;
  logic                                fw_req_ready;
  logic                                fw_req_taken;
  rec_op_e                             fw_req_op;
  logic             [       JOB_W-1:0] fw_req_id;
  logic             [       DIE_W-1:0] fw_req_die;
  logic             [     BLOCK_W-1:0] fw_req_block;
  eu_record_t                          fw_req_record;
  logic                                fw_rsp_valid;
  logic             [       JOB_W-1:0] fw_rsp_id;
  rec_op_e                             fw_rsp_op;
  eu_record_t                          fw_rsp_record;
  logic                                fw_rsp_err;

  eu_ingress_evt_t                     ingress_evt;
  eu_out_evt_t                         out_evt;
  eu_seq_evt_t                         seq_evt;
  eu_rec_evt_t                         rec_evt;
  eu_enc_evt_t                         enc_evt;
  eu_xor_evt_t                         xor_evt;
  eu_patrol_evt_t                      patrol_evt;
  eu_ingress_stat_t                    ingress_stat;
  eu_seq_stat_t                        seq_stat;
  eu_out_stat_t                        out_stat;
  eu_rec_stat_t                        rec_stat;
  eu_xor_stat_t                        xor_stat;
  eu_patrol_stat_t                     patrol_stat;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .bf_cfg             (bf_cfg),
      .ms_cfg             (ms_cfg),
      .llr_tables         (llr_tables),
      .stripe_cfg         (stripe_cfg),
      .patrol_cfg         (patrol_cfg),
      .pre_cfg            (pre_cfg),
      .seq_cfg            (seq_cfg),
      .rec_cfg            (rec_cfg),
      .time_us            (time_us),
      .\fw_rec.req_valid  (fw_req_valid),
      .\fw_rec.req_ready  (fw_req_ready),
      .\fw_rec.req_taken  (fw_req_taken),
      .\fw_rec.req_op     (fw_req_op),
      .\fw_rec.req_id     (fw_req_id),
      .\fw_rec.req_die    (fw_req_die),
      .\fw_rec.req_block  (fw_req_block),
      .\fw_rec.req_record (fw_req_record),
      .\fw_rec.rsp_valid  (fw_rsp_valid),
      .\fw_rec.rsp_id     (fw_rsp_id),
      .\fw_rec.rsp_op     (fw_rsp_op),
      .\fw_rec.rsp_record (fw_rsp_record),
      .\fw_rec.rsp_err    (fw_rsp_err),
      .ingress_evt        (ingress_evt),
      .out_evt            (out_evt),
      .seq_evt            (seq_evt),
      .rec_evt            (rec_evt),
      .enc_evt            (enc_evt),
      .xor_evt            (xor_evt),
      .patrol_evt         (patrol_evt),
      .ingress_stat       (ingress_stat),
      .seq_stat           (seq_stat),
      .out_stat           (out_stat),
      .rec_stat           (rec_stat),
      .xor_stat           (xor_stat),
      .patrol_stat        (patrol_stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Control outputs, and the command fields while a command is offered
  task automatic check_known(input string phase);
    check_x(!$isunknown(pready) && !$isunknown(pslverr) && !$isunknown(irq), $sformatf(
          "%s: pready %b, pslverr %b, irq %b", phase, pready, pslverr, irq));
    check_x(!$isunknown(fw_req_valid), $sformatf("%s: fw_rec.req_valid %b", phase, fw_req_valid));
    check_x(!$isunknown(patrol_cfg.start) && !$isunknown(patrol_cfg.stop), $sformatf(
          "%s: patrol start %b, stop %b", phase, patrol_cfg.start, patrol_cfg.stop));
    check_x(!$isunknown(time_us), $sformatf("%s: time_us %h", phase, time_us));
    if (fw_req_valid === 1'b1) begin
      check_x(!$isunknown(fw_req_op) && !$isunknown(fw_req_id) && !$isunknown(fw_req_die
            ) && !$isunknown(fw_req_block) && !$isunknown(fw_req_record), {
            phase, ": firmware command fields unknown"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Setup and access phase, with the response checked in the access phase
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                     output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, $sformatf("pready %b in the access phase of %h", pready, addr));
    check(!$isunknown(pslverr) && (write || !$isunknown(prdata)), $sformatf(
          "response of %h unknown: pslverr %b, prdata %h", addr, pslverr, prdata));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected, input bit expected_err);
    logic [APB_DATA_W-1:0] value;
    logic                  err;
    apb(1'b0, addr, '0, value, err);
    check((value === expected) && (err === expected_err), $sformatf(
          "read of %h: %h pslverr %b, expected %h pslverr %b",
          addr,
          value,
          err,
          expected,
          expected_err
          ));
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    logic [APB_DATA_W-1:0] unused;
    logic                  err;
    apb(1'b1, addr, value, unused, err);
    check(err === 1'b0, $sformatf("write of %h: pslverr %b", addr, err));
  endtask

  // ---------------------------------------------------------------------------
  // Record cache model
  // ---------------------------------------------------------------------------
  // Takes one command at once, reports it taken a cycle later and answers it
  // RESPONSE_DELAY cycles later
  int               commands;
  int               due;
  bit               pending;
  bit               taken_next;
  rec_op_e          pending_op;
  logic [JOB_W-1:0] pending_id;

  always @(negedge clk) begin
    if (watch) begin
      fw_rsp_valid = 1'b0;
      fw_req_taken = taken_next;
      taken_next   = (fw_req_valid === 1'b1) && (fw_req_ready === 1'b1);
      if ((fw_req_valid === 1'b1) && (fw_req_ready === 1'b1)) begin
        check((fw_req_op === REC_FW_READ) && (fw_req_die === DIE_W'(5)) && (
              fw_req_block === BLOCK_W'(16'h0077)), $sformatf(
              "firmware command op %0d die %0d block %h", fw_req_op, fw_req_die, fw_req_block));
        commands   = commands + 1;
        pending    = 1'b1;
        due        = cycle + RESPONSE_DELAY;
        pending_op = fw_req_op;
        pending_id = fw_req_id;
      end
      if (pending && (cycle >= due)) begin
        fw_rsp_valid  = 1'b1;
        fw_rsp_id     = pending_id;
        fw_rsp_op     = pending_op;
        fw_rsp_record = eu_record_t'(RECORD_VALUE);
        fw_rsp_err    = 1'b0;
        pending       = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    paddr         = 'x;
    psel          = 1'bx;
    penable       = 1'bx;
    pwrite        = 1'bx;
    pwdata        = 'x;
    pstrb         = 'x;
    pprot         = 'x;
    fw_req_ready  = 1'bx;
    fw_req_taken  = 1'bx;
    fw_rsp_valid  = 1'bx;
    fw_rsp_id     = 'x;
    fw_rsp_op     = rec_op_e'('x);
    fw_rsp_record = 'x;
    fw_rsp_err    = 1'bx;
    ingress_evt   = 'x;
    out_evt       = 'x;
    seq_evt       = 'x;
    rec_evt       = 'x;
    enc_evt       = 'x;
    xor_evt       = 'x;
    patrol_evt    = 'x;
    ingress_stat  = 'x;
    seq_stat      = 'x;
    out_stat      = 'x;
    rec_stat      = 'x;
    xor_stat      = 'x;
    patrol_stat   = 'x;
  endtask

  task automatic drive_reset();
    paddr         <= '0;
    psel          <= 1'b0;
    penable       <= 1'b0;
    pwrite        <= 1'b0;
    pwdata        <= '0;
    pstrb         <= '0;
    pprot         <= '0;
    fw_req_ready  <= 1'b0;
    fw_req_taken  <= 1'b0;
    fw_rsp_valid  <= 1'b0;
    fw_rsp_id     <= '0;
    fw_rsp_op     <= REC_LOOKUP;
    fw_rsp_record <= '0;
    fw_rsp_err    <= 1'b0;
    ingress_evt   <= '0;
    out_evt       <= '0;
    seq_evt       <= '0;
    rec_evt       <= '0;
    enc_evt       <= '0;
    xor_evt       <= '0;
    patrol_evt    <= '0;
    ingress_stat  <= '0;
    seq_stat      <= '0;
    out_stat      <= '0;
    rec_stat      <= '0;
    xor_stat      <= '0;
    patrol_stat   <= '0;
  endtask

  task automatic check_idle();
    check((pready === 1'b0) && (pslverr === 1'b0) && (irq === 1'b0), $sformatf(
          "pready %b, pslverr %b, irq %b after reset", pready, pslverr, irq));
    check(fw_req_valid === 1'b0, "firmware command after reset");
    check((patrol_cfg.start === 1'b0) && (patrol_cfg.stop === 1'b0), "patrol pulse after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [APB_DATA_W-1:0] value;
    logic                  err;
    int                    waited;

    commands   = 0;
    pending    = 1'b0;
    taken_next = 1'b0;
    due        = 0;

    reset();
    idle_after_reset();

    // Reads, a write and an unmapped access
    watch = 1'b1;
    fw_req_ready <= 1'b1;
    read_expect(ID_ADDR, ID_VALUE, 1'b0);
    read_expect(RETRY_COUNT_ADDR, RETRY_COUNT_RESET, 1'b0);
    write(DEADLINE_GUARD_ADDR, GUARD_VALUE);
    read_expect(DEADLINE_GUARD_ADDR, GUARD_VALUE, 1'b0);
    check(seq_cfg.deadline_guard === GUARD_VALUE, $sformatf(
          "deadline guard %h after its write", seq_cfg.deadline_guard));
    read_expect(UNMAPPED_ADDR, '0, 1'b1);

    // Firmware record read, its end raises the enabled interrupt
    write(IRQ_ENABLE_ADDR, 32'd1 << FW_DONE_BIT);
    write(REC_CMD_ADDR, REC_READ_CMD);
    waited = 0;
    value  = 32'd1;
    while ((value[0] !== 1'b0) && (waited < COMMAND_WAIT)) begin
      apb(1'b0, REC_STATUS_ADDR, '0, value, err);
      waited = waited + 1;
    end
    check(commands == 1, $sformatf("%0d firmware commands", commands));
    check(value[1:0] === 2'b00, $sformatf("REC_STATUS %h after the read", value));
    read_expect(REC_RDATA_ADDR, RECORD_VALUE, 1'b0);
    check(irq === 1'b1, "irq low after the firmware command");
    write(IRQ_STATUS_ADDR, 32'd1 << FW_DONE_BIT);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq high after its status was cleared");
    repeat (IDLE_CYCLES) @(posedge clk);

    finish_bench();
  end

endmodule
