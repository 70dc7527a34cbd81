// =============================================================================
// eu_regs.sv : APB4 register file, interrupts and statistics
// =============================================================================

module eu_regs
  import eu_pkg::*;
  import eu_regs_pkg::*;
#(
    parameter int NUM_BF        = 4,
    parameter int NUM_MS        = 2,
    parameter int NUM_JOBS      = 256,
    parameter int NORMAL_SLOTS  = 48,
    parameter int SOFT_SLOTS    = 8,
    parameter int REBUILD_SLOTS = 8,
    parameter int NUM_ACC       = 2,
    parameter int REC_ENTRIES   = 2048,
    parameter int NUM_DIES      = 64,
    parameter int NUM_SECTIONS  = 4,
    // The cursor count is not reported by any register.
    // verilator lint_off UNUSEDPARAM
    parameter int NUM_CURSORS   = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    // Protection is ignored by the register file.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Configuration
    output eu_bf_cfg_t                      bf_cfg,
    output eu_ms_cfg_t                      ms_cfg,
    output eu_llr_tables_t                  llr_tables,
    output eu_stripe_cfg_t                  stripe_cfg,
    output eu_patrol_cfg_t                  patrol_cfg,
    output eu_pre_cfg_t                     pre_cfg,
    output eu_seq_cfg_t                     seq_cfg,
    output eu_rec_cfg_t                     rec_cfg,
    output logic           [DEADLINE_W-1:0] time_us,

    // Firmware record commands
    eu_rec_if.fw_client fw_rec,

    // Events and status
    input eu_ingress_evt_t  ingress_evt,
    input eu_out_evt_t      out_evt,
    input eu_seq_evt_t      seq_evt,
    input eu_rec_evt_t      rec_evt,
    input eu_enc_evt_t      enc_evt,
    input eu_xor_evt_t      xor_evt,
    input eu_patrol_evt_t   patrol_evt,
    input eu_ingress_stat_t ingress_stat,
    input eu_seq_stat_t     seq_stat,
    input eu_out_stat_t     out_stat,
    input eu_rec_stat_t     rec_stat,
    input eu_xor_stat_t     xor_stat,
    input eu_patrol_stat_t  patrol_stat
);

  eu_regs_bus_t                  bus;
  logic                          mapped;
  logic         [APB_DATA_W-1:0] rdata;

  logic                          info_hit;
  logic                          irq_hit;
  logic                          cfg_hit;
  logic                          rec_hit;
  logic                          stat_hit;
  logic                          soft_hit;
  logic                          stripe_hit;
  logic                          patrol_hit;
  logic         [APB_DATA_W-1:0] info_rdata;
  logic         [APB_DATA_W-1:0] irq_rdata;
  logic         [APB_DATA_W-1:0] cfg_rdata;
  logic         [APB_DATA_W-1:0] rec_rdata;
  logic         [APB_DATA_W-1:0] stat_rdata;
  logic         [APB_DATA_W-1:0] soft_rdata;
  logic         [APB_DATA_W-1:0] stripe_rdata;
  logic         [APB_DATA_W-1:0] patrol_rdata;

  logic         [  NUM_IRQS-1:0] irq_events;
  logic         [NUM_COUNTS-1:0] count_events;
  logic                          fw_done;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  eu_regs_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .bus    (bus),
      .mapped (mapped),
      .rdata  (rdata)
  );

  // Every group returns zero outside its own words
  assign mapped = info_hit || irq_hit || cfg_hit || soft_hit || rec_hit || stat_hit ||
      stripe_hit || patrol_hit;
  assign rdata = info_rdata | irq_rdata | cfg_rdata | soft_rdata | rec_rdata | stat_rdata |
      stripe_rdata | patrol_rdata;

  // ---------------------------------------------------------------------------
  // Identity, build and status levels
  // ---------------------------------------------------------------------------
  eu_regs_info #(
      .NUM_BF       (NUM_BF),
      .NUM_MS       (NUM_MS),
      .NUM_JOBS     (NUM_JOBS),
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS),
      .NUM_ACC      (NUM_ACC),
      .REC_ENTRIES  (REC_ENTRIES),
      .NUM_DIES     (NUM_DIES),
      .NUM_SECTIONS (NUM_SECTIONS)
  ) u_info (
      .bus         (bus),
      .hit         (info_hit),
      .rdata       (info_rdata),
      .ingress_stat(ingress_stat),
      .seq_stat    (seq_stat),
      .out_stat    (out_stat),
      .rec_stat    (rec_stat),
      .xor_stat    (xor_stat)
  );

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  assign irq_events[IRQ_PROTOCOL_ERROR] = ingress_evt.protocol_error;
  assign irq_events[IRQ_READ_FAIL]      = ingress_evt.read_fail;
  assign irq_events[IRQ_LATE_PLANE]     = ingress_evt.late_plane;
  assign irq_events[IRQ_MISCORRECTION]  = out_evt.miscorrection;
  assign irq_events[IRQ_DUP_CLAIM]      = out_evt.dup_claim;
  assign irq_events[IRQ_UNCORRECTABLE]  = seq_evt.uncorrectable;
  assign irq_events[IRQ_DEADLINE]       = seq_evt.deadline;
  assign irq_events[IRQ_RECORD_ERROR]   = rec_evt.record_error;
  assign irq_events[IRQ_ENC_LENGTH]     = enc_evt.length_error;
  assign irq_events[IRQ_FW_DONE]        = fw_done;
  assign irq_events[IRQ_PATROL_DONE]    = patrol_evt.pass_done;
  assign irq_events[IRQ_REBUILD_GUARD]  = out_evt.rebuild_guard;

  eu_regs_irq u_irq (
      .clk   (clk),
      .rst_n (rst_n),
      .bus   (bus),
      .hit   (irq_hit),
      .rdata (irq_rdata),
      .events(irq_events),
      .irq   (irq)
  );

  // ---------------------------------------------------------------------------
  // Configuration and time
  // ---------------------------------------------------------------------------
  eu_regs_cfg #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_ACC (NUM_ACC)
  ) u_cfg (
      .clk    (clk),
      .rst_n  (rst_n),
      .bus    (bus),
      .hit    (cfg_hit),
      .rdata  (cfg_rdata),
      .time_us(time_us),
      .bf_cfg (bf_cfg),
      .pre_cfg(pre_cfg),
      .seq_cfg(seq_cfg)
  );

  eu_regs_soft u_soft (
      .clk       (clk),
      .rst_n     (rst_n),
      .bus       (bus),
      .hit       (soft_hit),
      .rdata     (soft_rdata),
      .ms_cfg    (ms_cfg),
      .llr_tables(llr_tables)
  );

  eu_regs_time u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick_prescale(seq_cfg.tick_prescale),
      .time_us      (time_us)
  );

  // ---------------------------------------------------------------------------
  // Stripe groups and patrol
  // ---------------------------------------------------------------------------
  eu_regs_stripe u_stripe (
      .clk       (clk),
      .rst_n     (rst_n),
      .bus       (bus),
      .hit       (stripe_hit),
      .rdata     (stripe_rdata),
      .stripe_cfg(stripe_cfg)
  );

  eu_regs_patrol u_patrol (
      .clk        (clk),
      .rst_n      (rst_n),
      .bus        (bus),
      .hit        (patrol_hit),
      .rdata      (patrol_rdata),
      .patrol_cfg (patrol_cfg),
      .patrol_stat(patrol_stat)
  );

  // ---------------------------------------------------------------------------
  // Record table
  // ---------------------------------------------------------------------------
  eu_regs_rec u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .bus           (bus),
      .hit           (rec_hit),
      .rdata         (rec_rdata),
      .rec_cfg       (rec_cfg),
      .error_valid   (rec_evt.record_error),
      .error_write_in(rec_evt.error_write),
      .error_die_in  (rec_evt.error_die),
      .error_block_in(rec_evt.error_block),
      .done          (fw_done),
      .fw_rec        (fw_rec)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  assign count_events[STAT_PROTOCOL_ERROR] = ingress_evt.protocol_error;
  assign count_events[STAT_READ_FAIL]      = ingress_evt.read_fail;
  assign count_events[STAT_LATE_PLANE]     = ingress_evt.late_plane;
  assign count_events[STAT_PLANE_STORED]   = ingress_evt.plane_stored;
  assign count_events[STAT_CPL_CLEAN]      = out_evt.cpl_clean;
  assign count_events[STAT_CPL_CORRECTED]  = out_evt.cpl_corrected;
  assign count_events[STAT_CPL_STATUS]     = out_evt.cpl_status;
  assign count_events[STAT_MISCORRECTION]  = out_evt.miscorrection;
  assign count_events[STAT_DUP_CLAIM]      = out_evt.dup_claim;
  assign count_events[STAT_DEC_FAIL]       = out_evt.dec_fail;
  assign count_events[STAT_ACCEPTED]       = seq_evt.accepted;
  assign count_events[STAT_RETRY]          = seq_evt.retry;
  assign count_events[STAT_UNCORRECTABLE]  = seq_evt.uncorrectable;
  assign count_events[STAT_DEADLINE]       = seq_evt.deadline;
  assign count_events[STAT_ERASED]         = seq_evt.erased;
  assign count_events[STAT_REC_HIT]        = rec_evt.hit;
  assign count_events[STAT_REC_MISS]       = rec_evt.miss;
  assign count_events[STAT_REC_WRITEBACK]  = rec_evt.writeback;
  assign count_events[STAT_RECORD_ERROR]   = rec_evt.record_error;
  assign count_events[STAT_ENC_DONE]       = enc_evt.done;
  assign count_events[STAT_ENC_LENGTH]     = enc_evt.length_error;
  assign count_events[STAT_REBUILD_START]  = xor_evt.started;
  assign count_events[STAT_REBUILT]        = xor_evt.rebuilt;
  assign count_events[STAT_REBUILD_FAIL]   = xor_evt.failed;
  assign count_events[STAT_MEMBER]         = xor_evt.member;
  assign count_events[STAT_PATROL_READ]    = patrol_evt.read;
  assign count_events[STAT_PATROL_BLOCK]   = patrol_evt.block_done;
  assign count_events[STAT_PATROL_PASS]    = patrol_evt.pass_done;
  assign count_events[STAT_REBUILD_GUARD]  = out_evt.rebuild_guard;

  eu_regs_stat u_stat (
      .clk   (clk),
      .rst_n (rst_n),
      .bus   (bus),
      .hit   (stat_hit),
      .rdata (stat_rdata),
      .events(count_events)
  );

endmodule
