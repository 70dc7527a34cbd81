// =============================================================================
// eu_regs_pkg.sv : register offsets, fields and bus type
// =============================================================================

package eu_regs_pkg;
  import eu_pkg::*;

  // ---------------------------------------------------------------------------
  // Register bus from the APB slave to the register groups
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  wr;
    logic [APB_ADDR_W-1:0] offset;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } eu_regs_bus_t;

  // ---------------------------------------------------------------------------
  // Byte offsets
  // ---------------------------------------------------------------------------
  // Identity and build
  localparam logic [APB_ADDR_W-1:0] ID_OFFSET = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] BUILD_UNITS_OFFSET = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] BUILD_JOBS_OFFSET = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] BUILD_SLOTS_OFFSET = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] BUILD_RECORDS_OFFSET = 16'h0010;

  // Interrupts
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_OFFSET = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_OFFSET = 16'h0104;

  // Ladder
  localparam logic [APB_ADDR_W-1:0] RETRY_COUNT_OFFSET = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] SOFT_DELTA_OFFSET = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] BREAK_EVEN_OFFSET = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] ERASED_ZEROS_OFFSET = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] RETRY_TABLE_OFFSET = 16'h0220;

  // Bit-flipping decoder
  localparam logic [APB_ADDR_W-1:0] BF_LIMITS_OFFSET = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] BF_BOUND_OFFSET = 16'h0304;
  localparam logic [APB_ADDR_W-1:0] BF_THRESH_OFFSET = 16'h0310;

  // Min-sum decoder and LLR tables
  localparam logic [APB_ADDR_W-1:0] MS_LIMITS_OFFSET = 16'h0320;
  localparam logic [APB_ADDR_W-1:0] LLR_TABLE_OFFSET = 16'h1000;

  // Deadlines
  localparam logic [APB_ADDR_W-1:0] TICK_PRESCALE_OFFSET = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] DEADLINE_DEF_OFFSET = 16'h0404;
  localparam logic [APB_ADDR_W-1:0] DEADLINE_GRD_OFFSET = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] TIME_US_OFFSET = 16'h040C;

  // Job table
  localparam logic [APB_ADDR_W-1:0] HOST_LIMIT_OFFSET = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] PATROL_CAP_OFFSET = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] DIE_CREDITS_OFFSET = 16'h0508;

  // Record table
  localparam logic [APB_ADDR_W-1:0] REC_BASE_LO_OFFSET = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] REC_BASE_HI_OFFSET = 16'h0604;
  localparam logic [APB_ADDR_W-1:0] REC_BLOCK_OFFSET = 16'h0608;
  localparam logic [APB_ADDR_W-1:0] REC_CMD_OFFSET = 16'h0610;
  localparam logic [APB_ADDR_W-1:0] REC_WDATA_OFFSET = 16'h0614;
  localparam logic [APB_ADDR_W-1:0] REC_STATUS_OFFSET = 16'h0618;
  localparam logic [APB_ADDR_W-1:0] REC_RDATA_OFFSET = 16'h061C;
  localparam logic [APB_ADDR_W-1:0] REC_ERR_ADDR_OFFSET = 16'h0620;

  // Status levels
  localparam logic [APB_ADDR_W-1:0] FREE_SLOTS_OFFSET = 16'h0700;
  localparam logic [APB_ADDR_W-1:0] JOBS_OFFSET = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] SECTIONS_OFFSET = 16'h0708;
  localparam logic [APB_ADDR_W-1:0] REC_STATE_OFFSET = 16'h070C;
  localparam logic [APB_ADDR_W-1:0] DIE_IDLE_LO_OFFSET = 16'h0710;
  localparam logic [APB_ADDR_W-1:0] DIE_IDLE_HI_OFFSET = 16'h0714;
  localparam logic [APB_ADDR_W-1:0] CREDITS_OUT_OFFSET = 16'h0718;
  localparam logic [APB_ADDR_W-1:0] REBUILD_STATE_OFFSET = 16'h071C;

  // Statistics
  localparam logic [APB_ADDR_W-1:0] STAT_CTRL_OFFSET = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] STAT_COUNT_OFFSET = 16'h0840;

  // Patrol
  localparam logic [APB_ADDR_W-1:0] PATROL_CTRL_OFFSET = 16'h0900;
  localparam logic [APB_ADDR_W-1:0] PATROL_PAGES_OFFSET = 16'h0904;
  localparam logic [APB_ADDR_W-1:0] PATROL_STATUS_OFFSET = 16'h0908;
  localparam logic [APB_ADDR_W-1:0] PATROL_LIST_OFFSET = 16'h1800;

  // Stripe groups
  localparam logic [APB_ADDR_W-1:0] STRIPE_OFFSET = 16'h0A00;

  // ---------------------------------------------------------------------------
  // Table sizes
  // ---------------------------------------------------------------------------
  localparam int RETRY_WORDS = NUM_PTYPES * MAX_RETRIES / 4;
  localparam int NUM_BOUNDS = BF_LEVELS - 1;
  localparam int NUM_IRQS = 12;
  localparam int NUM_COUNTS = 29;
  localparam int COUNT_W = 32;
  localparam int LLR_WORDS = 2 * LLR_TABLES;
  localparam int LLR_WORD_IDX_W = $clog2(LLR_WORDS);
  localparam int LLR_SPAN_LSB = LLR_WORD_IDX_W + 2;
  localparam int LIST_SPAN_LSB = LIST_IDX_W + 2;
  localparam int STAT_PAGE_LSB = 8;
  localparam int STRIPE_WORD_W = 2;
  localparam int STRIPE_SPAN_LSB = GROUP_W + STRIPE_WORD_W + 2;

  typedef logic [NUM_BOUNDS-1:0][WEIGHT_W-1:0] bound_table_t;
  typedef logic [BF_LEVELS-1:0][BF_DEGREES-1:0][THRESH_W-1:0] thresh_table_t;
  typedef logic [NUM_PTYPES-1:0][MAX_RETRIES-1:0][OFFSET_W-1:0] retry_offsets_t;
  typedef logic [LLR_CODES-1:0][LLR_W-1:0] llr_table_t;

  // ---------------------------------------------------------------------------
  // Interrupt status bits
  // ---------------------------------------------------------------------------
  localparam int IRQ_PROTOCOL_ERROR = 0;
  localparam int IRQ_READ_FAIL = 1;
  localparam int IRQ_LATE_PLANE = 2;
  localparam int IRQ_MISCORRECTION = 3;
  localparam int IRQ_DUP_CLAIM = 4;
  localparam int IRQ_UNCORRECTABLE = 5;
  localparam int IRQ_DEADLINE = 6;
  localparam int IRQ_RECORD_ERROR = 7;
  localparam int IRQ_ENC_LENGTH = 8;
  localparam int IRQ_FW_DONE = 9;
  localparam int IRQ_PATROL_DONE = 10;
  localparam int IRQ_REBUILD_GUARD = 11;

  // ---------------------------------------------------------------------------
  // Statistics counters, in address order
  // ---------------------------------------------------------------------------
  localparam int STAT_PROTOCOL_ERROR = 0;
  localparam int STAT_READ_FAIL = 1;
  localparam int STAT_LATE_PLANE = 2;
  localparam int STAT_PLANE_STORED = 3;
  localparam int STAT_CPL_CLEAN = 4;
  localparam int STAT_CPL_CORRECTED = 5;
  localparam int STAT_CPL_STATUS = 6;
  localparam int STAT_MISCORRECTION = 7;
  localparam int STAT_DUP_CLAIM = 8;
  localparam int STAT_DEC_FAIL = 9;
  localparam int STAT_ACCEPTED = 10;
  localparam int STAT_RETRY = 11;
  localparam int STAT_UNCORRECTABLE = 12;
  localparam int STAT_DEADLINE = 13;
  localparam int STAT_ERASED = 14;
  localparam int STAT_REC_HIT = 15;
  localparam int STAT_REC_MISS = 16;
  localparam int STAT_REC_WRITEBACK = 17;
  localparam int STAT_RECORD_ERROR = 18;
  localparam int STAT_ENC_DONE = 19;
  localparam int STAT_ENC_LENGTH = 20;
  localparam int STAT_REBUILD_START = 21;
  localparam int STAT_REBUILT = 22;
  localparam int STAT_REBUILD_FAIL = 23;
  localparam int STAT_MEMBER = 24;
  localparam int STAT_PATROL_READ = 25;
  localparam int STAT_PATROL_BLOCK = 26;
  localparam int STAT_PATROL_PASS = 27;
  localparam int STAT_REBUILD_GUARD = 28;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int BF_STALL_LSB = 8;
  localparam int THRESH_STRIDE = 8;
  localparam int MS_OFFSET_LSB = 8;
  localparam int LLR_STRIDE = 8;
  localparam int REC_CMD_DIE_LSB = 8;
  localparam int REC_CMD_BLK_LSB = 16;
  localparam int REC_ERR_BIT = 1;
  localparam int REC_ERR_DIE_LSB = 8;
  localparam int REC_ERR_BLK_LSB = 16;
  localparam int SLOTS_SOFT_LSB = 8;
  localparam int SLOTS_REB_LSB = 16;
  localparam int JOBS_RECOV_LSB = 16;
  localparam int REC_BUSY_BIT = 8;
  localparam int REC_FLUSH_BIT = 9;
  localparam int BASE_LO_W = 32;
  localparam int PATROL_START_BIT = 0;
  localparam int PATROL_STOP_BIT = 1;
  localparam int PATROL_LENGTH_LSB = 8;
  localparam int PATROL_NEXT_LSB = 8;
  localparam int PATROL_PASSES_LSB = 16;
  localparam int PATROL_DIE_LSB = 16;

  // Words of a stripe group
  localparam logic [STRIPE_WORD_W-1:0] STRIPE_LO_WORD = 2'd0;
  localparam logic [STRIPE_WORD_W-1:0] STRIPE_HI_WORD = 2'd1;
  localparam logic [STRIPE_WORD_W-1:0] STRIPE_PARITY_WORD = 2'd2;

  // Firmware record command codes
  typedef enum logic [1:0] {
    FW_OP_READ  = 2'd0,
    FW_OP_WRITE = 2'd1,
    FW_OP_RESET = 2'd2,
    FW_OP_FLUSH = 2'd3
  } fw_op_e;

  // ---------------------------------------------------------------------------
  // Identity
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4555_4C44;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [RETRY_W-1:0] RETRY_COUNT_RESET = 4'd8;
  localparam logic [OFFSET_W-1:0] SOFT_DELTA_RESET = 8'd4;
  localparam logic [ERRCNT_W-1:0] BREAK_EVEN_RESET = '0;
  localparam logic [ZCOUNT_W-1:0] ERASED_ZEROS_RESET = 16'd512;
  localparam logic [ITER_W-1:0] MAX_ITER_RESET = 6'd40;
  localparam logic [ITER_W-1:0] STALL_LIMIT_RESET = 6'd4;
  localparam logic [ITER_W-1:0] MS_MAX_ITER_RESET = 6'd20;
  localparam logic [MSG_MAG_W-1:0] MS_OFFSET_RESET = 5'd0;
  localparam logic [JOB_W:0] PATROL_CAP_RESET = 9'd8;
  localparam logic [2:0] DIE_CREDITS_RESET = 3'd2;
  localparam logic [15:0] PRESCALE_RESET = 16'd400;
  localparam logic [DEADLINE_W-1:0] DEADLINE_RESET = 32'd100_000;
  localparam logic [4:0] BLOCK_BITS_RESET = 5'd12;
  localparam logic [PAGE_W:0] PATROL_PAGES_RESET = 13'd256;

  // Entry e of every page type resets to -4 (e + 1)
  localparam logic [APB_DATA_W-1:0] RETRY_LO_RESET = 32'hF0F4_F8FC;
  localparam logic [APB_DATA_W-1:0] RETRY_HI_RESET = 32'hE0E4_E8EC;

  // Code 7 first: -12, then +4 and -4 alternating down to +12 for code 0
  localparam llr_table_t LLR_TABLE_RESET = llr_table_t'({
    5'h14, 5'h04, 5'h1C, 5'h04, 5'h1C, 5'h04, 5'h1C, 5'h0C
  });

  localparam bound_table_t BOUND_RESET = bound_table_t'({13'd1024, 13'd256, 13'd32});

  // Level 3 first, class 2 first within a level
  localparam thresh_table_t THRESH_RESET = thresh_table_t'({
    {3'd2, 3'd3, 3'd4}, {3'd2, 3'd3, 3'd4}, {3'd2, 3'd2, 3'd3}, {3'd2, 3'd2, 3'd3}
  });

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Byte-strobe merge of a write into the current register image
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] current,
                                                  input logic [APB_DATA_W-1:0] wdata,
                                                  input logic [3:0] wstrb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = wstrb[i] ? wdata[8*i+:8] : current[8*i+:8];
    end
    return result;
  endfunction

endpackage
