// =============================================================================
// eu_seq_step.sv : ladder step of one job table event
// =============================================================================

module eu_seq_step
  import eu_pkg::*;
  import eu_seq_pkg::*;
(
    input  logic         [   RETRY_W-1:0]                                retry_count,
    input  logic         [NUM_PTYPES-1:0][MAX_RETRIES-1:0][OFFSET_W-1:0] retry_offset,
    input  logic         [  ERRCNT_W-1:0]                                break_even,
    // The job number of the event passes around the step
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_event_t                                                   ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input  job_state_t                                                   old,
    input  logic                                                         expired,
    input  logic                                                         parent_gone,
    input  logic                                                         die_free,
    input  logic                                                         ms_room,
    output job_state_t                                                   nxt,
    output step_action_t                                                 act
);

  localparam logic [RETRY_W-1:0] RETRY_MAX = RETRY_W'(MAX_RETRIES);

  logic  [RETRY_W-1:0] retry_limit;
  logic                over;
  logic                upfront;
  logic  [RETRY_W-1:0] hard_index;
  logic                decode_ok;
  logic                host;
  logic                member;
  logic                patrol;
  logic                lapsed;
  logic                climb;
  logic                complete;
  logic                success;
  logic                first_read;
  logic                busy;
  logic                out_read;
  logic                holds_soft;
  logic                loose;
  logic                to_ms;
  pool_e               hard_pool;

  assign retry_limit = (retry_count > RETRY_MAX) ? RETRY_MAX : retry_count;

  assign host        = (old.kind == DEST_HOST);
  assign member      = (old.kind == DEST_MEMBER);
  assign patrol      = (old.kind == DEST_PATROL);
  assign hard_pool   = member ? POOL_REBUILD : POOL_NORMAL;
  assign lapsed      = expired || (member && parent_gone);

  // First read from the record
  assign over        = (break_even != '0) && (ev.error_pages >= break_even);
  assign upfront     = over && !patrol;
  assign hard_index  = (upfront && ev.best_retry <= RETRY_MAX) ? ev.best_retry : '0;

  assign decode_ok   = (ev.result == NOTE_DONE) || (ev.result == NOTE_LOST);

  function automatic logic [OFFSET_W-1:0] offset_of(input logic [PTYPE_W-1:0] ptype,
                                                    input logic [RETRY_W-1:0] index);
    logic [2:0] entry;
    entry = 3'(index - 1'b1);
    return (index == '0) ? '0 : retry_offset[ptype][entry];
  endfunction

  function automatic path_e path_of(input rung_e rung);
    case (rung)
      RUNG_SOFT:    return PATH_MS;
      RUNG_REBUILD: return PATH_REBUILD;
      RUNG_HARD, RUNG_RETRY, RUNG_UNCORR: return PATH_BF;
      default: return PATH_BF;
    endcase
  endfunction

  always_comb begin
    nxt        = old;
    act        = '0;
    climb      = 1'b0;
    to_ms      = 1'b0;
    complete   = 1'b0;
    success    = 1'b0;
    first_read = 1'b0;

    case (ev.kind)
      // -----------------------------------------------------------------------
      // Admission
      // -----------------------------------------------------------------------
      EV_REQ: begin
        nxt              = '0;
        nxt.active       = 1'b1;
        nxt.lookup       = 1'b1;
        nxt.rung         = RUNG_HARD;
        nxt.low_weight   = '1;
        nxt.tag          = ev.tag;
        nxt.die          = ev.die;
        nxt.block        = ev.block;
        nxt.ptype        = ev.ptype;
        nxt.kind         = ev.dest;
        nxt.stripe       = ev.stripe;
        act.rec_push     = 1'b1;
        act.rec_op       = REC_LOOKUP;
        act.evt.accepted = (ev.dest == DEST_HOST);
      end

      // -----------------------------------------------------------------------
      // Record response, first read
      // -----------------------------------------------------------------------
      EV_RSP: begin
        nxt.lookup    = 1'b0;
        nxt.rec_best  = ev.best_retry;
        nxt.llr_field = ev.llr_field;
        if (!old.ended && patrol && ev.detected) begin
          nxt.done   = 1'b1;
          nxt.result = PATROL_SKIP;
        end else if (!old.ended && patrol && !die_free) begin
          nxt.parked = 1'b1;
        end else if (!old.ended) begin
          first_read = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Hard plane results
      // -----------------------------------------------------------------------
      // eu_out completes only host jobs at a clean verdict. The slot of a clean
      // member stays bound for eu_xor, which reads it and releases it.
      EV_VERDICT: begin
        nxt.hard_out = 1'b0;
        nxt.slot     = ev.slot;
        if (old.rung != RUNG_SOFT && ev.weight < old.low_weight) begin
          nxt.low_weight = ev.weight;
          nxt.low_index  = old.read_index;
        end
        if (patrol) begin
          act.release_slot = 1'b1;
          if (!old.ended) begin
            nxt.done   = 1'b1;
            nxt.result = (ev.verdict == VERDICT_CLEAN) ? PATROL_CLEAN : PATROL_ERRORS;
          end
        end else begin
          case (ev.verdict)
            VERDICT_CLEAN: begin
              if (host) begin
                nxt.bypass = 1'b1;
              end else if (old.ended) begin
                act.release_slot = 1'b1;
              end else begin
                nxt.result = MEMBER_CLEAN;
                complete   = 1'b1;
                success    = 1'b1;
              end
            end
            VERDICT_DECODE: begin
              if (old.ended) begin
                act.release_slot = 1'b1;
              end else begin
                nxt.decoding      = 1'b1;
                nxt.recovering    = 1'b1;
                act.dispatch_push = 1'b1;
                act.keep          = old.sensings;
              end
            end
            VERDICT_ERASED: begin
              act.release_slot = 1'b1;
              if (!old.ended) begin
                nxt.done        = 1'b1;
                nxt.status      = host;
                act.status_push = host;
                act.outcome     = OUTCOME_ERASED;
                act.path        = PATH_BYPASS;
                act.evt.erased  = host;
              end
            end
            default: begin
            end
          endcase
        end
      end

      // A drained hard plane always comes before the drained sensings of its read
      EV_ARRIVAL: begin
        case (ev.arrival)
          ARRIVAL_READ_FAIL: begin
            nxt.hard_out    = 1'b0;
            nxt.step_failed = 1'b1;
          end
          ARRIVAL_DRAINED: begin
            if (old.hard_out) begin
              nxt.hard_out = 1'b0;
            end else begin
              nxt.planes_out = 1'b0;
            end
          end
          ARRIVAL_SOFT_DONE: begin
            nxt.planes_out = 1'b0;
            nxt.planes_ok  = 1'b1;
          end
          default: begin
            nxt.planes_out = 1'b0;
          end
        endcase
      end

      // -----------------------------------------------------------------------
      // Die queue and dispatch FIFO heads
      // -----------------------------------------------------------------------
      EV_ISSUE: begin
        nxt.queued     = 1'b0;
        nxt.hard_out   = 1'b1;
        nxt.planes_out = old.sensings;
      end

      EV_SKIP: begin
        nxt.queued = 1'b0;
      end

      // A held read with sensings leaves for its die queue, or is dropped once ended
      EV_LEAVE: begin
        nxt.aside = 1'b0;
        if (old.ended) begin
          nxt.queued = 1'b0;
        end else begin
          act.link           = 1'b1;
          act.issue.offset   = offset_of(old.ptype, old.read_index);
          act.issue.retries  = old.retries;
          act.issue.pool     = POOL_SOFT;
          act.issue.sensings = 1'b1;
        end
      end

      EV_DROP, EV_MS_DROP: begin
        nxt.decoding     = 1'b0;
        act.release_slot = 1'b1;
        act.ms_gone      = (ev.kind == EV_MS_DROP);
      end

      // -----------------------------------------------------------------------
      // Notices from eu_out
      // -----------------------------------------------------------------------
      // eu_bf keeps the slot of a read with sensings, so that slot is owed
      // until eu_ms takes it or the step ends. A released member stays
      // released even after it ended, because its beats went to eu_xor.
      EV_NOTE: begin
        case (ev.src)
          NOTE_BYPASS: begin
            nxt.bypass = 1'b0;
            complete   = 1'b1;
            success    = (ev.result == NOTE_DONE);
          end
          NOTE_DECODE: begin
            if (old.rung == RUNG_REBUILD) begin
              nxt.rebuild_wait = 1'b0;
              if (ev.result != NOTE_LOST) begin
                nxt.done = 1'b1;
              end
              if (!old.ended && (ev.result == NOTE_GUARD_FAIL || ev.result == NOTE_DEC_FAIL)) begin
                nxt.status            = 1'b1;
                act.status_push       = 1'b1;
                act.outcome           = OUTCOME_UNCORRECTABLE;
                act.path              = PATH_REBUILD;
                act.evt.uncorrectable = 1'b1;
              end
            end else begin
              nxt.decoding        = 1'b0;
              nxt.last_iterations = ev.iterations;
              complete            = decode_ok;
              success             = (ev.result == NOTE_DONE);
              if (member && ev.result == NOTE_DONE) begin
                nxt.result = MEMBER_RELEASED;
              end
              if (!decode_ok) begin
                nxt.step_failed = 1'b1;
                nxt.held        = old.sensings && !old.soft_decode;
              end else if (old.sensings && !old.soft_decode) begin
                act.release_slot = 1'b1;
              end
            end
          end
          NOTE_STATUS: begin
            nxt.status = 1'b0;
          end
          default: begin
          end
        endcase
      end

      // -----------------------------------------------------------------------
      // Rebuild progress from eu_xor
      // -----------------------------------------------------------------------
      EV_REBUILD: begin
        case (ev.rebuild)
          REBUILD_ABORT: begin
            act.stop_set = 1'b1;
          end
          REBUILD_STREAMED: begin
            nxt.rebuild_hold = 1'b0;
            act.stop_clear   = 1'b1;
          end
          REBUILD_FAILED: begin
            nxt.rebuild_hold = 1'b0;
            nxt.rebuild_wait = 1'b0;
            act.stop_clear   = 1'b1;
            if (!old.ended && !old.done) begin
              nxt.done              = 1'b1;
              nxt.status            = 1'b1;
              act.status_push       = 1'b1;
              act.outcome           = OUTCOME_UNCORRECTABLE;
              act.path              = PATH_REBUILD;
              act.evt.uncorrectable = 1'b1;
            end
          end
          default: begin
            nxt.rebuild_hold = 1'b0;
            nxt.rebuild_wait = 1'b0;
            act.stop_clear   = 1'b1;
          end
        endcase
      end

      // -----------------------------------------------------------------------
      // Deadline
      // -----------------------------------------------------------------------
      // Members also end when their parent ends or its rebuild aborts. Only
      // host jobs wait for a deadline status.
      // A patrol read found its die busy at the lookup and waits for the sweep
      // to find the die idle, so that it never issues behind a host read.
      EV_SWEEP: begin
        if (old.active && !old.done && !old.ended && lapsed) begin
          nxt.ended        = 1'b1;
          nxt.parked       = 1'b0;
          nxt.status       = host;
          act.path         = path_of(old.rung);
          act.end_push     = 1'b1;
          act.evt.deadline = host;
          if (patrol) begin
            nxt.result = PATROL_LOST;
          end
        end else if (old.active && old.parked && !old.ended && die_free) begin
          nxt.parked = 1'b0;
          first_read = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // First read, at the record's best offset for a block over the threshold
    if (first_read) begin
      nxt.read_index     = hard_index;
      nxt.sensings       = upfront;
      nxt.queued         = 1'b1;
      nxt.aside          = upfront;
      act.aside          = upfront;
      act.link           = !upfront;
      act.issue.offset   = offset_of(old.ptype, hard_index);
      act.issue.retries  = '0;
      act.issue.pool     = hard_pool;
      act.issue.sensings = 1'b0;
    end

    // Completion and best offset update
    if (complete) begin
      nxt.done = 1'b1;
      if (success && old.read_index != old.rec_best) begin
        act.rec_push = 1'b1;
        act.rec_op   = REC_SET_OFFSET;
        act.rec_best = old.read_index;
      end
    end

    // Step end, once the sensings of the read are in. A read that was not
    // counted at its leave gives up its min-sum decode when the soft slots
    // spoken for leave no spare one, and fails its step instead.
    if (nxt.ended || nxt.done) begin
      act.release_slot = act.release_slot || nxt.held;
      nxt.held         = 1'b0;
      nxt.step_failed  = 1'b0;
    end else if (nxt.step_failed && !nxt.planes_out) begin
      nxt.step_failed = 1'b0;
      to_ms           = nxt.held && nxt.planes_ok;
      if (to_ms && (nxt.rung == RUNG_SOFT || ms_room)) begin
        nxt.soft_decode = 1'b1;
        nxt.decoding    = 1'b1;
        act.ms_push     = 1'b1;
      end else begin
        act.release_slot = act.release_slot || nxt.held;
        act.give_up      = to_ms;
        climb            = 1'b1;
      end
      nxt.held = 1'b0;
    end

    // Next rung. A patrol job has one read, and a failed read counts as errors.
    if (climb && patrol) begin
      nxt.done   = 1'b1;
      nxt.result = PATROL_ERRORS;
    end else if (climb) begin
      nxt.recovering  = 1'b1;
      nxt.sensings    = 1'b0;
      nxt.planes_ok   = 1'b0;
      nxt.soft_decode = 1'b0;
      if (old.retries < retry_limit) begin
        nxt.rung          = RUNG_RETRY;
        nxt.retries       = old.retries + 1'b1;
        nxt.read_index    = old.retries + 1'b1;
        nxt.queued        = 1'b1;
        act.link          = 1'b1;
        act.issue.offset  = retry_offset[old.ptype][old.retries[2:0]];
        act.issue.retries = old.retries + 1'b1;
        act.issue.pool    = hard_pool;
        act.evt.retry     = 1'b1;
      end else if (old.rung != RUNG_SOFT) begin
        nxt.rung       = RUNG_SOFT;
        nxt.read_index = old.low_index;
        nxt.sensings   = 1'b1;
        nxt.queued     = 1'b1;
        nxt.aside      = 1'b1;
        act.aside      = 1'b1;
      end else if (host && old.stripe) begin
        nxt.rung         = RUNG_REBUILD;
        nxt.rebuild_hold = 1'b1;
        nxt.rebuild_wait = 1'b1;
        act.rebuild_push = 1'b1;
      end else if (host) begin
        nxt.done              = 1'b1;
        nxt.status            = 1'b1;
        act.status_push       = 1'b1;
        act.outcome           = OUTCOME_UNCORRECTABLE;
        act.path              = path_of(old.rung);
        act.iterations        = nxt.last_iterations;
        act.evt.uncorrectable = 1'b1;
      end else begin
        nxt.done = 1'b1;
      end
    end

    // Soft slot spoken for, until the job is queued for eu_ms. A read that
    // has left the held queue stays counted after its job ends, until its die
    // queue skips it or its hard plane is in or drained, because the die still
    // senses it and then waits for a soft credit.
    out_read = (nxt.queued && !nxt.aside) || nxt.hard_out;
    holds_soft = !nxt.done && nxt.sensings && !nxt.soft_decode &&
        ((!nxt.ended && (nxt.decoding || nxt.held)) || (nxt.rung == RUNG_SOFT && out_read));
    nxt.counted = holds_soft;
    act.count_up = holds_soft && !old.counted;
    act.count_down = !holds_soft && ev.kind != EV_REQ && old.counted;

    // First read with sensings out of the held queue and not yet counted
    loose = !nxt.done && nxt.sensings && !nxt.soft_decode && !holds_soft &&
        nxt.rung != RUNG_SOFT && !nxt.aside && (!nxt.ended || out_read);
    nxt.uncounted = loose;
    act.uncounted_up = loose && !old.uncounted;
    act.uncounted_down = !loose && ev.kind != EV_REQ && old.uncounted;

    act.recover_start = !old.recovering && nxt.recovering;
    act.release_index = (ev.kind == EV_DROP || ev.kind == EV_MS_DROP) ? ev.slot : nxt.slot;

    // Free once nothing references the job
    busy = nxt.lookup || nxt.queued || nxt.hard_out || nxt.planes_out || nxt.decoding ||
        nxt.bypass || nxt.status || nxt.held || nxt.rebuild_hold || nxt.rebuild_wait;
    if (nxt.active && (nxt.done || nxt.ended) && !busy) begin
      act.free        = 1'b1;
      act.recover_end = nxt.recovering;
      nxt.active      = 1'b0;
      nxt.ended       = 1'b0;
      nxt.recovering  = 1'b0;
    end
  end

endmodule
