// =============================================================================
// eu_regs_info.sv : identity, build parameters and status levels
// =============================================================================

module eu_regs_info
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
    parameter int NUM_SECTIONS  = 4
) (
    // A read-only group ignores the write fields of the bus.
    // verilator lint_off UNUSEDSIGNAL
    input  eu_regs_bus_t                      bus,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              hit,
    output logic             [APB_DATA_W-1:0] rdata,
    input  eu_ingress_stat_t                  ingress_stat,
    input  eu_seq_stat_t                      seq_stat,
    input  eu_out_stat_t                      out_stat,
    input  eu_rec_stat_t                      rec_stat,
    input  eu_xor_stat_t                      xor_stat
);

  localparam int HALF_DIES = MAX_DIES / 2;

  localparam logic [APB_DATA_W-1:0] BUILD_UNITS = {
    8'(NUM_SECTIONS), 8'(NUM_ACC), 8'(NUM_MS), 8'(NUM_BF)
  };
  localparam logic [APB_DATA_W-1:0] BUILD_JOBS = {16'(NUM_DIES), 16'(NUM_JOBS)};
  localparam logic [APB_DATA_W-1:0] BUILD_SLOTS = {
    8'd0, 8'(REBUILD_SLOTS), 8'(SOFT_SLOTS), 8'(NORMAL_SLOTS)
  };
  localparam logic [APB_DATA_W-1:0] BUILD_RECORDS = {16'd0, 16'(REC_ENTRIES)};

  logic [APB_DATA_W-1:0] value;

  // Read decode
  always_comb begin
    hit   = 1'b1;
    value = '0;
    case (bus.offset)
      ID_OFFSET:            value = ID_VALUE;
      BUILD_UNITS_OFFSET:   value = BUILD_UNITS;
      BUILD_JOBS_OFFSET:    value = BUILD_JOBS;
      BUILD_SLOTS_OFFSET:   value = BUILD_SLOTS;
      BUILD_RECORDS_OFFSET: value = BUILD_RECORDS;
      FREE_SLOTS_OFFSET: begin
        value[6:0]               = ingress_stat.free_normal;
        value[SLOTS_SOFT_LSB+:7] = ingress_stat.free_soft;
        value[SLOTS_REB_LSB+:7]  = ingress_stat.free_rebuild;
      end
      JOBS_OFFSET: begin
        value[JOB_W:0]                 = seq_stat.jobs_used;
        value[JOBS_RECOV_LSB+:JOB_W+1] = seq_stat.jobs_recovering;
      end
      SECTIONS_OFFSET:      value[2:0] = out_stat.sections_free;
      REC_STATE_OFFSET: begin
        value[4:0]           = rec_stat.mshrs_used;
        value[REC_BUSY_BIT]  = rec_stat.busy;
        value[REC_FLUSH_BIT] = rec_stat.flush_busy;
      end
      DIE_IDLE_LO_OFFSET:   value = seq_stat.die_idle[HALF_DIES-1:0];
      DIE_IDLE_HI_OFFSET:   value = seq_stat.die_idle[MAX_DIES-1:HALF_DIES];
      CREDITS_OUT_OFFSET:   value[8:0] = seq_stat.die_credits_out;
      REBUILD_STATE_OFFSET: value[1:0] = xor_stat.acc_busy;
      default:              hit = 1'b0;
    endcase
  end

  assign rdata = value;

endmodule
