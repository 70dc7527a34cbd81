// =============================================================================
// eu_env_types.svh : testbench records, flow patterns and checks
// =============================================================================

// -----------------------------------------------------------------------------
// Enumerations
// -----------------------------------------------------------------------------
typedef enum int {
  FAULT_NONE,
  FAULT_READ_ERROR,
  FAULT_SHORT,
  FAULT_LONG
} eu_fault_e;

typedef enum int {
  FLOW_FULL,
  FLOW_RANDOM,
  FLOW_BURSTY,
  FLOW_ALTERNATE,
  FLOW_STOP
} eu_flow_e;

// -----------------------------------------------------------------------------
// Check counters
// -----------------------------------------------------------------------------
class eu_check;
  static int passed;
  static int failed;
  static int print_limit = 40;
  static virtual eu_tb_clk_if clock;

  static function longint now();
    return clock == null ? 0 : clock.cycle;
  endfunction

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
      return;
    end
    failed++;
    if (failed <= print_limit) begin
      $display("[%0d] FAIL %s", now(), what);
      $fflush();
    end
  endfunction

  static function void fail(string what);
    check(1'b0, what);
  endfunction

  static function void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Valid and ready patterns
// -----------------------------------------------------------------------------
class eu_flow;
  eu_flow_e pattern;
  int       percent   = 70;
  int       run_left;
  bit       state;

  function new(eu_flow_e pattern = FLOW_FULL);
    this.pattern = pattern;
  endfunction

  function void set(eu_flow_e pattern, int percent = 70);
    this.pattern = pattern;
    this.percent = percent;
    run_left     = 0;
  endfunction

  // One decision per cycle
  function bit next();
    case (pattern)
      FLOW_FULL:   return 1'b1;
      FLOW_STOP:   return 1'b0;
      FLOW_RANDOM: return $urandom_range(99) < percent;
      FLOW_ALTERNATE: begin
        state = !state;
        return state;
      end
      default: begin
        if (run_left == 0) begin
          state    = !state;
          run_left = state ? $urandom_range(24, 1) : $urandom_range(8, 1);
        end
        run_left--;
        return state;
      end
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// A codeword held by handle, so that associative arrays can keep it
// -----------------------------------------------------------------------------
class eu_page;
  eu_cw_t data;
endclass

// -----------------------------------------------------------------------------
// Delivery plan of one read
// -----------------------------------------------------------------------------
class eu_plan;
  bit        replace;
  eu_cw_t    data;
  bit        has_flips;
  eu_cw_t    flips;
  bit        has_soft;
  eu_cw_t    high_flips;
  eu_cw_t    low_flips;
  eu_fault_e fault       = FAULT_NONE;
  int        fault_plane = 0;
  int        fault_beat  = 0;
  int        extra_beats = 0;
  longint    hold_until  = 0;
endclass

// -----------------------------------------------------------------------------
// One descriptor and the planes delivered for it
// -----------------------------------------------------------------------------
typedef class eu_job;

class eu_read;
  int                 job;
  int                 die;
  int                 block;
  int                 page;
  int                 cw;
  int                 offset;
  bit                 sensings;
  int                 soft_delta;
  int                 pool;
  bit                 patrol;
  longint             offer_cycle;
  longint             accept_cycle;
  longint             ready_cycle;
  int                 index;
  int                 entry;
  bit                 soft_rung;
  eu_job              owner;
  eu_plan             plan;

  eu_cw_t             hard;
  eu_cw_t             high;
  eu_cw_t             low;
  bit                 delivered;
  bit                 all_delivered;
  longint             last_cycle;
  longint             planes_cycle;

  // Model results, filled on first use
  bit                 predicted;
  bit                 hard_failed;
  bit                 sensing_failed;
  eu_pkg::verdict_e   verdict;
  bit                 crc_ok;
  int                 weight;
  int                 zeros;
  bit                 bf_ran;
  bit                 decode_ok;
  int                 iterations;
  int                 corrected;
  bit                 guard_ok;
  eu_cw_t             decisions;
  int                 llr_table;
  bit                 ms_ran;
  bit                 ms_ok;
  int                 ms_iterations;
  int                 ms_corrected;
  bit                 ms_guard_ok;
  eu_cw_t             ms_decisions;

  // A first read with sensings that failed eu_bf and was followed by a later
  // read, which either proves that eu_ms never decoded it or cannot tell
  bit                 gave_up;
  bit                 give_up_open;
  bit                 give_up_judged;
endclass

// -----------------------------------------------------------------------------
// Cycles in which a job may hold a soft-slot count
// -----------------------------------------------------------------------------
typedef enum int {
  SPAN_UNCOUNTED = 1,
  SPAN_COUNTED   = 2,
  SPAN_LEAVE     = 4
} eu_span_e;

typedef struct {
  longint lo;
  longint hi;
  int     owner;
  int     kind;
} eu_span_t;

// -----------------------------------------------------------------------------
// One host request
// -----------------------------------------------------------------------------
class eu_job;
  int                 tag;
  int                 die;
  int                 block;
  int                 page;
  int                 cw;
  int                 ptype;
  longint             deadline;
  longint             deadline_us;
  bit                 deadline_set;
  longint             accept_cycle;
  bit                 accepted;
  eu_pkg::eu_record_t record;
  bit                 upfront;
  bit                 done;
  eu_read             reads [$];
  eu_pkg::outcome_e   outcome;
  eu_pkg::path_e      path;
  int                 retries;
  longint             done_cycle;

  // Stripe of a host request, and the member jobs of its rebuild
  bit                 stripe_en;
  int                 stripe_group;
  eu_job              members     [$];
  int                 late_member_reads;

  // A member was written again after the stripe's parity, so a rebuild
  // returns data other than the page written
  bit                 stale_stripe;

  // Member job of a rebuild
  bit                 member;
  eu_job              parent;
  int                 member_index;

  // Earliest cycle in which a read of the job can leave the held queue, and
  // descriptors offered after the job ended
  longint             start_cycle;
  eu_read             late_reads  [$];
  bit                 soft_listed;

  function longint key();
    return {28'd0, die[5:0], block[15:0], page[11:0], cw[1:0]};
  endfunction

  function string name();
    if (member)
      return $sformatf("member %0d on die %0d of %s", member_index, die, parent.name());
    return $sformatf("tag %0d (die %0d block %0d page %0d cw %0d)", tag, die, block, page, cw);
  endfunction
endclass

// -----------------------------------------------------------------------------
// One host completion as reassembled
// -----------------------------------------------------------------------------
class eu_completion;
  int                 tid;
  eu_beat_t           beats       [$];
  eu_pkg::eu_status_t status;
  longint             first_valid;
  longint             last_cycle;
endclass
