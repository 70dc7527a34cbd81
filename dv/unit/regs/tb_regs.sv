// =============================================================================
// tb_regs.sv : eu_regs against the register map document
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_regs #(
    parameter bit          SMALL = 1'b0,
    parameter int unsigned SEED  = 7
);
  import eu_pkg::*;

  // ---------------------------------------------------------------------------
  // Builds (functional specification, section 1)
  // ---------------------------------------------------------------------------
  localparam int NUM_BF = SMALL ? 1 : 4;
  localparam int NUM_MS = SMALL ? 1 : 2;
  localparam int NUM_JOBS = SMALL ? 64 : 256;
  localparam int NORMAL_SLOTS = SMALL ? 10 : 48;
  localparam int SOFT_SLOTS = SMALL ? 2 : 8;
  localparam int REBUILD_SLOTS = SMALL ? 4 : 8;
  localparam int NUM_ACC = SMALL ? 1 : 2;
  localparam int REC_ENTRIES = SMALL ? 512 : 2048;
  localparam int NUM_DIES = SMALL ? 32 : 64;
  localparam int NUM_SECTIONS = SMALL ? 2 : 4;
  localparam int NUM_CURSORS = SMALL ? 2 : 8;

  // ---------------------------------------------------------------------------
  // Offsets from the register map
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD_UNITS = 16'h0004;
  localparam logic [15:0] BUILD_JOBS = 16'h0008;
  localparam logic [15:0] BUILD_SLOTS = 16'h000C;
  localparam logic [15:0] BUILD_RECORDS = 16'h0010;
  localparam logic [15:0] IRQ_STATUS = 16'h0100;
  localparam logic [15:0] IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] RETRY_COUNT = 16'h0200;
  localparam logic [15:0] SOFT_DELTA = 16'h0204;
  localparam logic [15:0] BREAK_EVEN = 16'h0208;
  localparam logic [15:0] ERASED_ZEROS = 16'h020C;
  localparam logic [15:0] RETRY_P0_LO = 16'h0220;
  localparam logic [15:0] BF_LIMITS = 16'h0300;
  localparam logic [15:0] BF_BOUND0 = 16'h0304;
  localparam logic [15:0] BF_THRESH0 = 16'h0310;
  localparam logic [15:0] MS_LIMITS = 16'h0320;
  localparam logic [15:0] LLR_T0_LO = 16'h1000;
  localparam logic [15:0] TICK_PRESCALE = 16'h0400;
  localparam logic [15:0] DEADLINE_DEFAULT = 16'h0404;
  localparam logic [15:0] DEADLINE_GUARD = 16'h0408;
  localparam logic [15:0] TIME_US = 16'h040C;
  localparam logic [15:0] HOST_LIMIT = 16'h0500;
  localparam logic [15:0] PATROL_CAP = 16'h0504;
  localparam logic [15:0] DIE_CREDITS = 16'h0508;
  localparam logic [15:0] REC_BASE_LO = 16'h0600;
  localparam logic [15:0] REC_BASE_HI = 16'h0604;
  localparam logic [15:0] REC_BLOCK_BITS = 16'h0608;
  localparam logic [15:0] REC_CMD = 16'h0610;
  localparam logic [15:0] REC_WDATA = 16'h0614;
  localparam logic [15:0] REC_STATUS = 16'h0618;
  localparam logic [15:0] REC_RDATA = 16'h061C;
  localparam logic [15:0] REC_ERR_ADDR = 16'h0620;
  localparam logic [15:0] FREE_SLOTS = 16'h0700;
  localparam logic [15:0] JOBS = 16'h0704;
  localparam logic [15:0] SECTIONS_FREE = 16'h0708;
  localparam logic [15:0] REC_STATE = 16'h070C;
  localparam logic [15:0] DIE_IDLE_LO = 16'h0710;
  localparam logic [15:0] DIE_IDLE_HI = 16'h0714;
  localparam logic [15:0] DIE_CREDITS_OUT = 16'h0718;
  localparam logic [15:0] REBUILD_STATE = 16'h071C;
  localparam logic [15:0] STAT_CTRL = 16'h0800;
  localparam logic [15:0] STAT_BASE = 16'h0840;
  localparam logic [15:0] PATROL_CTRL = 16'h0900;
  localparam logic [15:0] PATROL_PAGES = 16'h0904;
  localparam logic [15:0] PATROL_STATUS = 16'h0908;
  localparam logic [15:0] STRIPE_G0_LO = 16'h0A00;
  localparam logic [15:0] PATROL_LIST0 = 16'h1800;

  localparam int NUM_STATS = 29;
  localparam int NUM_IRQ_BITS = 12;
  localparam int FW_DONE_BIT = 9;
  localparam int PATROL_DONE_BIT = 10;
  localparam int REBUILD_GUARD_BIT = 11;
  localparam int NUM_TABLES = 64;
  localparam int STRIPE_GROUPS = 16;
  localparam int NUM_ENTRIES = 64;
  localparam logic [31:0] IRQ_ALL = 32'h0000_0FFF;

  // Reset LLRs of codes 0 to 7
  localparam int LLR_RESET[8] = '{12, -4, 4, -4, 4, -4, 4, -12};
  localparam int STAT_RECORD_ERROR = 18;
  localparam int IRQ_RECORD_ERROR = 7;

  // IRQ_STATUS bit b is set by statistics event IRQ_SOURCE[b], FW_DONE by the record port
  localparam int IRQ_SOURCE[NUM_IRQ_BITS] = '{0, 1, 2, 7, 8, 12, 13, 18, 20, -1, 27, 28};

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    string           name;
    logic [15:0]     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic             [15:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic             [31:0] pwdata;
  logic             [ 3:0] pstrb;
  logic             [ 2:0] pprot;
  logic             [31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  eu_bf_cfg_t              bf_cfg;
  eu_ms_cfg_t              ms_cfg;
  eu_llr_tables_t          llr_tables;
  eu_stripe_cfg_t          stripe_cfg;
  eu_patrol_cfg_t          patrol_cfg;
  eu_pre_cfg_t             pre_cfg;
  eu_seq_cfg_t             seq_cfg;
  eu_rec_cfg_t             rec_cfg;
  logic             [31:0] time_us;
  eu_ingress_evt_t         ingress_evt;
  eu_out_evt_t             out_evt;
  eu_seq_evt_t             seq_evt;
  eu_rec_evt_t             rec_evt;
  eu_enc_evt_t             enc_evt;
  eu_xor_evt_t             xor_evt;
  eu_patrol_evt_t          patrol_evt;
  eu_ingress_stat_t        ingress_stat;
  eu_seq_stat_t            seq_stat;
  eu_out_stat_t            out_stat;
  eu_rec_stat_t            rec_stat;
  eu_xor_stat_t            xor_stat;
  eu_patrol_stat_t         patrol_stat;

  eu_rec_if fw_rec ();

  logic   [   NUM_STATS-1:0] ev;
  logic   [   NUM_STATS-1:0] ev_random;
  logic   [   NUM_STATS-1:0] ev_manual;
  logic                      error_write;
  logic   [       DIE_W-1:0] error_die;
  logic   [     BLOCK_W-1:0] error_block;
  logic   [            31:0] error_expected;
  bit                        events_on;
  int                        event_pct;

  int                        passed;
  int                        failed;
  longint                    cycle;

  reg_t                      regs           [        $];
  logic   [            31:0] shadow         [logic       [15:0]];
  logic   [            31:0] model_count    [NUM_STATS];
  logic   [NUM_IRQ_BITS-1:0] model_status;
  int                        irq_mismatch;
  int                        irq_samples;
  logic   [NUM_IRQ_BITS-1:0] setup_status;
  time                       apb_free_time;
  bit                        expect_start;
  bit                        expect_stop;
  int                        pulse_mismatch;
  int                        start_pulses;
  int                        stop_pulses;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  eu_regs #(
      .NUM_BF       (NUM_BF),
      .NUM_MS       (NUM_MS),
      .NUM_JOBS     (NUM_JOBS),
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS),
      .NUM_ACC      (NUM_ACC),
      .REC_ENTRIES  (REC_ENTRIES),
      .NUM_DIES     (NUM_DIES),
      .NUM_SECTIONS (NUM_SECTIONS),
      .NUM_CURSORS  (NUM_CURSORS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .bf_cfg      (bf_cfg),
      .ms_cfg      (ms_cfg),
      .llr_tables  (llr_tables),
      .stripe_cfg  (stripe_cfg),
      .patrol_cfg  (patrol_cfg),
      .pre_cfg     (pre_cfg),
      .seq_cfg     (seq_cfg),
      .rec_cfg     (rec_cfg),
      .time_us     (time_us),
      .fw_rec      (fw_rec),
      .ingress_evt (ingress_evt),
      .out_evt     (out_evt),
      .seq_evt     (seq_evt),
      .rec_evt     (rec_evt),
      .enc_evt     (enc_evt),
      .xor_evt     (xor_evt),
      .patrol_evt  (patrol_evt),
      .ingress_stat(ingress_stat),
      .seq_stat    (seq_stat),
      .out_stat    (out_stat),
      .rec_stat    (rec_stat),
      .xor_stat    (xor_stat),
      .patrol_stat (patrol_stat)
  );

  // Event fields in counter order
  assign ingress_evt.protocol_error = ev[0];
  assign ingress_evt.read_fail      = ev[1];
  assign ingress_evt.late_plane     = ev[2];
  assign ingress_evt.plane_stored   = ev[3];
  assign out_evt.cpl_clean          = ev[4];
  assign out_evt.cpl_corrected      = ev[5];
  assign out_evt.cpl_status         = ev[6];
  assign out_evt.miscorrection      = ev[7];
  assign out_evt.dup_claim          = ev[8];
  assign out_evt.dec_fail           = ev[9];
  assign seq_evt.accepted           = ev[10];
  assign seq_evt.retry              = ev[11];
  assign seq_evt.uncorrectable      = ev[12];
  assign seq_evt.deadline           = ev[13];
  assign seq_evt.erased             = ev[14];
  assign rec_evt.hit                = ev[15];
  assign rec_evt.miss               = ev[16];
  assign rec_evt.writeback          = ev[17];
  assign rec_evt.record_error       = ev[18];
  assign rec_evt.error_write        = error_write;
  assign rec_evt.error_die          = error_die;
  assign rec_evt.error_block        = error_block;
  assign enc_evt.done               = ev[19];
  assign enc_evt.length_error       = ev[20];
  assign xor_evt.started            = ev[21];
  assign xor_evt.rebuilt            = ev[22];
  assign xor_evt.failed             = ev[23];
  assign xor_evt.member             = ev[24];
  assign patrol_evt.read            = ev[25];
  assign patrol_evt.block_done      = ev[26];
  assign patrol_evt.pass_done       = ev[27];
  assign out_evt.rebuild_guard      = ev[28];

  // ---------------------------------------------------------------------------
  // Clock, cycle count and checks
  // ---------------------------------------------------------------------------
  `EU_UNIT_CLOCK(clk)

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = strb[i] ? data[8*i+:8] : current[8*i+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map from the document
  // ---------------------------------------------------------------------------
  task automatic add(input string name, input logic [15:0] offset, input access_e access,
                     input logic [31:0] reset, input logic [31:0] mask);
    reg_t entry;
    entry.name   = name;
    entry.offset = offset;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endtask

  task automatic build_map();
    logic [31:0] unit_counts;
    logic [31:0] jobs;
    logic [31:0] slots;
    unit_counts = SMALL ? 32'h0201_0101 : 32'h0402_0204;
    jobs = SMALL ? {16'd32, 16'd64} : {16'd64, 16'd256};
    slots = SMALL ? {8'd0, 8'd4, 8'd2, 8'd10} : {8'd0, 8'd8, 8'd8, 8'd48};
    add("ID", ID, ACC_RO, 32'h4555_4C44, '0);
    add("BUILD_UNITS", BUILD_UNITS, ACC_RO, unit_counts, '0);
    add("BUILD_JOBS", BUILD_JOBS, ACC_RO, jobs, '0);
    add("BUILD_SLOTS", BUILD_SLOTS, ACC_RO, slots, '0);
    add("BUILD_RECORDS", BUILD_RECORDS, ACC_RO, SMALL ? 32'd512 : 32'd2048, '0);
    add("IRQ_STATUS", IRQ_STATUS, ACC_W1C, 32'h0, IRQ_ALL);
    add("IRQ_ENABLE", IRQ_ENABLE, ACC_RW, 32'h0, IRQ_ALL);
    add("RETRY_COUNT", RETRY_COUNT, ACC_RW, 32'h8, 32'h0000_000F);
    add("SOFT_DELTA", SOFT_DELTA, ACC_RW, 32'h4, 32'h0000_00FF);
    add("BREAK_EVEN", BREAK_EVEN, ACC_RW, 32'h0, 32'h0000_0FFF);
    add("ERASED_ZEROS", ERASED_ZEROS, ACC_RW, 32'h200, 32'h0000_FFFF);
    for (int p = 0; p < 4; p++) begin
      add($sformatf("RETRY_P%0d_LO", p), 16'h0220 + 16'(8 * p), ACC_RW, 32'hF0F4_F8FC, '1);
      add($sformatf("RETRY_P%0d_HI", p), 16'h0224 + 16'(8 * p), ACC_RW, 32'hE0E4_E8EC, '1);
    end
    add("BF_LIMITS", BF_LIMITS, ACC_RW, 32'h0428, 32'h0000_3F3F);
    add("BF_BOUND0", 16'h0304, ACC_RW, 32'h020, 32'h0000_1FFF);
    add("BF_BOUND1", 16'h0308, ACC_RW, 32'h100, 32'h0000_1FFF);
    add("BF_BOUND2", 16'h030C, ACC_RW, 32'h400, 32'h0000_1FFF);
    add("BF_THRESH0", 16'h0310, ACC_RW, 32'h0002_0203, 32'h0007_0707);
    add("BF_THRESH1", 16'h0314, ACC_RW, 32'h0002_0203, 32'h0007_0707);
    add("BF_THRESH2", 16'h0318, ACC_RW, 32'h0002_0304, 32'h0007_0707);
    add("BF_THRESH3", 16'h031C, ACC_RW, 32'h0002_0304, 32'h0007_0707);
    add("MS_LIMITS", MS_LIMITS, ACC_RW, 32'h0014, 32'h0000_1F3F);
    for (int t = 0; t < NUM_TABLES; t++) begin
      add($sformatf("LLR_T%0d_LO", t), LLR_T0_LO + 16'(8 * t), ACC_RW, 32'h1C04_1C0C,
          32'h1F1F_1F1F);
      add($sformatf("LLR_T%0d_HI", t), LLR_T0_LO + 16'(8 * t + 4), ACC_RW, 32'h1404_1C04,
          32'h1F1F_1F1F);
    end
    add("TICK_PRESCALE", TICK_PRESCALE, ACC_RW, 32'd400, 32'h0000_FFFF);
    add("DEADLINE_DEFAULT", DEADLINE_DEFAULT, ACC_RW, 32'h0001_86A0, '1);
    add("DEADLINE_GUARD", DEADLINE_GUARD, ACC_RW, 32'h0, '1);
    add("TIME_US", TIME_US, ACC_RO, 32'h0, '0);
    add("HOST_LIMIT", HOST_LIMIT, ACC_RW, SMALL ? 32'd60 : 32'd248, 32'h0000_01FF);
    add("PATROL_CAP", PATROL_CAP, ACC_RW, 32'd8, 32'h0000_01FF);
    add("DIE_CREDITS", DIE_CREDITS, ACC_RW, 32'd2, 32'h0000_0007);
    add("REC_BASE_LO", REC_BASE_LO, ACC_RW, 32'h0, '1);
    add("REC_BASE_HI", REC_BASE_HI, ACC_RW, 32'h0, 32'h0000_00FF);
    add("REC_BLOCK_BITS", REC_BLOCK_BITS, ACC_RW, 32'd12, 32'h0000_001F);
    add("REC_CMD", REC_CMD, ACC_RW, 32'h0, 32'hFFFF_3F03);
    add("REC_WDATA", REC_WDATA, ACC_RW, 32'h0, '1);
    add("REC_STATUS", REC_STATUS, ACC_RO, 32'h0, '0);
    add("REC_RDATA", REC_RDATA, ACC_RO, 32'h0, '0);
    add("REC_ERR_ADDR", REC_ERR_ADDR, ACC_RO, 32'h0, '0);
    add("FREE_SLOTS", FREE_SLOTS, ACC_RO, 32'h0, '0);
    add("JOBS", JOBS, ACC_RO, 32'h0, '0);
    add("SECTIONS_FREE", SECTIONS_FREE, ACC_RO, 32'h0, '0);
    add("REC_STATE", REC_STATE, ACC_RO, 32'h0, '0);
    add("DIE_IDLE_LO", DIE_IDLE_LO, ACC_RO, 32'h0, '0);
    add("DIE_IDLE_HI", DIE_IDLE_HI, ACC_RO, 32'h0, '0);
    add("DIE_CREDITS_OUT", DIE_CREDITS_OUT, ACC_RO, 32'h0, '0);
    add("REBUILD_STATE", REBUILD_STATE, ACC_RO, 32'h0, '0);
    add("STAT_CTRL", STAT_CTRL, ACC_WO, 32'h0, '0);
    for (int n = 0; n < NUM_STATS; n++) begin
      add($sformatf("STAT_%0d", n), STAT_BASE + 16'(4 * n), ACC_RO, 32'h0, '0);
    end
    add("PATROL_CTRL", PATROL_CTRL, ACC_RW, 32'h0, 32'h0000_7F00);
    add("PATROL_PAGES", PATROL_PAGES, ACC_RW, 32'h0000_0100, 32'h0000_1FFF);
    add("PATROL_STATUS", PATROL_STATUS, ACC_RO, 32'h0, '0);
    for (int g = 0; g < STRIPE_GROUPS; g++) begin
      add($sformatf("STRIPE_G%0d_LO", g), STRIPE_G0_LO + 16'(16 * g), ACC_RW, 32'h0, '1);
      add($sformatf("STRIPE_G%0d_HI", g), STRIPE_G0_LO + 16'(16 * g + 4), ACC_RW, 32'h0, '1);
      add($sformatf("STRIPE_G%0d_PARITY", g), STRIPE_G0_LO + 16'(16 * g + 8), ACC_RW, 32'h0,
          32'h0000_003F);
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      add($sformatf("PATROL_LIST_%0d", i), PATROL_LIST0 + 16'(4 * i), ACC_RW, 32'h0, 32'h003F_FFFF);
    end
  endtask

  function automatic bit mapped(input logic [15:0] offset);
    foreach (regs[i]) begin
      if (regs[i].offset == (offset & 16'hFFFC)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find(input logic [15:0] offset);
    foreach (regs[i]) begin
      if (regs[i].offset == offset) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the writable state, interrupts and counters
  // ---------------------------------------------------------------------------
  // The models update with blocking writes on the rising edge, and the tests
  // read them on the falling edge.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    logic [15:0] offset;
    logic [31:0] merged;
    int          index;
    bit          cleared;
    if (!rst_n) begin
      foreach (regs[i]) begin
        if (regs[i].access == ACC_RW) begin
          shadow[regs[i].offset] = regs[i].reset;
        end
      end
      model_status = '0;
      for (int n = 0; n < NUM_STATS; n++) begin
        model_count[n] = '0;
      end
    end else begin
      cleared = 1'b0;
      offset  = {paddr[15:2], 2'b00};
      if (psel && penable && pwrite) begin
        index = find(offset);
        if (index >= 0) begin
          merged = merge(shadow.exists(offset) ? shadow[offset] : '0, pwdata, pstrb);
          if (regs[index].access == ACC_RW && offset != REC_CMD) begin
            merged = merged & regs[index].mask;
            if (offset == RETRY_COUNT && merged > 32'd8) begin
              merged = 32'd8;
            end
            if (offset == PATROL_CTRL && merged[14:8] > 7'd64) begin
              merged = 32'h0000_4000;
            end
            if (offset == PATROL_PAGES && merged > 32'd4096) begin
              merged = 32'd4096;
            end
            shadow[offset] = merged;
          end
          if (offset == IRQ_STATUS) begin
            model_status = model_status & ~NUM_IRQ_BITS'(merge('0, pwdata, pstrb));
          end
          if (offset == STAT_CTRL && pstrb[0] && pwdata[0]) begin
            cleared = 1'b1;
            for (int n = 0; n < NUM_STATS; n++) begin
              model_count[n] = '0;
            end
          end
        end
      end

      for (int b = 0; b < NUM_IRQ_BITS; b++) begin
        if (IRQ_SOURCE[b] >= 0 && ev[IRQ_SOURCE[b]]) begin
          model_status[b] = 1'b1;
        end
      end
      if (fw_rec.rsp_valid || (fw_rec.req_taken && taken_write_q)) begin
        model_status[FW_DONE_BIT] = 1'b1;
      end

      if (!cleared) begin
        for (int n = 0; n < NUM_STATS; n++) begin
          if (ev[n] && model_count[n] != '1) begin
            model_count[n] = model_count[n] + 1;
          end
        end
      end
    end
  end

  // irq follows the enabled status bits in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      irq_samples++;
      if (irq !== |(model_status & NUM_IRQ_BITS'(shadow[IRQ_ENABLE]))) begin
        irq_mismatch++;
        if (irq_mismatch < 5) begin
          $display("FAIL cycle %0d: irq %b, status %h enable %h", cycle, irq, model_status,
                   shadow[IRQ_ENABLE]);
        end
      end
    end
  end

  // START and STOP pulse in the cycle after the access phase of a write of one
  always @(posedge clk) begin
    bit write_ctrl;
    write_ctrl   = rst_n && psel && penable && pwrite && ({paddr[15:2], 2'b00} == PATROL_CTRL);
    expect_start = write_ctrl && pstrb[0] && pwdata[0];
    expect_stop  = write_ctrl && pstrb[0] && pwdata[1];
  end

  always @(negedge clk) begin
    if (rst_n) begin
      start_pulses += int'(patrol_cfg.start === 1'b1);
      stop_pulses += int'(patrol_cfg.stop === 1'b1);
      if (patrol_cfg.start !== expect_start || patrol_cfg.stop !== expect_stop) begin
        pulse_mismatch++;
        if (pulse_mismatch < 5) begin
          $display("FAIL cycle %0d: start %b stop %b, expected %b %b", cycle, patrol_cfg.start,
                   patrol_cfg.stop, expect_start, expect_stop);
        end
      end
    end
  end

  // Random event pulses, and single pulses placed by the tests
  always @(posedge clk) begin
    for (int n = 0; n < NUM_STATS; n++) begin
      ev_random[n] <= events_on && ($urandom_range(99) < event_pct);
    end
  end

  assign ev = ev_random | ev_manual;

  // Record error address, captured at every record error pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      error_expected <= '0;
    end else if (ev[STAT_RECORD_ERROR]) begin
      error_expected <= {error_block, 2'b00, error_die, 7'b0000000, error_write};
    end
  end

  // ---------------------------------------------------------------------------
  // Record cache responder
  // ---------------------------------------------------------------------------
  typedef struct {
    rec_op_e            op;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    eu_record_t         record;
  } fw_req_t;

  logic       [31:0] record_mem   [logic [21:0]];
  fw_req_t           fw_log       [$];
  int                ready_pct;
  bit                error_next;
  int                rsp_delay;
  bit                rsp_pending;
  rec_op_e           rsp_op_q;
  eu_record_t        rsp_record_q;
  bit                rsp_err_q;
  bit                taken_pending;
  int                taken_delay;
  bit                taken_write;
  logic              taken_write_q;
  int                taken_count;

  // Every port signal gets one nonblocking write an edge (see the APB master)
  always @(posedge clk) begin
    fw_req_t        entry;
    logic    [21:0] key;
    logic           valid_next;
    logic           taken_next;
    valid_next = 1'b0;
    taken_next = 1'b0;
    if (!rst_n) begin
      rsp_pending   = 1'b0;
      taken_pending = 1'b0;
      taken_write   = 1'b0;
      fw_rec.req_ready <= 1'b0;
    end else begin
      fw_rec.req_ready <= ($urandom_range(99) < ready_pct);
      if (taken_pending) begin
        if (taken_delay == 0) begin
          taken_next    = 1'b1;
          taken_pending = 1'b0;
          taken_count++;
        end else begin
          taken_delay--;
        end
      end
      if (rsp_pending) begin
        if (rsp_delay == 0) begin
          valid_next  = 1'b1;
          rsp_pending = 1'b0;
        end else begin
          rsp_delay--;
        end
      end
      if (fw_rec.req_valid && fw_rec.req_ready) begin
        entry.op     = fw_rec.req_op;
        entry.die    = fw_rec.req_die;
        entry.block  = fw_rec.req_block;
        entry.record = fw_rec.req_record;
        fw_log.push_back(entry);
        key = {fw_rec.req_die, fw_rec.req_block};

        // The cache proper takes a write or reset some cycles after the
        // handshake, as behind the arbiter, and a read or flush at once
        taken_pending = 1'b1;
        taken_write   = (fw_rec.req_op == REC_FW_WRITE) || (fw_rec.req_op == REC_RESET);
        taken_delay   = taken_write ? $urandom_range(6) : 0;
        case (fw_rec.req_op)
          REC_FW_WRITE: record_mem[key] = fw_rec.req_record;
          REC_RESET:    record_mem[key] = '0;
          REC_FW_READ, REC_FLUSH: begin
            rsp_pending  = 1'b1;
            rsp_delay    = $urandom_range(5);
            rsp_op_q     = fw_rec.req_op;
            rsp_err_q    = error_next;
            rsp_record_q = '0;
            if (fw_rec.req_op == REC_FW_READ && !error_next && record_mem.exists(key)) begin
              rsp_record_q = record_mem[key];
            end
          end
          default:      ;
        endcase
      end
    end
    fw_rec.req_taken  <= taken_next;
    taken_write_q     <= taken_next && taken_write;
    fw_rec.rsp_valid  <= valid_next;
    fw_rec.rsp_id     <= '0;
    fw_rec.rsp_op     <= valid_next ? rsp_op_q : REC_LOOKUP;
    fw_rec.rsp_record <= valid_next ? rsp_record_q : '0;
    fw_rec.rsp_err    <= valid_next && rsp_err_q;
  end

  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // The master drives on the falling edge with blocking assignments. Verilator
  // 5.052 can commit two nonblocking writes of one variable in one time step in
  // the wrong order when an always_ff reads it, which loses back-to-back selects.
  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    if ($time != apb_free_time) begin
      @(negedge clk);
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom_range(7));
    #1;
    setup_status = model_status;
    if (pready !== 1'b0 || pslverr !== 1'b0) begin
      check(1'b0, $sformatf("PREADY or PSLVERR in the setup phase of %h", addr));
    end
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) begin
      check(1'b0, $sformatf("PREADY low in the access phase of %h", addr));
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel          = 1'b0;
    penable       = 1'b0;
    apb_free_time = $time;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] unused;
    bit          err;
    apb_xfer(1'b1, addr, data, strb, unused, err);
    if (err != expect_err) begin
      check(1'b0, $sformatf("write %h PSLVERR %0b, expected %0b", addr, err, expect_err));
    end
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    bit err;
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
    if (err != expect_err) begin
      check(1'b0, $sformatf("read %h PSLVERR %0b, expected %0b", addr, err, expect_err));
    end
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === expected, $sformatf("%s: read %h = %h, expected %h", what, addr, data, expected
          ));
  endtask

  // One event pulse, returning on the falling edge after it
  task automatic pulse(input logic [4:0] source);
    @(negedge clk);
    ev_manual[source] = 1'b1;
    @(negedge clk);
    ev_manual = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration outputs decoded from the register words
  // ---------------------------------------------------------------------------
  task automatic check_config(input string what);
    logic [31:0] word;
    bit          ok;
    ok = 1'b1;
    ok &= bf_cfg.max_iter == shadow[BF_LIMITS][5:0];
    ok &= bf_cfg.stall_limit == shadow[BF_LIMITS][13:8];
    for (int b = 0; b < 3; b++) begin
      ok &= bf_cfg.weight_bound[b] == shadow[BF_BOUND0+16'(4*b)][12:0];
    end
    for (int l = 0; l < 4; l++) begin
      word = shadow[BF_THRESH0+16'(4*l)];
      for (int c = 0; c < 3; c++) begin
        ok &= bf_cfg.thresh[l][c] == word[8*c+:3];
      end
    end
    ok &= ms_cfg.max_iter == shadow[MS_LIMITS][5:0];
    ok &= ms_cfg.offset == shadow[MS_LIMITS][12:8];
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int c = 0; c < 8; c++) begin
        word = shadow[LLR_T0_LO+16'(8*t+4*(c/4))];
        ok &= llr_tables[t][c] == word[8*(c%4)+:5];
      end
    end
    ok &= pre_cfg.erased_zeros == shadow[ERASED_ZEROS][15:0];
    ok &= seq_cfg.retry_count == shadow[RETRY_COUNT][3:0];
    for (int p = 0; p < 4; p++) begin
      for (int e = 0; e < 8; e++) begin
        word = shadow[RETRY_P0_LO+16'(8*p+4*(e/4))];
        ok &= seq_cfg.retry_offset[p][e] == word[8*(e%4)+:8];
      end
    end
    ok &= seq_cfg.soft_delta == shadow[SOFT_DELTA][7:0];
    ok &= seq_cfg.break_even == shadow[BREAK_EVEN][11:0];
    ok &= seq_cfg.host_limit == shadow[HOST_LIMIT][8:0];
    ok &= seq_cfg.patrol_cap == shadow[PATROL_CAP][8:0];
    ok &= seq_cfg.die_credits == shadow[DIE_CREDITS][2:0];
    ok &= seq_cfg.tick_prescale == shadow[TICK_PRESCALE][15:0];
    ok &= seq_cfg.deadline_default == shadow[DEADLINE_DEFAULT];
    ok &= seq_cfg.deadline_guard == shadow[DEADLINE_GUARD];
    ok &= rec_cfg.table_base == {shadow[REC_BASE_HI][7:0], shadow[REC_BASE_LO]};
    ok &= rec_cfg.block_bits == shadow[REC_BLOCK_BITS][4:0];
    for (int g = 0; g < STRIPE_GROUPS; g++) begin
      ok &= stripe_cfg[g].members[31:0] == shadow[STRIPE_G0_LO+16'(16*g)];
      ok &= stripe_cfg[g].members[63:32] == shadow[STRIPE_G0_LO+16'(16*g+4)];
      ok &= stripe_cfg[g].parity == shadow[STRIPE_G0_LO+16'(16*g+8)][5:0];
    end
    ok &= patrol_cfg.length == shadow[PATROL_CTRL][14:8];
    word = shadow[PATROL_PAGES];
    ok &= patrol_cfg.pages == ((word == 0) ? 13'd1 : word[12:0]);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      word = shadow[PATROL_LIST0+16'(4*i)];
      ok &= patrol_cfg.list[i].block == word[15:0] && patrol_cfg.list[i].die == word[21:16];
    end
    check(ok, $sformatf("configuration outputs match the register words (%s)", what));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    check(time_us == 0, "time_us is 0 after reset");
    expect_read(TIME_US, 32'h0, "TIME_US reset");
    foreach (regs[i]) begin
      if (regs[i].offset != TIME_US) begin
        expect_read(regs[i].offset, regs[i].access == ACC_WO ? 32'h0 : regs[i].reset, {
                    regs[i].name, " reset"});
      end
    end
    check(bf_cfg.max_iter == 6'd40 && bf_cfg.stall_limit == 6'd4, "bf_cfg limits reset");
    check(
        bf_cfg.weight_bound[0] == 13'd32 && bf_cfg.weight_bound[1] == 13'd256 &&
          bf_cfg.weight_bound[2] == 13'd1024,
        "bf_cfg weight bounds reset");
    check(
        bf_cfg.thresh[0][0] == 3 && bf_cfg.thresh[0][1] == 2 && bf_cfg.thresh[0][2] == 2 &&
          bf_cfg.thresh[1][0] == 3 && bf_cfg.thresh[1][1] == 2 && bf_cfg.thresh[1][2] == 2 &&
          bf_cfg.thresh[2][0] == 4 && bf_cfg.thresh[2][1] == 3 && bf_cfg.thresh[2][2] == 2 &&
          bf_cfg.thresh[3][0] == 4 && bf_cfg.thresh[3][1] == 3 && bf_cfg.thresh[3][2] == 2,
        "bf_cfg threshold table reset");
    check(ms_cfg.max_iter == 6'd20 && ms_cfg.offset == 5'd0, "ms_cfg reset");
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int c = 0; c < 8; c++) begin
        check(llr_tables[t][c] == 5'(LLR_RESET[c]), $sformatf(
              "LLR code %0d of table %0d reset", c, t));
      end
    end
    check(pre_cfg.erased_zeros == 16'd512, "pre_cfg erased zeros reset");
    for (int p = 0; p < 4; p++) begin
      for (int e = 0; e < 8; e++) begin
        check(seq_cfg.retry_offset[p][e] == 8'(-4 * (e + 1)), $sformatf(
              "retry offset %0d of page type %0d reset", e, p));
      end
    end
    check(seq_cfg.retry_count == 4'd8 && seq_cfg.soft_delta == 8'd4 && seq_cfg.break_even == 0,
          "seq_cfg ladder reset");
    check(seq_cfg.host_limit == 9'(NUM_JOBS - 4 * NUM_ACC), "seq_cfg host limit reset");
    check(seq_cfg.patrol_cap == 9'd8 && seq_cfg.die_credits == 3'd2, "seq_cfg job table reset");
    check(
        seq_cfg.tick_prescale == 16'd400 && seq_cfg.deadline_default == 32'd100000 &&
          seq_cfg.deadline_guard == 0,
        "seq_cfg deadline reset");
    check(rec_cfg.table_base == 0 && rec_cfg.block_bits == 5'd12, "rec_cfg reset");
    check(stripe_cfg == '0, "stripe_cfg reset");
    check(
        !patrol_cfg.start && !patrol_cfg.stop && patrol_cfg.length == 0 &&
          patrol_cfg.pages == 13'd256 && patrol_cfg.list == '0,
        "patrol_cfg reset");
    check(irq == 1'b0, "irq low after reset");
    check(!fw_rec.req_valid, "no record request after reset");
    check_config("reset");
  endtask

  task automatic test_rw();
    logic [31:0] value;
    logic [ 3:0] strb;
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW && regs[i].offset != REC_CMD &&
          regs[i].offset != TICK_PRESCALE) begin
        for (int round = 0; round < 4; round++) begin
          value = $urandom;
          strb  = (round == 0) ? 4'hF : 4'($urandom_range(15));
          apb_write(regs[i].offset, value, strb);
          expect_read(regs[i].offset, shadow[regs[i].offset], {regs[i].name, " read back"});
        end
      end
    end
    check_config("random writes");

    // Retry count above the table length
    apb_write(RETRY_COUNT, 32'hF);
    expect_read(RETRY_COUNT, 32'd8, "RETRY_COUNT of 15 stored as 8");
    apb_write(RETRY_COUNT, 32'h5);
    expect_read(RETRY_COUNT, 32'd5, "RETRY_COUNT of 5");

    // New value visible in the cycle after the access phase
    apb_write(BF_LIMITS, 32'h0000_0A11);
    check(bf_cfg.max_iter == 6'h11 && bf_cfg.stall_limit == 6'h0A,
          "bf_cfg follows BF_LIMITS in the cycle after the write");
    apb_write(MS_LIMITS, 32'hFFFF_E73F);
    check(ms_cfg.max_iter == 6'h3F && ms_cfg.offset == 5'h07,
          "ms_cfg follows MS_LIMITS in the cycle after the write, upper bits dropped");
    expect_read(MS_LIMITS, 32'h0000_073F, "MS_LIMITS reserved bits read as zero");
    apb_write(LLR_T0_LO + 16'(8 * 45 + 4), 32'hFF10_FFFF, 4'b0100);
    check(llr_tables[45][6] == 5'h10 && llr_tables[45][7] == shadow[LLR_T0_LO+16'(8*45+4)][28:24],
          "one strobed byte of LLR_T45_HI reaches code 6 of table 45, -16 stored as written");
    expect_read(LLR_T0_LO + 16'(8 * 45 + 4), shadow[LLR_T0_LO+16'(8*45+4)],
                "LLR_T45_HI upper bits of each byte read as zero");
    apb_write(RETRY_P0_LO + 16'h1C, 32'h8090_A0B0, 4'b0100);
    check(
        seq_cfg.retry_offset[3][6] == 8'h90 &&
          seq_cfg.retry_offset[3][7] == shadow[RETRY_P0_LO+16'h1C][31:24],
        "one strobed byte of RETRY_P3_HI reaches retry offset 6 of page type 3");
    check_config("directed writes");
  endtask

  task automatic test_ro();
    logic [31:0] previous;
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RO && regs[i].offset != TIME_US) begin
        apb_read(regs[i].offset, previous);
        apb_write(regs[i].offset, ~previous);
        expect_read(regs[i].offset, previous, {regs[i].name, " ignores writes"});
      end
    end
    apb_write(STAT_CTRL, 32'hFFFF_FFFE);
    expect_read(STAT_CTRL, 32'h0, "STAT_CTRL reads as zero");
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[$];
    logic [15:0] addr;
    logic [31:0] data;
    holes = '{
        16'h0014,
        16'h00FC,
        16'h0108,
        16'h01FC,
        16'h0210,
        16'h021C,
        16'h0240,
        16'h02FC,
        16'h0324,
        16'h03FC,
        16'h0410,
        16'h050C,
        16'h060C,
        16'h0624,
        16'h0720,
        16'h0804,
        16'h083C,
        16'h08B4,
        16'h08FC,
        16'h090C,
        16'h09FC,
        16'h0A0C,
        16'h0A1C,
        16'h0AFC,
        16'h0B00,
        16'h0FFC,
        16'h1200,
        16'h13FC,
        16'h17FC,
        16'h1900,
        16'h8000,
        16'hFFFC
    };
    for (int k = 0; k < 40; k++) begin
      addr = 16'($urandom);
      if (!mapped(addr)) begin
        holes.push_back(addr);
      end
    end
    foreach (holes[i]) begin
      apb_read(holes[i], data, 1'b1);
      check(data == 32'h0, $sformatf("unmapped read %h returns zero", holes[i]));
      apb_write(holes[i], $urandom, 4'hF, 1'b1);
    end
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW && regs[i].offset != REC_CMD) begin
        expect_read(regs[i].offset, shadow[regs[i].offset], {regs[i].name, " after unmapped"});
      end
    end
    // Low address bits select the same word
    expect_read(ERASED_ZEROS | 16'h3, shadow[ERASED_ZEROS], "byte address bits are ignored");
  endtask

  task automatic test_levels();
    logic [31:0] expected;
    for (int round = 0; round < 8; round++) begin
      ingress_stat = eu_ingress_stat_t'($urandom);
      seq_stat     = eu_seq_stat_t'({$urandom, $urandom, $urandom});
      out_stat     = eu_out_stat_t'($urandom);
      rec_stat     = eu_rec_stat_t'($urandom);
      xor_stat     = eu_xor_stat_t'($urandom);
      patrol_stat  = eu_patrol_stat_t'($urandom);
      @(posedge clk);
      expected = {
        9'd0,
        ingress_stat.free_rebuild,
        1'b0,
        ingress_stat.free_soft,
        1'b0,
        ingress_stat.free_normal
      };
      expect_read(FREE_SLOTS, expected, "FREE_SLOTS");
      expect_read(JOBS, {7'd0, seq_stat.jobs_recovering, 7'd0, seq_stat.jobs_used}, "JOBS");
      expect_read(SECTIONS_FREE, {29'd0, out_stat.sections_free}, "SECTIONS_FREE");
      expect_read(REC_STATE, {22'd0, rec_stat.flush_busy, rec_stat.busy, 3'd0, rec_stat.mshrs_used},
                  "REC_STATE");
      expect_read(DIE_IDLE_LO, seq_stat.die_idle[31:0], "DIE_IDLE_LO");
      expect_read(DIE_IDLE_HI, seq_stat.die_idle[63:32], "DIE_IDLE_HI");
      expect_read(DIE_CREDITS_OUT, {23'd0, seq_stat.die_credits_out}, "DIE_CREDITS_OUT");
      expect_read(REBUILD_STATE, {30'd0, xor_stat.acc_busy}, "REBUILD_STATE");
      expect_read(PATROL_STATUS, {patrol_stat.passes, 1'b0, patrol_stat.next, 7'd0, patrol_stat.busy
                  }, "PATROL_STATUS");
    end
  endtask

  task automatic read_counters(input string what);
    for (int n = 0; n < NUM_STATS; n++) begin
      expect_read(STAT_BASE + 16'(4 * n), model_count[n], $sformatf("STAT_%0d %s", n, what));
    end
  endtask

  task automatic test_counters();
    // Random pulses
    event_pct = 30;
    events_on = 1'b1;
    idle(500);
    events_on = 1'b0;
    idle(2);
    read_counters("after random events");

    // Events during register traffic
    events_on = 1'b1;
    for (int k = 0; k < 20; k++) begin
      apb_write(SOFT_DELTA, $urandom);
      apb_write(IRQ_STATUS, IRQ_ALL);
    end
    events_on = 1'b0;
    idle(2);
    read_counters("after events under traffic");

    // No counter shows through in another register
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW && regs[i].offset != REC_CMD) begin
        expect_read(regs[i].offset, shadow[regs[i].offset], {regs[i].name, " with counters set"});
      end
    end

    // A clear with bit 0 low does nothing, with bit 0 high clears every counter
    apb_write(STAT_CTRL, 32'hFFFF_FFFE);
    read_counters("after STAT_CTRL write of zero");
    apb_write(STAT_CTRL, 32'hFFFF_FFFF, 4'b1110);
    read_counters("after STAT_CTRL write without byte 0");
    apb_write(STAT_CTRL, 32'h1);
    for (int n = 0; n < NUM_STATS; n++) begin
      expect_read(STAT_BASE + 16'(4 * n), 32'h0, "counter after clear");
    end

    // An event in the cycle of the clear is not counted
    events_on = 1'b1;
    idle(30);
    events_on = 1'b0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = STAT_CTRL;
    pwdata  = 32'h1;
    pstrb   = 4'h1;
    @(negedge clk);
    penable   = 1'b1;
    ev_manual = '1;
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    ev_manual = '0;
    for (int n = 0; n < NUM_STATS; n++) begin
      expect_read(STAT_BASE + 16'(4 * n), 32'h0, "event in the clear cycle is not counted");
    end

    // Saturation from a preset near the top
    $assertoff;
    @(negedge clk);
    for (int n = 0; n < NUM_STATS; n++) begin
      model_count[n] = 32'hFFFF_FFFD;
    end
    force u_dut.u_stat.g_count[0].u_counter.count = 32'hFFFF_FFFD;
    force u_dut.u_stat.g_count[3].u_counter.count = 32'hFFFF_FFFD;
    force u_dut.u_stat.g_count[7].u_counter.count = 32'hFFFF_FFFD;
    force u_dut.u_stat.g_count[20].u_counter.count = 32'hFFFF_FFFD;
    force u_dut.u_stat.g_count[27].u_counter.count = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.u_stat.g_count[0].u_counter.count;
    release u_dut.u_stat.g_count[3].u_counter.count;
    release u_dut.u_stat.g_count[7].u_counter.count;
    release u_dut.u_stat.g_count[20].u_counter.count;
    release u_dut.u_stat.g_count[27].u_counter.count;
    @(posedge clk);
    @(posedge clk);
    $asserton;
    for (int n = 0; n < NUM_STATS; n++) begin
      if (!(n inside {0, 3, 7, 20, 27})) begin
        model_count[n] = 0;
      end
    end
    expect_read(STAT_BASE, 32'hFFFF_FFFD, "STAT_0 preset");
    event_pct = 50;
    events_on = 1'b1;
    idle(100);
    events_on = 1'b0;
    idle(2);
    read_counters("saturated");
    expect_read(STAT_BASE, 32'hFFFF_FFFF, "STAT_0 holds at the top");
    expect_read(STAT_BASE + 16'd12, 32'hFFFF_FFFF, "STAT_3 holds at the top");
    expect_read(STAT_BASE + 16'd80, 32'hFFFF_FFFF, "STAT_20 holds at the top");
    expect_read(STAT_BASE + 16'd108, 32'hFFFF_FFFF, "STAT_27 holds at the top");
    apb_write(STAT_CTRL, 32'h1);
    read_counters("cleared after saturation");
  endtask

  task automatic test_irq();
    logic [31:0] data;
    apb_write(IRQ_STATUS, IRQ_ALL);
    apb_write(IRQ_ENABLE, 32'h0);
    expect_read(IRQ_STATUS, 32'h0, "IRQ_STATUS clear");
    check(!irq, "irq low with status clear");

    // Each source sets its own bit
    for (int b = 0; b < NUM_IRQ_BITS; b++) begin
      if (IRQ_SOURCE[b] < 0) begin
        continue;
      end
      pulse(5'(IRQ_SOURCE[b]));
      expect_read(IRQ_STATUS, 32'(1) << b, $sformatf("IRQ_STATUS bit %0d from its event", b));
      check(!irq, $sformatf("irq stays low with bit %0d disabled", b));
      apb_write(IRQ_ENABLE, 32'(1) << b);
      check(irq, $sformatf("irq high with bit %0d enabled", b));
      apb_write(IRQ_STATUS, ~(32'(1) << b));
      expect_read(IRQ_STATUS, 32'(1) << b, "write of zeros leaves the bit");
      apb_write(IRQ_STATUS, 32'(1) << b);
      check(!irq, $sformatf("irq low after clearing bit %0d", b));
      expect_read(IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C");
    end

    // A W1C in the cycle of a new event keeps the bit
    apb_write(IRQ_ENABLE, IRQ_ALL);
    pulse(5'(IRQ_SOURCE[3]));
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IRQ_STATUS;
    pwdata  = IRQ_ALL;
    pstrb   = 4'hF;
    @(negedge clk);
    penable                  = 1'b1;
    ev_manual[IRQ_SOURCE[3]] = 1'b1;
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    ev_manual = '0;
    expect_read(IRQ_STATUS, 32'h8, "event in the clear cycle keeps MISCORRECTION");
    check(irq, "irq stays high after a clear that met an event");

    // Strobes limit the clear to the selected bytes
    pulse(5'(IRQ_SOURCE[8]));
    apb_write(IRQ_STATUS, IRQ_ALL, 4'b0001);
    expect_read(IRQ_STATUS, 32'h100, "W1C of byte 0 leaves ENC_LENGTH");
    apb_write(IRQ_STATUS, IRQ_ALL, 4'b0010);
    expect_read(IRQ_STATUS, 32'h0, "W1C of byte 1 clears ENC_LENGTH");

    // Random events with random enables
    event_pct = 2;
    events_on = 1'b1;
    for (int k = 0; k < 30; k++) begin
      apb_write(IRQ_ENABLE, $urandom);
      idle($urandom_range(10));
      apb_read(IRQ_STATUS, data);
      check(data == 32'(setup_status), "IRQ_STATUS under random events");
      apb_write(IRQ_STATUS, $urandom);
    end
    events_on = 1'b0;
    idle(2);
    expect_read(IRQ_STATUS, 32'(model_status), "IRQ_STATUS after random events");
    apb_write(IRQ_STATUS, IRQ_ALL);
    apb_write(IRQ_ENABLE, 32'h0);
  endtask

  task automatic wait_idle(input string what);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb_read(REC_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    check(!status[0] && status[31:2] == 0, $sformatf("firmware command %s ends", what));
  endtask

  task automatic fw_command(input logic [1:0] op, input logic [5:0] die, input logic [15:0] block,
                            input logic [31:0] record, input bit error);
    rec_op_e        expected_op;
    logic    [31:0] expected_rdata;
    logic    [31:0] status;
    logic    [21:0] key;
    int             logged;
    int             taken_before;
    string          what;
    expected_op = (op == 2'd0) ? REC_FW_READ : (op == 2'd1) ? REC_FW_WRITE :
                  (op == 2'd2) ? REC_RESET : REC_FLUSH;
    what = $sformatf("op %0d die %0d block %h", op, die, block);
    key = {die, block};
    apb_read(REC_RDATA, expected_rdata);
    if (op == 2'd0) begin
      expected_rdata = (record_mem.exists(key) && !error) ? record_mem[key] : 32'h0;
    end
    error_next = error;
    logged = fw_log.size();
    taken_before = taken_count;
    apb_write(REC_WDATA, record);
    apb_write(IRQ_STATUS, 32'(1) << FW_DONE_BIT);
    apb_write(REC_CMD, {block, 2'b00, die, 6'd0, op});
    apb_read(REC_STATUS, status);
    check(status[0] && status[31:2] == 0, {"REC_STATUS.BUSY after the command write ", what});
    wait_idle(what);
    check(fw_log.size() == logged + 1, {"one record request for ", what});
    check(taken_count == taken_before + 1, {"the cache took the request when BUSY cleared, ", what});
    if (fw_log.size() == logged + 1) begin
      check(fw_log[logged].op == expected_op, {"record request op for ", what});
      check(fw_log[logged].die == die && fw_log[logged].block == block, {
            "record request die and block for ", what});
      if (op == 2'd1) begin
        check(fw_log[logged].record == record, {"record request data for ", what});
      end
    end
    expect_read(REC_CMD, {block, 2'b00, die, 6'd0, op}, {"REC_CMD reads the command ", what});
    expect_read(REC_RDATA, expected_rdata, {"REC_RDATA after ", what});
    expect_read(REC_STATUS, {30'd0, error && (op == 2'd0 || op == 2'd3), 1'b0}, {
                "REC_STATUS error after ", what});
    expect_read(IRQ_STATUS, 32'(1) << FW_DONE_BIT, {"FW_DONE after ", what});
  endtask

  task automatic test_fw();
    logic [31:0] status;
    int          logged;
    ready_pct = 40;

    // Directed sequence on one block
    fw_command(2'd1, 6'd5, 16'h1234, 32'h0012_3A57, 1'b0);
    fw_command(2'd0, 6'd5, 16'h1234, 32'h0, 1'b0);
    fw_command(2'd2, 6'd5, 16'h1234, 32'hFFFF_FFFF, 1'b0);
    fw_command(2'd0, 6'd5, 16'h1234, 32'h0, 1'b0);
    fw_command(2'd3, 6'd0, 16'h0, 32'h0, 1'b0);
    fw_command(2'd3, 6'd0, 16'h0, 32'h0, 1'b1);
    fw_command(2'd1, 6'd63, 16'hFFFF, 32'hFFFF_FFFF, 1'b0);
    fw_command(2'd0, 6'd63, 16'hFFFF, 32'h0, 1'b1);
    fw_command(2'd0, 6'd63, 16'hFFFF, 32'h0, 1'b0);

    // Random commands
    for (int k = 0; k < 60; k++) begin
      ready_pct = $urandom_range(10, 100);
      fw_command(2'($urandom_range(3)), 6'($urandom_range(3)), 16'($urandom_range(7)), $urandom,
                 $urandom_range(4) == 0);
    end

    // A command write while busy is ignored
    ready_pct = 0;
    idle(2);
    logged = fw_log.size();
    apb_write(REC_WDATA, 32'hCAFE_0001);
    apb_write(REC_CMD, {16'h0042, 2'b00, 6'd9, 6'd0, 2'd1});
    apb_read(REC_STATUS, status);
    check(status[0] && status[31:2] == 0, "REC_STATUS.BUSY while the request waits");
    check(fw_rec.req_valid, "record request valid while the cache is not ready");
    apb_write(REC_WDATA, 32'h5555_5555);
    apb_write(REC_CMD, {16'h0077, 2'b00, 6'd3, 6'd0, 2'd2});
    expect_read(REC_CMD, {16'h0042, 2'b00, 6'd9, 6'd0, 2'd1}, "REC_CMD kept while busy");
    ready_pct = 100;
    wait_idle("write under a second command");
    idle(4);
    check(fw_log.size() == logged + 1, "one request for two command writes");
    if (fw_log.size() == logged + 1) begin
      check(
          fw_log[logged].op == REC_FW_WRITE && fw_log[logged].block == 16'h0042 &&
            fw_log[logged].record == 32'hCAFE_0001,
          "the first command and its data went out");
    end
    expect_read(REC_WDATA, 32'h5555_5555, "REC_WDATA written while busy");
    apb_write(REC_WDATA, 32'h0);
    apb_write(IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic measure_ticks(input logic [15:0] prescale);
    longint        last_change;
    logic   [31:0] last_time;
    int            period;
    int            intervals;
    bit            ok;
    apb_write(TICK_PRESCALE, {16'hFFFF, prescale});
    expect_read(TICK_PRESCALE, {16'd0, prescale}, "TICK_PRESCALE read back");
    period = (prescale == 0) ? 1 : int'(prescale);
    @(negedge clk);
    last_time = time_us;
    while (time_us == last_time) @(negedge clk);
    last_change = cycle;
    last_time   = time_us;
    ok          = 1'b1;
    intervals   = 0;
    while (intervals < 4) begin
      @(negedge clk);
      if (time_us != last_time) begin
        ok &= (time_us == last_time + 1) && (cycle - last_change == longint'(period));
        last_change = cycle;
        last_time   = time_us;
        intervals++;
      end else begin
        ok &= (cycle - last_change) < longint'(period);
      end
    end
    check(ok, $sformatf("time_us ticks every %0d cycles with prescaler %0d", period, prescale));
  endtask

  task automatic test_time();
    logic [31:0] previous;
    logic [31:0] data;
    measure_ticks(16'd0);
    measure_ticks(16'd1);
    measure_ticks(16'd2);
    measure_ticks(16'd7);
    measure_ticks(16'd400);
    previous = time_us;
    apb_read(TIME_US, data);
    check(data >= previous && data <= time_us, "TIME_US reads the counter");
    apb_write(TICK_PRESCALE, 32'd3);
    previous = time_us;
    apb_read(TIME_US, data);
    check(data >= previous && data <= time_us, "TIME_US reads the fast counter");
    previous = time_us;
    apb_write(TIME_US, 32'hFFFF_0000);
    check(time_us >= previous && time_us <= previous + 2, "a write to TIME_US has no effect");
    apb_write(TICK_PRESCALE, 32'hFFFF_FF00, 4'b0010);
    expect_read(TICK_PRESCALE, 32'h0000_FF03, "TICK_PRESCALE byte 1 write");
    apb_write(TICK_PRESCALE, 32'd400);
  endtask

  task automatic set_error(input logic write, input logic [5:0] die, input logic [15:0] block);
    @(negedge clk);
    error_write = write;
    error_die   = die;
    error_block = block;
  endtask

  task automatic test_record_error();
    logic [31:0] count_before;
    logic [31:0] count_after;

    // Write-back error, then a fetch error
    apb_read(STAT_BASE + 16'(4 * STAT_RECORD_ERROR), count_before);
    apb_write(IRQ_STATUS, IRQ_ALL);
    set_error(1'b1, 6'h2A, 16'hBEEF);
    pulse(5'(STAT_RECORD_ERROR));
    expect_read(REC_ERR_ADDR, 32'hBEEF_2A01, "REC_ERR_ADDR after a write-back error");
    expect_read(IRQ_STATUS, 32'h1 << IRQ_RECORD_ERROR,
                "IRQ_STATUS.RECORD_ERROR on a write-back error");
    apb_write(IRQ_STATUS, IRQ_ALL);
    set_error(1'b0, 6'h05, 16'h1234);
    pulse(5'(STAT_RECORD_ERROR));
    expect_read(REC_ERR_ADDR, 32'h1234_0500, "REC_ERR_ADDR after a fetch error");
    expect_read(IRQ_STATUS, 32'h1 << IRQ_RECORD_ERROR, "IRQ_STATUS.RECORD_ERROR on a fetch error");
    apb_read(STAT_BASE + 16'(4 * STAT_RECORD_ERROR), count_after);
    check(count_after == count_before + 2, "STAT_RECORD_ERROR counts write-back and fetch errors");

    // Fields change without a pulse
    set_error(1'b1, 6'h3F, 16'hFFFF);
    idle(4);
    expect_read(REC_ERR_ADDR, 32'h1234_0500, "REC_ERR_ADDR holds without an error pulse");

    // Random errors with random fields
    event_pct = 20;
    events_on = 1'b1;
    for (int k = 0; k < 200; k++) begin
      set_error(1'($urandom), 6'($urandom), 16'($urandom));
    end
    events_on = 1'b0;
    idle(2);
    expect_read(REC_ERR_ADDR, error_expected, "REC_ERR_ADDR after random errors");
    check(error_expected != 32'h1234_0500, "random errors replaced the captured block");
    apb_write(IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_patrol();
    int starts;
    int stops;

    // LENGTH and PAGES limits
    apb_write(PATROL_CTRL, 32'h0000_4000);
    expect_read(PATROL_CTRL, 32'h0000_4000, "PATROL_CTRL LENGTH of 64");
    apb_write(PATROL_CTRL, 32'h0000_4100);
    expect_read(PATROL_CTRL, 32'h0000_4000, "PATROL_CTRL LENGTH of 65 stored as 64");
    apb_write(PATROL_CTRL, 32'hFFFF_FF00);
    expect_read(PATROL_CTRL, 32'h0000_4000, "PATROL_CTRL LENGTH of 127 stored as 64");
    check(patrol_cfg.length == 7'd64, "patrol_cfg.length of 64");
    apb_write(PATROL_CTRL, 32'h0000_0500);
    check(patrol_cfg.length == 7'd5, "patrol_cfg.length follows in the cycle after the write");
    apb_write(PATROL_PAGES, 32'd4096);
    expect_read(PATROL_PAGES, 32'd4096, "PATROL_PAGES of 4,096");
    check(patrol_cfg.pages == 13'd4096, "patrol_cfg.pages of 4,096");
    apb_write(PATROL_PAGES, 32'd4097);
    expect_read(PATROL_PAGES, 32'd4096, "PATROL_PAGES of 4,097 stored as 4,096");
    apb_write(PATROL_PAGES, 32'hFFFF_FFFF);
    expect_read(PATROL_PAGES, 32'd4096, "PATROL_PAGES of 8,191 stored as 4,096");
    apb_write(PATROL_PAGES, 32'd0);
    expect_read(PATROL_PAGES, 32'd0, "PATROL_PAGES of 0 reads as written");
    check(patrol_cfg.pages == 13'd1, "PATROL_PAGES of 0 reaches eu_patrol as 1");
    apb_write(PATROL_PAGES, 32'd7);
    check(patrol_cfg.pages == 13'd7, "patrol_cfg.pages of 7");

    // START and STOP pulses, LENGTH kept by a write of byte 0 only
    starts = start_pulses;
    stops  = stop_pulses;
    apb_write(PATROL_CTRL, 32'h0000_0001, 4'b0001);
    check(patrol_cfg.start && !patrol_cfg.stop, "START pulse in the cycle after the write");
    @(negedge clk);
    check(!patrol_cfg.start, "START lasts one cycle");
    expect_read(PATROL_CTRL, 32'h0000_0500, "START reads as zero and LENGTH is kept");
    apb_write(PATROL_CTRL, 32'h0000_0002, 4'b0001);
    check(patrol_cfg.stop && !patrol_cfg.start, "STOP pulse in the cycle after the write");
    @(negedge clk);
    check(!patrol_cfg.stop, "STOP lasts one cycle");
    expect_read(PATROL_CTRL, 32'h0000_0500, "STOP reads as zero and LENGTH is kept");
    apb_write(PATROL_CTRL, 32'h0000_0C03);
    check(patrol_cfg.start && patrol_cfg.stop && patrol_cfg.length == 7'd12,
          "START, STOP and LENGTH from one write");
    apb_write(PATROL_CTRL, 32'h0000_0803, 4'b0010);
    check(!patrol_cfg.start && !patrol_cfg.stop && patrol_cfg.length == 7'd8,
          "no pulse without byte 0");
    apb_write(PATROL_CTRL, 32'h0000_08FC);
    check(!patrol_cfg.start && !patrol_cfg.stop, "no pulse from bits 7 to 2");
    expect_read(PATROL_CTRL, 32'h0000_0800, "PATROL_CTRL after a write of bits 7 to 2");
    check(!patrol_cfg.start && !patrol_cfg.stop, "no pulse from a read");

    // START while a pass runs is passed on
    patrol_stat = '{busy: 1'b1, next: 7'd3, passes: 16'd9};
    apb_write(PATROL_CTRL, 32'h0000_0801);
    check(patrol_cfg.start, "START while PATROL_STATUS.BUSY is passed on");
    expect_read(PATROL_STATUS, 32'h0009_0301, "PATROL_STATUS while a pass runs");
    patrol_stat = '0;
    check(start_pulses == starts + 3 && stop_pulses == stops + 2, $sformatf(
          "START and STOP pulses counted %0d and %0d", start_pulses - starts, stop_pulses - stops));

    // Random control writes, pulses checked in every cycle by the monitor
    for (int k = 0; k < 40; k++) begin
      apb_write(PATROL_CTRL, $urandom, 4'($urandom_range(15)));
      expect_read(PATROL_CTRL, shadow[PATROL_CTRL], "PATROL_CTRL after a random write");
    end

    // List entries reach their own slots
    apb_write(PATROL_LIST0 + 16'(4 * 63), 32'hFFFF_FFFF);
    expect_read(PATROL_LIST0 + 16'(4 * 63), 32'h003F_FFFF, "PATROL_LIST_63 reserved bits");
    check(patrol_cfg.list[63].die == 6'h3F && patrol_cfg.list[63].block == 16'hFFFF,
          "PATROL_LIST_63 reaches list entry 63");
    apb_write(PATROL_LIST0, 32'h0015_BEEF);
    apb_write(PATROL_LIST0, 32'h002A_0000, 4'b0100);
    check(patrol_cfg.list[0].die == 6'h2A && patrol_cfg.list[0].block == 16'hBEEF,
          "a strobed write of byte 2 changes only the die of entry 0");
    check_config("patrol");
  endtask

  task automatic test_stripe();
    logic [15:0] base;
    for (int g = 0; g < STRIPE_GROUPS; g++) begin
      base = STRIPE_G0_LO + 16'(16 * g);
      apb_write(base, 32'(1) << g);
      apb_write(base + 16'd4, 32'h8000_0000 >> g);
      apb_write(base + 16'd8, 32'(g + 40));
    end
    for (int g = 0; g < STRIPE_GROUPS; g++) begin
      check(
          stripe_cfg[g].members == {32'h8000_0000 >> g, 32'(1) << g} &&
            stripe_cfg[g].parity == 6'(g + 40),
          $sformatf("stripe group %0d", g));
    end
    apb_write(STRIPE_G0_LO + 16'h00F8, 32'hFFFF_FFC5);
    expect_read(STRIPE_G0_LO + 16'h00F8, 32'h0000_0005, "STRIPE_G15_PARITY reserved bits");
    check(stripe_cfg[15].parity == 6'h05, "STRIPE_G15_PARITY reaches group 15");
    apb_write(STRIPE_G0_LO + 16'h0034, 32'h00AB_0000, 4'b0100);
    check(stripe_cfg[3].members[55:48] == 8'hAB && stripe_cfg[3].members[47:32] == 16'h0,
          "a strobed write of byte 2 of STRIPE_G3_HI reaches dies 48 to 55");
    check_config("stripe groups");
  endtask

  // Each new event reaches its own counter, and only pass_done and the rebuild
  // guard failure set an interrupt
  task automatic test_rebuild_events();
    apb_write(IRQ_STATUS, IRQ_ALL);
    for (int n = 21; n < NUM_STATS; n++) begin
      apb_write(STAT_CTRL, 32'h1);
      pulse(5'(n));
      idle(1);
      for (int m = 0; m < NUM_STATS; m++) begin
        expect_read(STAT_BASE + 16'(4 * m), (m == n) ? 32'd1 : 32'd0, $sformatf(
                    "STAT_%0d after one event %0d", m, n));
      end
      expect_read(
          IRQ_STATUS,
          (n == 27) ? 32'(1) << PATROL_DONE_BIT : (n == 28) ? 32'(1) << REBUILD_GUARD_BIT : 32'h0,
          $sformatf("IRQ_STATUS after one event %0d", n));
      apb_write(IRQ_STATUS, IRQ_ALL);
    end
    apb_write(STAT_CTRL, 32'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    passed         = 0;
    failed         = 0;
    taken_count    = 0;
    cycle          = 0;
    irq_mismatch   = 0;
    irq_samples    = 0;
    events_on      = 1'b0;
    event_pct      = 0;
    ev_manual      = '0;
    error_write    = 1'b0;
    error_die      = '0;
    error_block    = '0;
    apb_free_time  = 0;
    ready_pct      = 50;
    error_next     = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    ingress_stat   = '0;
    seq_stat       = '0;
    out_stat       = '0;
    rec_stat       = '0;
    xor_stat       = '0;
    patrol_stat    = '0;
    pulse_mismatch = 0;
    start_pulses   = 0;
    stop_pulses    = 0;
    build_map();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset();
    test_rw();
    test_ro();
    test_unmapped();
    test_levels();
    test_counters();
    test_irq();
    test_fw();
    test_time();
    test_record_error();
    test_patrol();
    test_stripe();
    test_rebuild_events();

    check(irq_mismatch == 0 && irq_samples > 1000, $sformatf(
          "irq matched the enabled status bits in %0d of %0d cycles",
          irq_samples - irq_mismatch,
          irq_samples
          ));
    check(pulse_mismatch == 0 && start_pulses > 10 && stop_pulses > 10, $sformatf(
          "START and STOP matched the PATROL_CTRL writes (%0d mismatches, %0d and %0d pulses)",
          pulse_mismatch,
          start_pulses,
          stop_pulses
          ));

    `EU_UNIT_SUMMARY("tb_regs", passed, failed)
  end

endmodule
