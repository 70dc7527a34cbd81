// =============================================================================
// eu_pkg.sv : block-wide widths, encodings and configuration types
// =============================================================================

package eu_pkg;

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  // A layout build sets a reduced Z, and eu_code_pkg takes its table
`ifdef EU_LAYOUT_Z
  localparam int Z           = `EU_LAYOUT_Z;
`else
  localparam int Z           = 256;
`endif
  localparam int SHIFT_W     = $clog2(Z);
  localparam int BASE_ROWS   = 16;
  localparam int BASE_COLS   = 145;
  localparam int SYS_COLS    = 129;
  localparam int DATA_COLS   = 128;
  localparam int META_COL    = 128;
  localparam int P0_COL      = 129;
  localparam int N_BITS      = BASE_COLS * Z;
  localparam int K_BITS      = SYS_COLS * Z;
  localparam int SYN_BITS    = BASE_ROWS * Z;

  localparam int BEAT_W      = 2 * Z;
  localparam int CW_BEATS    = 73;
  localparam int HOST_BEATS  = 65;
  localparam int USER_BEATS  = 64;
  localparam int META_BEAT   = 64;
  localparam int LAST_BEAT   = CW_BEATS - 1;
  localparam int BEAT_IDX_W  = 7;

  // ---------------------------------------------------------------------------
  // CRC fields (lanes of beat 64, which carries column 128 in lanes 0 to Z - 1)
  // ---------------------------------------------------------------------------
  localparam int          CRC_W         = 16;
  localparam logic [15:0] CRC_POLY      = 16'hA2EB;
  localparam logic [15:0] CRC_INIT      = 16'hFFFF;
  localparam int          META_W        = Z - 2 * CRC_W;
  localparam int          META_HALF_W   = META_W / 2;
  localparam int          META_A_LSB    = 0;
  localparam int          META_B_LSB    = META_HALF_W;
  localparam int          CRC_A_LSB     = META_W;
  localparam int          CRC_B_LSB     = CRC_A_LSB + CRC_W;
  localparam int          CRC_A_BEATS   = 32;

  // CRC_K, the CRC of the zero message of CRC-A, comes with the code table

  // ---------------------------------------------------------------------------
  // Bit-flipping decoder constants
  // ---------------------------------------------------------------------------
  // Step t sees every syndrome update of steps up to t - BF_LAG.
  localparam int BF_LAG         = 4;
  localparam int BF_MAX_ITER    = 40;
  localparam int BF_LEVELS      = 4;
  localparam int BF_DEGREES     = 3;
  localparam int THRESH_W       = 3;
  localparam int BF_STALL_DELAY = 8;

  // Slot store read latency from a granted request to rvalid
  localparam int SLOT_RD_LAT    = 2;

  // ---------------------------------------------------------------------------
  // Soft read and min-sum decoder constants
  // ---------------------------------------------------------------------------
  // A soft code is {plane 2 bit, plane 1 bit, hard bit}.
  localparam int LLR_W          = 5;
  localparam int LLR_CODES      = 8;
  localparam int LLR_TABLES     = 64;
  localparam int MSG_MAG_W      = 5;
  localparam int MSG_W          = MSG_MAG_W + 1;
  localparam int POST_W         = 8;
  localparam int MS_MAX_ITER    = 20;

  // ---------------------------------------------------------------------------
  // Rebuild and patrol constants
  // ---------------------------------------------------------------------------
  localparam int MAX_ACC        = 2;
  localparam int ACC_W          = 1;
  localparam int ACC_MEMBERS    = 4;
  localparam int STRIPE_MAX     = 32;
  localparam int MAX_CURSORS    = 8;
  localparam int CURSOR_W       = 3;
  localparam int PATROL_LIST    = 64;
  localparam int LIST_IDX_W     = 6;

  // ---------------------------------------------------------------------------
  // Field widths (fixed for both builds)
  // ---------------------------------------------------------------------------
  localparam int JOB_W       = 8;
  localparam int MAX_JOBS    = 256;
  localparam int SLOT_W      = 6;
  localparam int MAX_SLOTS   = 64;
  localparam int SOFT_SLOT_W = 3;
  localparam int DIE_W       = 6;
  localparam int MAX_DIES    = 64;
  localparam int BLOCK_W     = 16;
  localparam int PAGE_W      = 12;
  localparam int CWI_W       = 2;
  localparam int PTYPE_W     = 2;
  localparam int NUM_PTYPES  = 4;
  localparam int GROUP_W     = 4;
  localparam int NUM_GROUPS  = 16;
  localparam int TAG_W       = 16;
  localparam int DEADLINE_W  = 32;
  localparam int OFFSET_W    = 8;
  localparam int RETRY_W     = 4;
  localparam int MAX_RETRIES = 8;
  localparam int ITER_W      = 6;
  localparam int CORR_W      = 16;
  localparam int WEIGHT_W    = $clog2(SYN_BITS + 1);
  localparam int ZCOUNT_W    = 16;
  localparam int LLR_SEL_W   = 6;
  localparam int ERRCNT_W    = 12;
  localparam int WTAG_W      = 16;

  localparam int APB_ADDR_W  = 16;
  localparam int APB_DATA_W  = 32;

  localparam int AXI_ADDR_W  = 40;
  localparam int AXI_DATA_W  = 128;
  localparam int AXI_ID_W    = 4;

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PLANE_HARD    = 2'd0,
    PLANE_SOFT_HI = 2'd1,
    PLANE_SOFT_LO = 2'd2
  } plane_e;

  typedef enum logic [1:0] {
    POOL_NORMAL  = 2'd0,
    POOL_SOFT    = 2'd1,
    POOL_REBUILD = 2'd2
  } pool_e;
  localparam int NUM_POOLS = 3;

  typedef enum logic [1:0] {
    DEST_HOST   = 2'd0,
    DEST_MEMBER = 2'd1,
    DEST_PATROL = 2'd2
  } dest_e;

  typedef enum logic [1:0] {
    VERDICT_CLEAN  = 2'd0,
    VERDICT_ERASED = 2'd1,
    VERDICT_DECODE = 2'd2
  } verdict_e;

  typedef enum logic [2:0] {
    OUTCOME_CLEAN         = 3'd0,
    OUTCOME_CORRECTED     = 3'd1,
    OUTCOME_ERASED        = 3'd2,
    OUTCOME_UNCORRECTABLE = 3'd3,
    OUTCOME_DEADLINE      = 3'd4
  } outcome_e;

  typedef enum logic [1:0] {
    PATH_BYPASS  = 2'd0,
    PATH_BF      = 2'd1,
    PATH_MS      = 2'd2,
    PATH_REBUILD = 2'd3
  } path_e;

  typedef enum logic [2:0] {
    RUNG_HARD    = 3'd0,
    RUNG_RETRY   = 3'd1,
    RUNG_SOFT    = 3'd2,
    RUNG_REBUILD = 3'd3,
    RUNG_UNCORR  = 3'd4
  } rung_e;

  // Read results that eu_ingress reports (hard-plane verdicts come from eu_precheck)
  typedef enum logic [1:0] {
    ARRIVAL_READ_FAIL = 2'd0,
    ARRIVAL_DRAINED   = 2'd1,
    ARRIVAL_SOFT_DONE = 2'd2,
    ARRIVAL_SOFT_FAIL = 2'd3
  } arrival_e;

  // Completion notice kinds from eu_out to eu_seq
  typedef enum logic [1:0] {
    NOTE_BYPASS = 2'd0,
    NOTE_DECODE = 2'd1,
    NOTE_STATUS = 2'd2
  } note_src_e;

  typedef enum logic [1:0] {
    NOTE_DONE       = 2'd0,
    NOTE_LOST       = 2'd1,
    NOTE_GUARD_FAIL = 2'd2,
    NOTE_DEC_FAIL   = 2'd3
  } note_result_e;

  // Rebuild progress from eu_xor to eu_seq
  typedef enum logic [1:0] {
    REBUILD_ABORT    = 2'd0,
    REBUILD_STREAMED = 2'd1,
    REBUILD_FAILED   = 2'd2,
    REBUILD_DROPPED  = 2'd3
  } rebuild_evt_e;

  // Final result of a member job, reported when its entry is freed
  typedef enum logic [1:0] {
    MEMBER_FAILED   = 2'd0,
    MEMBER_RELEASED = 2'd1,
    MEMBER_CLEAN    = 2'd2
  } member_result_e;

  // Final result of a patrol job, reported when its entry is freed
  typedef enum logic [1:0] {
    PATROL_CLEAN  = 2'd0,
    PATROL_ERRORS = 2'd1,
    PATROL_SKIP   = 2'd2,
    PATROL_LOST   = 2'd3
  } patrol_result_e;

  // ---------------------------------------------------------------------------
  // Port payloads
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [DIE_W-1:0]      die;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [CWI_W-1:0]      cw;
    logic [PTYPE_W-1:0]    ptype;
    logic                  stripe_en;
    logic [GROUP_W-1:0]    stripe_group;
    logic [DEADLINE_W-1:0] deadline;
  } eu_req_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [DIE_W-1:0]    die;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [CWI_W-1:0]    cw;
    logic [OFFSET_W-1:0] offset;
    logic                sensings;
    logic [OFFSET_W-1:0] soft_delta;
    pool_e               pool;
    logic                patrol;
  } eu_desc_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    plane_e           plane;
    logic             read_error;
  } eu_rd_user_t;

  // Slot store read request
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    plane_e                plane;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic                  rel;
  } eu_slot_req_t;

  typedef struct packed {
    logic [CORR_W-1:0]  corrected;
    logic [ITER_W-1:0]  iterations;
    logic [RETRY_W-1:0] retries;
    path_e              path;
    outcome_e           outcome;
  } eu_status_t;

  // Job context written at descriptor issue
  typedef struct packed {
    pool_e              pool;
    logic               sensings;
    dest_e              dest;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
  } eu_ctx_t;

  // Host tag field of a member job context: the parent and its accumulator
  typedef struct packed {
    logic [TAG_W-JOB_W-ACC_W-1:0] zero;
    logic [ACC_W-1:0]             acc;
    logic [JOB_W-1:0]             parent;
  } eu_member_tag_t;

  // Block record as held in DRAM and in the cache
  localparam int LLR_FIELD_W = 4;
  typedef struct packed {
    logic [10:0]            reserved;
    logic                   detected;
    logic [ERRCNT_W-1:0]    error_pages;
    logic [LLR_FIELD_W-1:0] llr_field;
    logic [RETRY_W-1:0]     best_retry;
  } eu_record_t;

  typedef enum logic [2:0] {
    REC_LOOKUP     = 3'd0,
    REC_SET_OFFSET = 3'd1,
    REC_SET_PATROL = 3'd2,
    REC_RESET      = 3'd3,
    REC_FW_READ    = 3'd4,
    REC_FW_WRITE   = 3'd5,
    REC_FLUSH      = 3'd6
  } rec_op_e;

  // ---------------------------------------------------------------------------
  // Configuration from eu_regs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ITER_W-1:0]                                  max_iter;
    logic [ITER_W-1:0]                                  stall_limit;
    logic [BF_LEVELS-2:0][WEIGHT_W-1:0]                 weight_bound;
    logic [BF_LEVELS-1:0][BF_DEGREES-1:0][THRESH_W-1:0] thresh;
  } eu_bf_cfg_t;

  typedef struct packed {
    logic [ITER_W-1:0]    max_iter;
    logic [MSG_MAG_W-1:0] offset;
  } eu_ms_cfg_t;

  // Table t maps soft code c to the signed LLR [t][c]; t = 16 x page type + LLR field
  typedef logic [LLR_TABLES-1:0][LLR_CODES-1:0][LLR_W-1:0] eu_llr_tables_t;

  typedef struct packed {
    logic [ZCOUNT_W-1:0] erased_zeros;
  } eu_pre_cfg_t;

  typedef struct packed {
    logic [RETRY_W-1:0]                                     retry_count;
    logic [NUM_PTYPES-1:0][MAX_RETRIES-1:0][OFFSET_W-1:0]   retry_offset;
    logic [OFFSET_W-1:0]                                    soft_delta;
    logic [ERRCNT_W-1:0]                                    break_even;
    logic [JOB_W:0]                                         host_limit;
    logic [JOB_W:0]                                         patrol_cap;
    logic [2:0]                                             die_credits;
    logic [15:0]                                            tick_prescale;
    logic [DEADLINE_W-1:0]                                  deadline_default;
    logic [DEADLINE_W-1:0]                                  deadline_guard;
  } eu_seq_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] table_base;
    logic [4:0]            block_bits;
  } eu_rec_cfg_t;

  // Stripe group: member dies (bit d is die d) and the die holding parity
  typedef struct packed {
    logic [MAX_DIES-1:0] members;
    logic [DIE_W-1:0]    parity;
  } eu_stripe_t;
  typedef eu_stripe_t [NUM_GROUPS-1:0] eu_stripe_cfg_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
  } eu_patrol_entry_t;

  // start is a one-cycle pulse, stop a one-cycle pulse, length 0 to 64 entries
  typedef struct packed {
    logic                                   start;
    logic                                   stop;
    logic [LIST_IDX_W:0]                    length;
    logic [PAGE_W:0]                        pages;
    eu_patrol_entry_t [PATROL_LIST-1:0]     list;
  } eu_patrol_cfg_t;

  // ---------------------------------------------------------------------------
  // Events and status to eu_regs (one-cycle pulses and levels)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic protocol_error;
    logic read_fail;
    logic late_plane;
    logic plane_stored;
  } eu_ingress_evt_t;

  typedef struct packed {
    logic cpl_clean;
    logic cpl_corrected;
    logic cpl_status;
    logic miscorrection;
    logic dup_claim;
    logic dec_fail;
    logic rebuild_guard;
  } eu_out_evt_t;

  typedef struct packed {
    logic accepted;
    logic retry;
    logic uncorrectable;
    logic deadline;
    logic erased;
  } eu_seq_evt_t;

  typedef struct packed {
    logic               hit;
    logic               miss;
    logic               writeback;
    logic               record_error;
    logic               error_write;
    logic [DIE_W-1:0]   error_die;
    logic [BLOCK_W-1:0] error_block;
  } eu_rec_evt_t;

  typedef struct packed {
    logic done;
    logic length_error;
  } eu_enc_evt_t;

  typedef struct packed {
    logic started;
    logic rebuilt;
    logic failed;
    logic member;
  } eu_xor_evt_t;

  typedef struct packed {
    logic read;
    logic block_done;
    logic pass_done;
  } eu_patrol_evt_t;

  typedef struct packed {
    logic [1:0] acc_busy;
  } eu_xor_stat_t;

  typedef struct packed {
    logic                busy;
    logic [LIST_IDX_W:0] next;
    logic [15:0]         passes;
  } eu_patrol_stat_t;

  typedef struct packed {
    logic [6:0] free_normal;
    logic [6:0] free_soft;
    logic [6:0] free_rebuild;
  } eu_ingress_stat_t;

  typedef struct packed {
    logic [JOB_W:0]       jobs_used;
    logic [JOB_W:0]       jobs_recovering;
    logic [MAX_DIES-1:0]  die_idle;
    logic [8:0]           die_credits_out;
  } eu_seq_stat_t;

  typedef struct packed {
    logic [2:0] sections_free;
  } eu_out_stat_t;

  typedef struct packed {
    logic       busy;
    logic [4:0] mshrs_used;
    logic       flush_busy;
  } eu_rec_stat_t;

endpackage
