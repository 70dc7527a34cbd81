// =============================================================================
// eu_scoreboard.svh : job ladder prediction and completion checks
// =============================================================================

class eu_prediction;
  bit               complete;
  eu_pkg::outcome_e outcome;
  eu_pkg::path_e    path;
  int               retries;
  int               iterations;
  int               corrected;
  bit               corrected_known  = 1'b1;
  bit               iterations_known = 1'b1;
  int               read_index       = -1;
  eu_host_t         data;

  // Status of a last decode that may have been a give-up instead
  bit               alternative;
  int               alt_iterations;
  bit               alt_corrected_known;

  // Systematic beats that a member sends to its accumulator
  eu_cw_t           source;

  // Every member arrived, so a rebuilt codeword went to the guard
  bit               rebuilt;
endclass

class eu_scoreboard;
  eu_env_cfg cfg;
  eu_media   media;

  eu_job     live[int];
  eu_job     ended[longint];
  eu_pkg::eu_record_t records[longint];
  longint    late_descriptors;
  int        live_keys[longint];
  longint    reset_cycle;

  // Rebuilds
  eu_stripe_table stripes;
  bit [15:0] crc_k;
  eu_job     member_of[longint];
  eu_job     completed_parents[$];
  longint    late_member_reads;
  longint    member_jobs;
  longint    rebuilds_corrected;
  longint    rebuilds_failed;

  // A member of a parent ended by its deadline may issue reads until the
  // sweep marks it ended, and members requested after it follow at about one
  // sweep pass and a record fetch each. The bound covers the eight-member
  // stripes of the tests.
  localparam longint LATE_MEMBER_CYCLES = 20000;

  // An erased member aborts the rebuild within a few cycles of its verdict.
  // A member created just before the abort may still wait for a record fetch.
  localparam longint ABORT_MARGIN = 2000;

  // Give-ups
  localparam longint FOREVER = 64'h7fff_ffff_ffff_ffff;
  eu_job     soft_jobs[$];
  int        accepts_since_prune;

  // The precheck verdict is given within 8 cycles of the last beat, the job
  // table may hold it back for a few turns, and the counts are registered for
  // 3 more cycles. Ends of spans that the ports see only up to a margin use
  // these bounds.
  localparam longint VERDICT_MARGIN = 64;
  localparam longint EVENT_MARGIN = 16;

  // A leave is held by the counts 3 cycles later
  localparam longint LEAVE_CYCLES = 4;

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  int        count_by_outcome      [8];
  int        worst_first                = -1;
  int        worst_last                 = -1;
  int        latency_samples;
  longint    decoded;
  longint    decoded_iterations;
  longint    soft_decoded;
  longint    soft_reads;
  longint    completions;
  longint    last_completion_cycle;
  longint    give_ups;
  longint    open_give_ups;
  longint    give_ups_shown;
  longint    give_ups_undecided;
  longint    open_ruled_out;

  function new(eu_env_cfg cfg, eu_media media);
    this.cfg   = cfg;
    this.media = media;
    stripes    = new();
    crc_k      = eu_ref_crc::k_const();
  endfunction

  // Records survive a reset of the block in DRAM, but not cached updates, so
  // the mirror is cleared with the rest
  function void flush();
    live.delete();
    live_keys.delete();
    ended.delete();
    records.delete();
    member_of.delete();
    completed_parents.delete();
    soft_jobs.delete();
    stripes.clear();
  endfunction

  function bit busy(longint key);
    return live_keys.exists(key) || member_of.exists(key);
  endfunction

  function longint now_us();
    return cfg.cycles_to_us(eu_check::now() - reset_cycle);
  endfunction

  function longint deadline_cycle(eu_job job);
    return reset_cycle + (job.deadline_us - cfg.deadline_guard) * cfg.tick_prescale;
  endfunction

  // ---------------------------------------------------------------------------
  // Block records as the ladder leaves them
  // ---------------------------------------------------------------------------
  static function longint block_key(int die, int block);
    return (longint'(die) << 16) | longint'(block);
  endfunction

  function eu_pkg::eu_record_t record(int die, int block);
    longint k = block_key(die, block);
    return records.exists(k) ? records[k] : '0;
  endfunction

  // Firmware writes and resets go through here
  function void note_record(int die, int block, eu_pkg::eu_record_t value);
    records[block_key(die, block)] = value;
  endfunction

  // ---------------------------------------------------------------------------
  // Events from the port models
  // ---------------------------------------------------------------------------
  function void on_accept(eu_job job);
    eu_check::check(!live.exists(job.tag), $sformatf("tag %0d accepted while live", job.tag));
    job.accepted         = 1'b1;
    job.deadline_set     = job.deadline != 0;
    job.deadline_us      = job.deadline != 0 ? job.deadline : now_us() + cfg.deadline_default;
    job.record           = record(job.die, job.block);
    job.upfront          = cfg.break_even != 0 && int'(job.record.error_pages) >= cfg.break_even;
    job.start_cycle      = eu_check::now();
    live[job.tag]        = job;
    live_keys[job.key()] = job.tag;
    list_soft_job(job);
    if (++accepts_since_prune >= 256) prune_soft_jobs();
  endfunction

  // A descriptor already offered when its job ended must still complete its handshake
  function void on_descriptor(eu_read read);
    longint k = media.key(read.die, read.block, read.page, read.cw);
    string  what;
    if (!live_keys.exists(k)) begin
      if (member_read(read, k)) return;
      if (ended.exists(k) && ended[k].done_cycle >= read.offer_cycle) begin
        ended[k].late_reads.push_back(read);
        list_soft_job(ended[k]);
        late_descriptors++;
        return;
      end
      what = $sformatf(
          "descriptor job %0d die %0d block %0d page %0d cw %0d has no live request",
          read.job,
          read.die,
          read.block,
          read.page,
          read.cw
      );
      eu_check::fail(what);
      return;
    end
    add_read(live[live_keys[k]], read);
  endfunction

  function void add_read(eu_job job, eu_read read);
    string what;
    read.owner = job;
    read.index = job.reads.size();
    if (read.index > 0) begin
      eu_read previous = job.reads[read.index-1];
      what = $sformatf("%s read %0d offered at %0d after every plane of read %0d (last at %0d)",
                       job.name(), read.index, read.offer_cycle, read.index - 1,
                       previous.all_delivered ? previous.planes_cycle : -1);
      eu_check::check(previous.all_delivered && read.offer_cycle > previous.planes_cycle, what);
      note_give_up(job, read);
    end
    expect_read(job, read);
    job.reads.push_back(read);
  endfunction

  // ---------------------------------------------------------------------------
  // Member jobs
  // ---------------------------------------------------------------------------
  // A stripe parent whose other member this descriptor reads, live ones first
  function eu_job find_parent(eu_read read, output bit live_parent);
    live_parent = 1'b1;
    foreach (live[tag]) begin
      eu_job job = live[tag];
      if (is_parent_of(job, read)) return job;
    end
    live_parent = 1'b0;
    for (int i = completed_parents.size() - 1; i >= 0; i--) begin
      if (is_parent_of(completed_parents[i], read)) return completed_parents[i];
    end
    return null;
  endfunction

  function bit is_parent_of(eu_job job, eu_read read);
    return job.stripe_en && job.block == read.block && job.page == read.page && job.cw == read.cw
        && job.die != read.die && stripes.has(job.stripe_group, read.die);
  endfunction

  function eu_job member_on(eu_job parent, int die);
    foreach (parent.members[i]) if (parent.members[i].die == die) return parent.members[i];
    return null;
  endfunction

  // Descriptor of a member job, matched to its parent; 0 when it is none
  function bit member_read(eu_read read, longint k);
    eu_job member;
    eu_job parent;
    bit    live_parent;
    string what;

    if (read.patrol) return 0;
    if (member_of.exists(k)) begin
      member = member_of[k];
      note_give_up(member, read);
      eu_check::check(!predict(member).complete, $sformatf(
                      "%s read %0d offered after its result", member.name(), member.reads.size()));
      add_read(member, read);
      return 1;
    end

    parent = find_parent(read, live_parent);
    if (parent == null) return 0;
    if (!live_parent) begin
      what = $sformatf(
          "member descriptor die %0d of %s at %0d, %0d cycles after the parent ended %s",
          read.die,
          parent.name(),
          read.offer_cycle,
          read.offer_cycle - parent.done_cycle,
          parent.outcome.name()
      );
      eu_check::check(parent.outcome == eu_pkg::OUTCOME_DEADLINE
                      && read.offer_cycle <= parent.done_cycle + LATE_MEMBER_CYCLES, what);
      parent.late_member_reads++;
      parent.late_reads.push_back(read);
      list_soft_job(parent);
      late_member_reads++;
      return 1;
    end

    member              = new();
    member.member       = 1'b1;
    member.parent       = parent;
    member.tag          = parent.tag;
    member.die          = read.die;
    member.block        = parent.block;
    member.page         = parent.page;
    member.cw           = parent.cw;
    member.ptype        = parent.ptype;
    member.deadline_us  = parent.deadline_us;
    member.accepted     = 1'b1;
    member.accept_cycle = read.offer_cycle;
    member.start_cycle  = parent.reads.size() > 0 ? parent.reads[$].last_cycle : parent.start_cycle;
    member.record       = record(member.die, member.block);
    member.upfront      = cfg.break_even != 0 && int'(member.record.error_pages) >= cfg.break_even;
    member.member_index = stripes.position(parent.stripe_group, parent.die, read.die);
    member_jobs++;

    what = $sformatf("%s requested after the parent failed its soft rung", member.name());
    eu_check::check(reached_rebuild(parent), what);
    check_member_window(parent, member, read);
    parent.members.push_back(member);
    member_of[k] = member;
    list_soft_job(member);
    add_read(member, read);
    return 1;
  endfunction

  function bit reached_rebuild(eu_job parent);
    eu_prediction p = predict(parent);
    return p.path == eu_pkg::PATH_REBUILD;
  endfunction

  // Members are requested in increasing die order with at most ACC_MEMBERS in
  // flight, and none after an erased member has aborted the rebuild
  function void check_member_window(eu_job parent, eu_job member, eu_read read);
    int others[$];
    int in_flight = 0;
    stripes.others(parent.stripe_group, parent.die, others);
    for (int j = 0; j < member.member_index; j++) begin
      eu_job        earlier = member_on(parent, others[j]);
      eu_prediction p;
      eu_read       final_read;
      if (earlier == null) begin
        in_flight++;
        continue;
      end
      p = predict(earlier);
      if (!p.complete) begin
        in_flight++;
        continue;
      end
      final_read = earlier.reads[p.read_index];
      if (!final_read.all_delivered || final_read.planes_cycle >= read.offer_cycle) in_flight++;
      if (p.outcome == eu_pkg::OUTCOME_ERASED && final_read.all_delivered) begin
        eu_check::check(read.offer_cycle <= final_read.planes_cycle + ABORT_MARGIN, $sformatf(
                        "%s read at %0d, after erased %s at %0d", member.name(), read.offer_cycle,
                        earlier.name(), final_read.planes_cycle));
      end
    end
    eu_check::check(in_flight < eu_pkg::ACC_MEMBERS, $sformatf(
                    "%s requested with %0d earlier members in flight", member.name(), in_flight));
  endfunction

  // ---------------------------------------------------------------------------
  // Give-up of a first read with sensings
  // ---------------------------------------------------------------------------
  // Only an up-front read whose hard plane failed eu_bf or its guard, with
  // both sensings in without error, can give up instead of waiting for eu_ms
  function bit can_give_up(eu_read read);
    if (read.index != 0 || read.owner == null || !read.owner.upfront || !read.sensings) return 0;
    if (!read.all_delivered) return 0;
    evaluate(read);
    return !read.hard_failed && read.verdict == eu_pkg::VERDICT_DECODE && read.bf_ran
        && !read.guard_ok && !read.sensing_failed && read.ms_ran;
  endfunction

  // Fewest cycles from the last plane of a read to the end of its eu_ms decode:
  // the 73-cycle load and the write stream of the largest iteration count at
  // or below the decode's in the table of section 7.4 of the functional
  // specification. A decode of no iterations proves nothing.
  static function longint ms_floor(int iterations);
    if (iterations >= 20) return eu_pkg::CW_BEATS + 11154;
    if (iterations >= 5) return eu_pkg::CW_BEATS + 2814;
    if (iterations >= 1) return eu_pkg::CW_BEATS + 590;
    return 0;
  endfunction

  // A second read after a min-sum success, or sooner than that decode could
  // have ended, proves a give-up. After a min-sum failure it may be either.
  function void note_give_up(eu_job job, eu_read next);
    eu_read first;
    if (job.reads.size() != 1) return;
    first = job.reads[0];
    if (first.give_up_judged || !can_give_up(first)) return;
    if (first.ms_guard_ok || next.offer_cycle < first.planes_cycle + ms_floor(first.ms_iterations))
    begin
      first.gave_up = 1'b1;
      give_ups++;
    end else begin
      first.give_up_open = 1'b1;
      open_give_ups++;
    end
    judge_give_up(job, first, next);
  endfunction

  // ---------------------------------------------------------------------------
  // Room for a give-up
  // ---------------------------------------------------------------------------
  // A first read gives up only when C + (1 if U > 0) > NUM_SOFT at its
  // decision, or C + 1 + (1 if U > 0) > NUM_SOFT within 3 cycles after a
  // leave, C holding the job itself. The decision falls between the last
  // plane of the read and the offer of the next one. Over that window the
  // other jobs are given every state the ports leave possible, and a give-up
  // that no cycle allows fails. When no cycle allows one, a second read that
  // cannot be told from a failed eu_ms decode is taken as that decode.
  function void judge_give_up(eu_job job, eu_read first, eu_read next);
    eu_span_t possible[$];
    eu_span_t certain [$];
    longint   from = first.planes_cycle;
    longint   to = next.offer_cycle;
    int       counted;
    int       uncounted;
    bit       allowed;
    bit       shown;
    string    what;

    first.give_up_judged = 1'b1;
    foreach (soft_jobs[i]) begin
      if (soft_jobs[i] == job) continue;
      job_spans(soft_jobs[i], i, to, possible, certain);
    end
    foreach (live[tag]) parent_spans(live[tag], -1 - tag, possible);

    shown   = give_up_room(certain, from, to, 1'b0, counted, uncounted);
    allowed = give_up_room(possible, from, to, 1'b1, counted, uncounted);
    what = $sformatf(
        "%s first read gave up between cycles %0d and %0d with at most %0d other jobs counted and %0d reads uncounted, %0d soft slots",
        job.name(), from, to, counted, uncounted, cfg.pool_size[eu_pkg::POOL_SOFT]);
    if (first.gave_up) begin
      eu_check::check(allowed, what);
      if (shown) give_ups_shown++;
      else if (allowed) give_ups_undecided++;
    end else if (!allowed) begin
      first.give_up_open = 1'b0;
      open_give_ups--;
      open_ruled_out++;
    end
  endfunction

  // Whether some cycle of the window lets a give-up through. Each job holds
  // the union of the states of its spans at that cycle, and a job that may be
  // either uncounted or counted is taken as whichever helps more.
  function bit give_up_room(const ref eu_span_t spans[$], input longint from, input longint to,
                            input bit leaves, output int most_counted, output int most_uncounted);
    longint points[$];
    int     slots = cfg.pool_size[eu_pkg::POOL_SOFT];
    bit     room = 1'b0;

    most_counted   = 0;
    most_uncounted = 0;
    points.push_back(from);
    foreach (spans[i]) begin
      if (spans[i].lo > from && spans[i].lo <= to) points.push_back(spans[i].lo);
      if (spans[i].hi >= from && spans[i].hi < to) points.push_back(spans[i].hi + 1);
    end

    foreach (points[p]) begin
      longint t = points[p];
      int     state [int];
      int     only_uncounted = 0;
      int     only_counted = 0;
      int     either = 0;
      bit     after_leave = 1'b0;
      int     counted;
      int     with_uncounted;
      int     slack;

      foreach (spans[i]) begin
        if (spans[i].lo > t || spans[i].hi < t) continue;
        if (!state.exists(spans[i].owner)) state[spans[i].owner] = 0;
        state[spans[i].owner] |= spans[i].kind;
      end
      foreach (state[o]) begin
        int kind = state[o];
        if ((kind & SPAN_LEAVE) != 0 && leaves) after_leave = 1'b1;
        case (kind & (SPAN_UNCOUNTED | SPAN_COUNTED))
          SPAN_UNCOUNTED: only_uncounted++;
          SPAN_COUNTED: only_counted++;
          SPAN_UNCOUNTED | SPAN_COUNTED: either++;
          default: ;
        endcase
      end

      counted        = only_counted + either;
      with_uncounted = only_uncounted > 0 ? counted : either > 0 ? counted - 1 : -1;
      slack          = after_leave ? 1 : 0;
      if (counted > most_counted) most_counted = counted;
      if (only_uncounted + either > most_uncounted) most_uncounted = only_uncounted + either;
      if (counted + 1 + slack > slots) room = 1'b1;
      if (with_uncounted >= 0 && with_uncounted + 2 + slack > slots) room = 1'b1;
    end
    return room;
  endfunction

  function void add_span(ref eu_span_t spans[$], input longint lo, input longint hi,
                         input int owner, input int kind);
    eu_span_t span;
    if (hi < lo) return;
    span.lo    = lo;
    span.hi    = hi;
    span.owner = owner;
    span.kind  = kind;
    spans.push_back(span);
  endfunction

  static function longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  static function longint plus(longint cycle, longint margin);
    return cycle == FOREVER ? FOREVER : cycle + margin;
  endfunction

  // Last cycle by which the job's count of read i has ended: the offer of the
  // next read, or its completion, and never before its sensings are in
  function longint count_end(eu_job job, int i);
    eu_read read = job.reads[i];
    longint visible = FOREVER;
    if (i + 1 < job.reads.size()) visible = job.reads[i+1].offer_cycle;
    else if (job.member && job.parent.done) visible = job.parent.done_cycle + LATE_MEMBER_CYCLES;
    else if (!job.member && job.done) visible = job.done_cycle;
    if (read.sensings) visible = later(visible, read.all_delivered ? read.planes_cycle : FOREVER);
    return plus(visible, EVENT_MARGIN);
  endfunction

  // First cycle at which the step of a read can have ended. An eu_bf failure
  // is reported no sooner than 17 cycles after its last beat plus a step for
  // every column of the iterations before the last (section 6.7 of the
  // functional specification), and a read with sensings ends after its last
  // plane.
  function longint step_floor(eu_read read);
    longint floor = read.last_cycle;
    if (!read.delivered) return FOREVER;
    evaluate(read);
    if (read.sensings && read.all_delivered) floor = later(floor, read.planes_cycle);
    if (read.bf_ran && !read.guard_ok && read.iterations > 0)
      floor = later(floor, read.last_cycle + 17 + longint'(eu_pkg::CW_BEATS) * (read.iterations - 1));
    return floor;
  endfunction

  // Spans of one other job up to the end of a window. Possible spans reach
  // back to the earliest leave that the ports allow and on to the latest
  // release of a count. Certain spans run from an offer or a verdict to the
  // last plane, and stop where a deadline may have ended the job.
  function void job_spans(eu_job job, int owner, longint to, ref eu_span_t possible[$],
                          ref eu_span_t certain[$]);
    int     retries = cfg.retry_count;
    int     count = job.reads.size();
    longint cut = deadline_cycle(job) - cfg.tick_prescale;
    longint after_end;

    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      longint lo = i == 0 ? job.start_cycle : step_floor(job.reads[i-1]);
      longint verdict = read.delivered ? read.last_cycle + VERDICT_MARGIN : FOREVER;
      longint settled = read.all_delivered ? read.planes_cycle + VERDICT_MARGIN : FOREVER;
      bit     decode;
      if (!read.sensings || read.patrol) continue;
      if (lo > read.offer_cycle) lo = read.offer_cycle;
      if (lo > to) break;
      add_span(possible, lo, read.offer_cycle + LEAVE_CYCLES, owner, SPAN_LEAVE);
      if (read.delivered) evaluate(read);
      decode = read.delivered && !read.hard_failed && read.verdict == eu_pkg::VERDICT_DECODE;

      if (read.soft_rung) begin
        add_span(possible, lo, decode ? count_end(job, i) : later(verdict, settled), owner,
                 SPAN_COUNTED);
        add_span(certain, read.offer_cycle + LEAVE_CYCLES, read.delivered ? read.last_cycle : to,
                 owner, SPAN_COUNTED);
      end else begin
        add_span(possible, lo, read.hard_failed ? settled : verdict, owner, SPAN_UNCOUNTED);
        if (decode) add_span(possible, read.last_cycle, count_end(job, i), owner, SPAN_COUNTED);
        add_span(certain, read.offer_cycle + LEAVE_CYCLES, read.delivered ? read.last_cycle : to,
                 owner, SPAN_UNCOUNTED);
      end
      if (decode && !read.guard_ok && read.all_delivered)
        add_span(certain, read.last_cycle + VERDICT_MARGIN, read.planes_cycle, owner, SPAN_COUNTED);
    end

    // Certain spans end where the sweep may have ended the job
    foreach (certain[i]) if (certain[i].owner == owner && certain[i].hi > cut) certain[i].hi = cut;

    // A read with sensings that has not been offered yet may already be out
    after_end = job.member ? FOREVER : job.done ? job.done_cycle + EVENT_MARGIN : FOREVER;
    if (count == 0 && job.upfront) begin
      add_span(possible, job.start_cycle, after_end, owner, SPAN_UNCOUNTED);
      add_span(possible, job.start_cycle, after_end, owner, SPAN_LEAVE);
    end else if (count == retries + 1 && job.reads[count-1].delivered) begin
      add_span(possible, step_floor(job.reads[count-1]), after_end, owner, SPAN_COUNTED);
      add_span(possible, step_floor(job.reads[count-1]), after_end, owner, SPAN_LEAVE);
    end
    foreach (job.late_reads[i]) begin
      eu_read read = job.late_reads[i];
      longint last = read.all_delivered ? read.planes_cycle + VERDICT_MARGIN : FOREVER;
      if (!read.sensings) continue;
      add_span(possible, job.start_cycle, last, owner, SPAN_UNCOUNTED | SPAN_COUNTED);
      add_span(possible, job.start_cycle, read.offer_cycle + LEAVE_CYCLES, owner, SPAN_LEAVE);
    end
  endfunction

  // Members of a rebuild that no descriptor has shown yet, whose blocks are
  // over the threshold, may have first reads out uncounted
  function void parent_spans(eu_job parent, int owner, ref eu_span_t possible[$]);
    int     others[$];
    longint lo;
    if (!parent.stripe_en || parent.reads.size() == 0 || !reached_rebuild(parent)) return;
    lo = parent.reads[$].last_cycle;
    stripes.others(parent.stripe_group, parent.die, others);
    foreach (others[i]) begin
      eu_pkg::eu_record_t value = record(others[i], parent.block);
      if (member_on(parent, others[i]) != null) continue;
      if (cfg.break_even == 0 || int'(value.error_pages) < cfg.break_even) continue;
      add_span(possible, lo, FOREVER, owner, SPAN_UNCOUNTED);
      add_span(possible, lo, FOREVER, owner, SPAN_LEAVE);
      return;
    end
  endfunction

  function void list_soft_job(eu_job job);
    if (job.soft_listed) return;
    job.soft_listed = 1'b1;
    soft_jobs.push_back(job);
  endfunction

  // Jobs whose spans all end before the start of every live job
  function void prune_soft_jobs();
    longint oldest = FOREVER;
    eu_job  kept  [$];
    accepts_since_prune = 0;
    foreach (live[tag]) if (live[tag].start_cycle < oldest) oldest = live[tag].start_cycle;
    foreach (member_of[k]) if (member_of[k].start_cycle < oldest) oldest = member_of[k].start_cycle;
    foreach (soft_jobs[i]) begin
      eu_job  job = soft_jobs[i];
      eu_job  top = job.member ? job.parent : job;
      longint last = top.done ? top.done_cycle + LATE_MEMBER_CYCLES : FOREVER;
      foreach (job.reads[r]) begin
        if (!job.reads[r].all_delivered) last = FOREVER;
        else last = later(last, job.reads[r].planes_cycle + LATE_MEMBER_CYCLES);
      end
      foreach (job.late_reads[r]) if (!job.late_reads[r].all_delivered) last = FOREVER;
      if (last == FOREVER || last >= oldest) kept.push_back(job);
      else job.soft_listed = 1'b0;
    end
    soft_jobs = kept;
  endfunction

  // Rung, offset, sensings and pool of the next read of a job
  function void expect_read(eu_job job, eu_read read);
    int    retries = cfg.retry_count;
    bit    sensed;
    int    pool;
    string what;

    if (read.index == 0) begin
      sensed     = job.upfront;
      read.entry = job.upfront ? int'(job.record.best_retry) : 0;
    end else if (read.index <= retries) begin
      sensed     = 1'b0;
      read.entry = read.index;
    end else begin
      what = $sformatf("%s read %0d within %0d retries and the soft rung", job.name(), read.index,
                       retries);
      eu_check::check(read.index == retries + 1, what);
      sensed         = 1'b1;
      read.soft_rung = 1'b1;
      read.entry     = lowest_weight_entry(job);
    end

    if (sensed) pool = int'(eu_pkg::POOL_SOFT);
    else pool = job.member ? int'(eu_pkg::POOL_REBUILD) : int'(eu_pkg::POOL_NORMAL);
    what = $sformatf("%s read %0d offset %0d, expected %0d (entry %0d)", job.name(), read.index,
                     read.offset, cfg.read_offset(job.ptype, read.entry), read.entry);
    eu_check::check(read.offset == cfg.read_offset(job.ptype, read.entry), what);
    what = $sformatf("%s read %0d sensings %0b pool %0d patrol %0b, expected sensings %0b pool %0d",
                     job.name(), read.index, read.sensings, read.pool, read.patrol, sensed, pool);
    eu_check::check(read.sensings == sensed && read.pool == pool && !read.patrol, what);
    if (sensed) begin
      what = $sformatf("%s read %0d soft delta %0d, expected %0d", job.name(), read.index,
                       read.soft_delta, cfg.soft_delta);
      eu_check::check(read.soft_delta == cfg.soft_delta, what);
    end
  endfunction

  // Entry of the Hard or Retry read with the lowest syndrome weight, the first
  // of equal weights
  function int lowest_weight_entry(eu_job job);
    int lowest = -1;
    int entry = -1;
    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      evaluate(read);
      if (read.hard_failed) continue;
      if (lowest < 0 || read.weight < lowest) begin
        lowest = read.weight;
        entry  = read.entry;
      end
    end
    eu_check::check(entry >= 0, $sformatf(
                    "%s has a read with a verdict before its soft rung", job.name()));
    return entry < 0 ? 0 : entry;
  endfunction

  function void on_delivered(eu_read read);
    if (read.owner != null) evaluate(read);
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one read
  // ---------------------------------------------------------------------------
  function void evaluate(eu_read read);
    bit ok;
    int iterations;
    int corrected;
    if (read.predicted) return;
    read.predicted      = 1'b1;
    read.hard_failed    = read.plan.fault != FAULT_NONE && read.plan.fault_plane == 0;
    read.sensing_failed = read.sensings && read.plan.fault != FAULT_NONE && read.plan.fault_plane != 0;
    if (read.hard_failed) return;
    read.verdict =
        eu_ref_code::verdict(read.hard, cfg.erased_zeros, read.crc_ok, read.weight, read.zeros);
    if (read.verdict != eu_pkg::VERDICT_DECODE) return;
    cfg.bf.decode(read.hard, ok, iterations, corrected, read.decisions);
    read.bf_ran     = 1'b1;
    read.decode_ok  = ok;
    read.iterations = iterations;
    read.corrected  = corrected;
    read.guard_ok   = ok && eu_ref_crc::fields_ok(read.decisions);
    if (read.guard_ok || !read.sensings || read.sensing_failed) return;
    soft_decode(read);
  endfunction

  // Soft codes {plane 2, plane 1, plane 0} through one LLR table
  function void soft_llrs(const ref eu_cw_t hard, const ref eu_cw_t high, const ref eu_cw_t low,
                          input int table_index, ref eu_llrs_t llr);
    eu_llr_table_t entries = cfg.llr[table_index];
    eu_ref_llr::llrs_of(hard, high, low, entries, llr);
  endfunction

  function void soft_decode(eu_read read);
    eu_llrs_t llr;
    bit       ok;
    int       iterations;
    int       corrected;

    read.llr_table = cfg.llr_table(read.owner.ptype, int'(read.owner.record.llr_field));
    soft_llrs(read.hard, read.high, read.low, read.llr_table, llr);
    cfg.ms.decode(llr, ok, iterations, corrected, read.ms_decisions);
    read.ms_ran        = 1'b1;
    read.ms_ok         = ok;
    read.ms_iterations = iterations;
    read.ms_corrected  = ok ? corrected : 0;
    read.ms_guard_ok   = ok && eu_ref_crc::fields_ok(read.ms_decisions);
    soft_reads++;
  endfunction

  // The ladder replayed over the planes that were delivered. A step with
  // sensings ends only once every plane is in, unless it completes first.
  function eu_prediction predict(eu_job job);
    eu_prediction p = new();
    int           retries = cfg.retry_count;
    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      if (!read.delivered) return p;
      evaluate(read);
      p.read_index = i;
      p.retries    = i < retries ? i : retries;
      p.path       = eu_pkg::PATH_BYPASS;
      if (!read.hard_failed) begin
        case (read.verdict)
          eu_pkg::VERDICT_CLEAN: begin
            p.complete = 1'b1;
            p.outcome  = eu_pkg::OUTCOME_CLEAN;
            eu_ref_code::host_of(read.hard, p.data);
            if (job.member) copy_codeword(p.source, read.hard);
            return p;
          end
          eu_pkg::VERDICT_ERASED: begin
            p.complete = 1'b1;
            p.outcome  = eu_pkg::OUTCOME_ERASED;
            return p;
          end
          default: begin
            if (read.guard_ok) begin
              p.complete   = 1'b1;
              p.outcome    = eu_pkg::OUTCOME_CORRECTED;
              p.path       = eu_pkg::PATH_BF;
              p.iterations = read.iterations;
              p.corrected  = read.corrected;
              eu_ref_code::host_of(read.decisions, p.data);
              if (job.member) copy_codeword(p.source, read.decisions);
              return p;
            end
            if (read.ms_ran && !read.all_delivered) return p;
            if (read.ms_guard_ok && !read.gave_up) begin
              p.complete   = 1'b1;
              p.outcome    = eu_pkg::OUTCOME_CORRECTED;
              p.path       = eu_pkg::PATH_MS;
              p.iterations = read.ms_iterations;
              p.corrected  = read.ms_corrected;
              eu_ref_code::host_of(read.ms_decisions, p.data);
              if (job.member) copy_codeword(p.source, read.ms_decisions);
              return p;
            end
          end
        endcase
      end
      if (!read.all_delivered) return p;

      // A failed soft rung is final unless the request named a stripe group
      if (read.soft_rung) begin
        p.complete   = 1'b1;
        p.outcome    = eu_pkg::OUTCOME_UNCORRECTABLE;
        p.path       = eu_pkg::PATH_MS;
        p.retries    = retries;
        last_decode(job, i, p);
        if (job.stripe_en && !job.member) predict_rebuild(job, p);
        return p;
      end
    end
    return p;
  endfunction

  // An uncorrectable status carries the job's last decode, eu_ms of a read
  // counting after its eu_bf, and no decode at all when every read failed
  // before one. A failed decode corrected no bits. A read that gave up had
  // its eu_bf decode only, and one that may have given up allows both.
  function void last_decode(eu_job job, int last, eu_prediction p);
    p.iterations      = 0;
    p.corrected       = 0;
    p.corrected_known = 1'b1;
    p.alternative     = 1'b0;
    for (int i = last; i >= 0; i--) begin
      eu_read read = job.reads[i];
      if (read.ms_ran && !read.gave_up) begin
        p.iterations      = read.ms_iterations;
        p.corrected_known = !read.ms_ok;
        if (read.give_up_open) begin
          p.alternative         = 1'b1;
          p.alt_iterations      = read.iterations;
          p.alt_corrected_known = !read.decode_ok;
        end
        return;
      end
      if (read.bf_ran) begin
        p.iterations      = read.iterations;
        p.corrected_known = !read.decode_ok;
        return;
      end
    end
  endfunction

  // The Rebuild rung: the XOR of every other member's systematic beats, with K
  // in both CRC fields when an even number of members is XORed
  function void predict_rebuild(eu_job job, eu_prediction p);
    int     others[$];
    int     count = 0;
    bit     open = 0;
    bit     failed = 0;
    eu_cw_t sum;

    p.path             = eu_pkg::PATH_REBUILD;
    p.iterations       = 0;
    p.corrected        = 0;
    p.corrected_known  = 1'b1;
    p.iterations_known = 1'b1;
    stripes.others(job.stripe_group, job.die, others);

    // A stripe without the failed die or without another member ends at once.
    // No codeword reaches the guard, so the corrected count is left to the design.
    if (!stripes.has(job.stripe_group, job.die) || others.size() == 0) begin
      p.corrected_known = 1'b0;
      return;
    end

    foreach (sum[b]) sum[b] = '0;
    foreach (others[i]) begin
      eu_job        member = member_on(job, others[i]);
      eu_prediction q;
      if (member == null) begin
        open = 1'b1;
        continue;
      end
      q = predict(member);
      if (!q.complete) begin
        open = 1'b1;
      end else if (q.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED}) begin
        /* verilator unroll_disable */
        for (int b = 0; b < eu_pkg::META_BEAT; b++) sum[b] ^= q.source[b];
        sum[eu_pkg::META_BEAT][255:0] ^= q.source[eu_pkg::META_BEAT][255:0];
        count++;
      end else begin
        failed = 1'b1;
      end
    end

    // An aborted rebuild has no rebuilt codeword either
    if (failed) begin
      p.corrected_known = 1'b0;
      return;
    end
    if (open) begin
      p.complete = 1'b0;
      return;
    end

    p.rebuilt = 1'b1;
    if (count % 2 == 0) begin
      sum[eu_pkg::META_BEAT][eu_pkg::CRC_A_LSB+:16] ^= crc_k;
      sum[eu_pkg::META_BEAT][eu_pkg::CRC_B_LSB+:16] ^= crc_k;
    end
    if (eu_ref_crc::fields_ok(sum)) begin
      p.outcome = eu_pkg::OUTCOME_CORRECTED;
      eu_ref_code::host_of(sum, p.data);
    end
  endfunction

  // Member checks once the parent has completed, and its members retired
  function void close_rebuild(eu_job job, eu_completion c);
    foreach (job.members[i]) begin
      eu_job        member = job.members[i];
      eu_prediction q = predict(member);
      member_of.delete(member.key());
      if (c.status.outcome == eu_pkg::OUTCOME_DEADLINE || !q.complete) continue;
      eu_check::check(q.read_index == member.reads.size() - 1, $sformatf(
                      "%s has %0d reads, its result came from read %0d", member.name(),
                      member.reads.size(), q.read_index));
      if (q.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED})
        learn_offset(member, q);
    end
    completed_parents.push_back(job);
  endfunction

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  function void on_completion(eu_completion c);
    eu_job job;
    if (!live.exists(c.tid)) begin
      eu_check::fail(
          $sformatf(
          "completion for tid %0d with no live request (outcome %0d)", c.tid, c.status.outcome));
      return;
    end
    job = live[c.tid];
    live.delete(c.tid);
    live_keys.delete(job.key());
    job.done         = 1'b1;
    job.outcome      = eu_pkg::outcome_e'(c.status.outcome);
    job.path         = eu_pkg::path_e'(c.status.path);
    job.retries      = int'(c.status.retries);
    job.done_cycle   = c.last_cycle;
    ended[job.key()] = job;
    completions++;
    last_completion_cycle = c.last_cycle;
    count_by_outcome[c.status.outcome]++;
    judge(job, c);
    if (job.stripe_en) close_rebuild(job, c);
  endfunction

  function bit zero_beat(eu_completion c);
    return c.beats.size() == 1 && c.beats[0] == '0;
  endfunction

  function void judge(eu_job job, eu_completion c);
    eu_prediction       p = predict(job);
    eu_pkg::eu_status_t s = c.status;
    string              who = job.name();
    longint             due = deadline_cycle(job);
    string              what;

    if (job.deadline_set) begin
      what = $sformatf("%s completed at %0d, deadline cycle %0d", who, c.last_cycle, due);
      eu_check::check(c.last_cycle <= due + cfg.deadline_slack, what);
    end

    if (s.outcome == eu_pkg::OUTCOME_DEADLINE) begin
      what =
          $sformatf("%s deadline completion at %0d, deadline cycle %0d", who, c.first_valid, due);
      eu_check::check(c.first_valid + cfg.tick_prescale >= due, what);
      eu_check::check(zero_beat(c), $sformatf("%s deadline completion is one zero beat", who));
      if (p.complete && p.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_ERASED}) begin
        longint final_cycle = job.reads[p.read_index].last_cycle;
        what = $sformatf(
            "%s ended by deadline although read %0d was %s at %0d",
            who,
            p.read_index,
            p.outcome.name(),
            final_cycle
        );
        eu_check::check(final_cycle + 2000 > due, what);
      end
      judge_deadline(job, s, p);
      return;
    end

    if (!p.complete) begin
      eu_check::fail($sformatf(
                     "%s completed (outcome %0d path %0d iterations %0d corrected %0d) after %0d reads, none of them final",
                     who, s.outcome, s.path, s.iterations, s.corrected, job.reads.size()));
      return;
    end
    eu_check::check(
        p.read_index == job.reads.size() - 1, $sformatf(
        "%s has %0d reads, the outcome came from read %0d", who, job.reads.size(), p.read_index));
    eu_check::check(s.outcome == p.outcome, $sformatf(
                    "%s outcome %0d, expected %s", who, s.outcome, p.outcome.name()));
    eu_check::check(int'(s.retries) == p.retries, $sformatf(
                    "%s retries %0d, expected %0d", who, s.retries, p.retries));

    if (p.path == eu_pkg::PATH_REBUILD) begin
      if (p.outcome == eu_pkg::OUTCOME_CORRECTED) rebuilds_corrected++;
      else rebuilds_failed++;
    end
    if (p.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED}) begin
      judge_data(job, c, p);
      if (p.path != eu_pkg::PATH_REBUILD) learn_offset(job, p);
    end else begin
      eu_check::check(zero_beat(c), $sformatf(
                      "%s status completion is one zero beat (%0d beats)", who, c.beats.size()));
      judge_fields(job, c, p);
    end
  endfunction

  // A deadline completion carries 0 iterations and the path and retries of the
  // job's rung when it was marked ended. The sweep marks it at some cycle of
  // its pass, so once the last read has delivered a failure the job may
  // already be on its next rung, and either rung is accepted. The corrected
  // count is left to the design, because no decode completes the job.
  function void judge_deadline(eu_job job, eu_pkg::eu_status_t s, eu_prediction p);
    string         who = job.name();
    int            count = job.reads.size();
    int            retry_count = cfg.retry_count;
    eu_pkg::path_e path_now = eu_pkg::PATH_BF;
    eu_pkg::path_e path_next = eu_pkg::PATH_BF;
    int            retries_now = 0;
    int            retries_next = 0;
    bit            moved = 1'b0;
    string         what;

    // Rung of the last read and the one after it
    if (count > 0) begin
      eu_read last = job.reads[count-1];
      bit     finished = p.complete && p.read_index == count - 1 && p.path != eu_pkg::PATH_REBUILD
          && p.outcome != eu_pkg::OUTCOME_UNCORRECTABLE;
      retries_now  = count - 1 < retry_count ? count - 1 : retry_count;
      retries_next = retries_now;
      moved        = last.delivered && !finished;
      if (last.soft_rung) begin
        path_now  = eu_pkg::PATH_MS;
        path_next = eu_pkg::PATH_REBUILD;
        moved     = moved && job.stripe_en;
      end else begin
        path_next    = count <= retry_count ? eu_pkg::PATH_BF : eu_pkg::PATH_MS;
        retries_next = count < retry_count ? count : retry_count;
      end
    end

    eu_check::check(s.iterations == 0, $sformatf(
                    "%s deadline completion iterations %0d, expected 0", who, s.iterations));
    what = $sformatf("%s deadline completion path %0d, expected %s%s", who, s.path, path_now.name(),
                     moved ? $sformatf(" or %s", path_next.name()) : "");
    eu_check::check(s.path == path_now || (moved && s.path == path_next), what);
    what = $sformatf("%s deadline completion retries %0d, expected %0d%s", who, s.retries,
                     retries_now, moved ? $sformatf(" or %0d", retries_next) : "");
    eu_check::check(int'(s.retries) == retries_now || (moved && int'(s.retries) == retries_next),
                    what);
  endfunction

  function void judge_fields(eu_job job, eu_completion c, eu_prediction p);
    eu_pkg::eu_status_t s = c.status;
    string              who = job.name();
    eu_check::check(s.path == p.path, $sformatf(
                    "%s path %0d, expected %s", who, s.path, p.path.name()));

    // The eu_bf decode of a first read that gave up unseen
    if (p.alternative && int'(s.iterations) == p.alt_iterations
        && (!p.alt_corrected_known || s.corrected == 0)) begin
      eu_check::check(1'b1, $sformatf("%s status of the eu_bf decode of a give-up", who));
      return;
    end
    if (p.iterations_known) begin
      eu_check::check(int'(s.iterations) == p.iterations, $sformatf(
                      "%s iterations %0d, expected %0d", who, s.iterations, p.iterations));
    end
    if (p.corrected_known) begin
      eu_check::check(int'(s.corrected) == p.corrected, $sformatf(
                      "%s corrected %0d, expected %0d", who, s.corrected, p.corrected));
    end
  endfunction

  // A success away from the best offset moves it to the completing read's entry
  function void learn_offset(eu_job job, eu_prediction p);
    longint             k = block_key(job.die, job.block);
    eu_pkg::eu_record_t value = record(job.die, job.block);
    int                 entry = job.reads[p.read_index].entry;
    if (int'(value.best_retry) == entry) return;
    value.best_retry = eu_pkg::RETRY_W'(entry);
    records[k]       = value;
  endfunction

  function void judge_data(eu_job job, eu_completion c, eu_prediction p);
    eu_pkg::eu_status_t s = c.status;
    string              who = job.name();
    longint             k = job.key();
    int                 wrong = 0;
    int                 wrong_page = 0;
    eu_host_t           page;

    eu_check::check(s.path == p.path, $sformatf(
                    "%s path %0d, expected %s", who, s.path, p.path.name()));
    eu_check::check(int'(s.iterations) == p.iterations, $sformatf(
                    "%s iterations %0d, expected %0d", who, s.iterations, p.iterations));
    eu_check::check(int'(s.corrected) == p.corrected, $sformatf(
                    "%s corrected %0d, expected %0d", who, s.corrected, p.corrected));
    eu_check::check(c.beats.size() == eu_pkg::HOST_BEATS, $sformatf(
                    "%s completion has %0d beats", who, c.beats.size()));
    if (c.beats.size() != eu_pkg::HOST_BEATS) return;

    foreach (p.data[b]) if (c.beats[b] != p.data[b]) wrong++;
    eu_check::check(wrong == 0, $sformatf("%s data equals the model (%0d beats differ)", who, wrong
                    ));
    if (media.programmed(k)) begin
      eu_ref_code::host_of(media.stored[k].data, page);
      foreach (page[b]) if (c.beats[b] != page[b]) wrong_page++;
      if (job.stale_stripe && p.path == eu_pkg::PATH_REBUILD)
        eu_check::check(wrong_page > 0, $sformatf(
                        "%s rebuilt from a stale stripe differs from the page written", who));
      else
        eu_check::check(wrong_page == 0, $sformatf(
                        "%s data equals the page written (%0d beats differ)", who, wrong_page));
    end

    if (p.outcome == eu_pkg::OUTCOME_CORRECTED && p.path == eu_pkg::PATH_BF) begin
      decoded++;
      decoded_iterations += p.iterations;
    end
    if (p.outcome == eu_pkg::OUTCOME_CORRECTED && p.path == eu_pkg::PATH_MS) soft_decoded++;
    if (p.outcome == eu_pkg::OUTCOME_CLEAN) begin
      eu_read read = job.reads[p.read_index];
      int first = int'(c.first_valid - read.last_cycle);
      int last = int'(c.last_cycle - read.last_cycle);
      latency_samples++;
      if (first > worst_first) worst_first = first;
      if (last > worst_last) worst_last = last;
      if (cfg.check_latency) begin
        eu_check::check(
            first <= cfg.first_beat_limit, $sformatf(
            "%s first host beat at cycle %0d, target %0d", who, first, cfg.first_beat_limit));
        eu_check::check(last <= cfg.last_beat_limit, $sformatf(
                        "%s last host beat at cycle %0d, target %0d", who, last, cfg.last_beat_limit
                        ));
      end
    end
  endfunction
endclass
