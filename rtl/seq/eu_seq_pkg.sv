// =============================================================================
// eu_seq_pkg.sv : job table, event and action types of eu_seq
// =============================================================================

package eu_seq_pkg;
  import eu_pkg::*;

  // Depths of the small queues
  localparam int LOOKUP_CAP = 16;
  localparam int VERDICT_DEPTH = 4;
  localparam int ARRIVAL_DEPTH = 16;
  // A clean member verdict sets the best offset without waiting for room, and
  // at most ACC_MEMBERS x MAX_ACC members are in flight, so their updates
  // have entries of their own
  localparam int REC_SHARED = 4;
  localparam int REC_DEPTH = REC_SHARED + ACC_MEMBERS * MAX_ACC;
  localparam int END_DEPTH = 8;

  // Every soft dispatch entry holds a soft pool slot, and no build has more than 8
  localparam int MS_DEPTH = 8;

  // Cycles the deadline sweep can be held off the job table
  localparam int SWEEP_HOLD = 3;

  // Events entering the job table pipeline
  typedef enum logic [3:0] {
    EV_REQ     = 4'd0,
    EV_RSP     = 4'd1,
    EV_VERDICT = 4'd2,
    EV_ARRIVAL = 4'd3,
    EV_ISSUE   = 4'd4,
    EV_SKIP    = 4'd5,
    EV_DROP    = 4'd6,
    EV_NOTE    = 4'd7,
    EV_SWEEP   = 4'd8,
    EV_MS_DROP = 4'd9,
    EV_REBUILD = 4'd10,
    EV_LEAVE   = 4'd11
  } event_kind_e;

  typedef struct packed {
    event_kind_e            kind;
    dest_e                  dest;
    logic [JOB_W-1:0]       job;
    logic [SLOT_W-1:0]      slot;
    verdict_e               verdict;
    logic [WEIGHT_W-1:0]    weight;
    arrival_e               arrival;
    logic [TAG_W-1:0]       tag;
    logic [RETRY_W-1:0]     best_retry;
    logic [ERRCNT_W-1:0]    error_pages;
    logic [LLR_FIELD_W-1:0] llr_field;
    note_src_e              src;
    note_result_e           result;
    logic [ITER_W-1:0]      iterations;
    logic [DIE_W-1:0]       die;
    logic [BLOCK_W-1:0]     block;
    logic [PTYPE_W-1:0]     ptype;
    logic                   stripe;
    logic                   detected;
    rebuild_evt_e           rebuild;
  } seq_event_t;

  // Job table entry
  typedef struct packed {
    logic                   active;
    logic                   ended;
    logic                   done;
    logic                   lookup;
    logic                   queued;
    logic                   hard_out;
    logic                   decoding;
    logic                   bypass;
    logic                   status;
    logic                   recovering;
    dest_e                  kind;
    logic                   stripe;
    logic                   rebuild_hold;
    logic                   rebuild_wait;
    logic                   parked;
    logic [1:0]             result;
    logic                   sensings;
    logic                   planes_out;
    logic                   planes_ok;
    logic                   step_failed;
    logic                   held;
    logic                   soft_decode;
    logic                   aside;
    logic                   counted;
    logic                   uncounted;
    rung_e                  rung;
    logic [RETRY_W-1:0]     retries;
    logic [RETRY_W-1:0]     read_index;
    logic [RETRY_W-1:0]     rec_best;
    logic [RETRY_W-1:0]     low_index;
    logic [WEIGHT_W-1:0]    low_weight;
    logic [ITER_W-1:0]      last_iterations;
    logic [SLOT_W-1:0]      slot;
    logic [LLR_FIELD_W-1:0] llr_field;
    logic [TAG_W-1:0]       tag;
    logic [DIE_W-1:0]       die;
    logic [BLOCK_W-1:0]     block;
    logic [PTYPE_W-1:0]     ptype;
  } job_state_t;

  // Request fields kept for the descriptor
  typedef struct packed {
    dest_e              dest;
    logic [TAG_W-1:0]   tag;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
    logic [CWI_W-1:0]   cw;
  } job_static_t;

  // Read fields written when a descriptor is queued
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [RETRY_W-1:0]  retries;
    pool_e               pool;
    logic                sensings;
  } issue_t;

  // Side effects of one pipeline step
  typedef struct packed {
    logic               link;
    logic               aside;
    issue_t             issue;
    logic               rec_push;
    rec_op_e            rec_op;
    logic [RETRY_W-1:0] rec_best;
    logic               status_push;
    outcome_e           outcome;
    path_e              path;
    logic [ITER_W-1:0]  iterations;
    logic               dispatch_push;
    logic               keep;
    logic               ms_push;
    logic               release_slot;
    logic [SLOT_W-1:0]  release_index;
    logic               end_push;
    logic               free;
    logic               recover_start;
    logic               recover_end;
    logic               rebuild_push;
    logic               stop_set;
    logic               stop_clear;
    logic               count_up;
    logic               count_down;
    logic               uncounted_up;
    logic               uncounted_down;
    logic               give_up;
    logic               ms_gone;
    eu_seq_evt_t        evt;
  } step_action_t;

  // Input and output queue entries
  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [SLOT_W-1:0]   slot;
    verdict_e            verdict;
    logic [WEIGHT_W-1:0] weight;
  } verdict_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    arrival_e         kind;
  } arrival_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic                   detected;
    logic [RETRY_W-1:0]     best_retry;
    logic [ERRCNT_W-1:0]    error_pages;
    logic [LLR_FIELD_W-1:0] llr_field;
  } rsp_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] slot;
    logic              keep;
  } dispatch_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic [SLOT_W-1:0]    slot;
    logic [LLR_SEL_W-1:0] llr_sel;
  } ms_entry_t;

  // Held read, counted from its leave when it is a Soft rung read
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             reserve;
  } aside_entry_t;

  typedef struct packed {
    rec_op_e            op;
    logic [JOB_W-1:0]   job;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [RETRY_W-1:0] best_retry;
  } rec_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
    path_e              path;
    dest_e              dest;
  } end_entry_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    outcome_e          outcome;
    path_e             path;
    logic [ITER_W-1:0] iterations;
  } status_entry_t;

  // Request admitted to the job table, from any of the three sources
  typedef struct packed {
    dest_e                 dest;
    logic [JOB_W-1:0]      job;
    logic [TAG_W-1:0]      tag;
    logic [DIE_W-1:0]      die;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [CWI_W-1:0]      cw;
    logic [PTYPE_W-1:0]    ptype;
    logic                  stripe;
    logic [GROUP_W-1:0]    group;
    logic [DEADLINE_W-1:0] deadline;
    logic [JOB_W-1:0]      parent;
  } admit_t;

  // Fields the deadline sweep reads for each job
  typedef struct packed {
    logic [JOB_W-1:0]      parent;
    logic [DEADLINE_W-1:0] deadline;
  } sweep_info_t;

  // Host request fields of a rebuild request
  typedef struct packed {
    logic [DIE_W-1:0]      die;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [CWI_W-1:0]      cw;
    logic [PTYPE_W-1:0]    ptype;
    logic [GROUP_W-1:0]    group;
    logic [DEADLINE_W-1:0] deadline;
  } rebuild_info_t;

endpackage
