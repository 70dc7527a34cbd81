// =============================================================================
// eu_patrol_model.svh : patrol pass prediction and read checks
// =============================================================================

// One list entry of the pass in progress
class eu_patrol_entry;
  localparam int COUNT_LIMIT = 4095;
  localparam int CODEWORDS = 4;

  int     index;
  int     die;
  int     block;
  int     pages;
  bit     skip;
  int     next_page;
  int     next_cw;
  int     reads;
  bit     started;
  bit     finished;
  bit     marked        [int];
  bit     last_marked;
  eu_read last;
  longint first_cycle;
  longint finish_cycle;

  function int count();
    return marked.size() > COUNT_LIMIT ? COUNT_LIMIT : marked.size();
  endfunction

  function string name();
    return $sformatf("patrol entry %0d (die %0d block %0d)", index, die, block);
  endfunction
endclass

class eu_patrol_model;
  eu_env_cfg      cfg;
  eu_scoreboard   board;

  eu_patrol_entry entries      [$];
  eu_read         in_flight    [int];
  bit             running;
  bit             stopped;
  longint         start_cycle;
  longint         stop_cycle;

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  longint         reads;
  longint         pass_reads;
  longint         errors_seen;
  int             passes;
  int             worst_in_flight;

  function new(eu_env_cfg cfg, eu_scoreboard board);
    this.cfg   = cfg;
    this.board = board;
  endfunction

  // A reset stops the pass and clears the block's list state
  function void flush();
    entries.delete();
    in_flight.delete();
    running = 0;
    stopped = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass control as the test drives it
  // ---------------------------------------------------------------------------
  function void begin_pass(int dies[$], int blocks[$]);
    entries.delete();
    in_flight.delete();
    foreach (dies[i]) begin
      eu_patrol_entry entry = new();
      entry.index = i;
      entry.die   = dies[i];
      entry.block = blocks[i];
      entry.pages = cfg.patrol_pages;
      entry.skip  = board.record(dies[i], blocks[i]).detected;
      entries.push_back(entry);
    end
    running     = 1;
    stopped     = 0;
    pass_reads  = 0;
    start_cycle = eu_check::now();
  endfunction

  function void stop();
    stopped    = 1;
    stop_cycle = eu_check::now();
  endfunction

  function bit pass_done();
    foreach (entries[i]) if (!entries[i].skip && !entries[i].finished) return 0;
    return 1;
  endfunction

  function int blocks_to_write();
    int total = 0;
    foreach (entries[i]) if (!entries[i].skip) total++;
    return total;
  endfunction

  function void end_pass();
    running = 0;
    passes++;
  endfunction

  function eu_patrol_entry entry_of(int die, int block);
    foreach (entries[i]) if (entries[i].die == die && entries[i].block == block) return entries[i];
    return null;
  endfunction

  // Record expected after the pass, with the ladder's best offset kept
  function eu_pkg::eu_record_t expected_record(eu_patrol_entry entry);
    eu_pkg::eu_record_t value = board.record(entry.die, entry.block);
    if (entry.skip || !entry.finished) return value;
    value.error_pages = eu_pkg::ERRCNT_W'(entry.count());
    value.detected    = 1'b1;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  // The channel's view when the descriptor was first offered: whether its die
  // had nothing outstanding at some cycle since its last patrol read, and the
  // patrol reads outstanding there. A cursor checks DIE_IDLE when it requests
  // and the record lookup follows, so a host read may reach the die first.
  function void on_descriptor(eu_read read, bit idle_seen, int patrol_busy);
    eu_patrol_entry entry;
    string          what = $sformatf(
        "patrol read job %0d die %0d block %0d page %0d cw %0d",
        read.job,
        read.die,
        read.block,
        read.page,
        read.cw
    );
    reads++;
    pass_reads++;

    eu_check::check(read.offset == 0 && !read.sensings && read.pool == int'(eu_pkg::POOL_NORMAL),
                    $sformatf("%s is one hard sensing at offset 0 from the normal pool (offset %0d, sensings %0b, pool %0d)",
                              what, read.offset, read.sensings, read.pool));
    eu_check::check(idle_seen, $sformatf(
                    "%s offered with no idle cycle of its die since its last patrol read", what));
    eu_check::check(patrol_busy == 0 && !in_flight.exists(read.die), $sformatf(
                    "%s is the only patrol read of its die", what));

    if (!running) begin
      eu_check::fail($sformatf("%s with no pass running", what));
      return;
    end
    if (stopped) begin
      eu_check::check(read.offer_cycle < stop_cycle + 1000, $sformatf(
                      "%s offered %0d cycles after STOP", what, read.offer_cycle - stop_cycle));
    end

    entry = entry_of(read.die, read.block);
    if (entry == null) begin
      eu_check::fail($sformatf("%s of a block not on the list", what));
      return;
    end
    eu_check::check(!entry.skip, $sformatf("%s of %s whose record has the detected flag set", what,
                                           entry.name()));
    if (!entry.started) take(entry, read, what);
    follow(entry, read, what);

    in_flight[read.die] = read;
    if (in_flight.size() > worst_in_flight) worst_in_flight = in_flight.size();
    eu_check::check(in_flight.size() <= cfg.patrol_cap, $sformatf(
                    "%s makes %0d patrol reads in flight, PATROL_CAP %0d", what, in_flight.size(),
                    cfg.patrol_cap));
  endfunction

  // Every earlier entry was taken first, so the unfinished ones hold cursors
  function void take(eu_patrol_entry entry, eu_read read, string what);
    int holding = 0;
    foreach (entries[i]) begin
      if (i < entry.index && !entries[i].skip && !entries[i].finished) holding++;
    end
    entry.started     = 1;
    entry.first_cycle = read.offer_cycle;
    eu_check::check(holding < cfg.num_cursors, $sformatf(
                    "%s starts %s while %0d earlier entries hold the %0d cursors", what,
                    entry.name(), holding, cfg.num_cursors));
  endfunction

  // Page 0 codeword 0 first, codewords 0 to 3 of each page, and the same
  // codeword again only after a patrol job could have ended by its deadline
  function void follow(eu_patrol_entry entry, eu_read read, string what);
    longint lost_after = cfg.us_to_cycles(cfg.deadline_default - cfg.deadline_guard);
    bit     repeat_read = entry.last != null && read.page == entry.last.page
                          && read.cw == entry.last.cw;

    if (repeat_read && eu_check::now() - start_cycle >= lost_after) begin
      if (entry.last_marked) entry.marked.delete(read.page);
      entry.finished = 0;
      entry.last     = read;
      entry.reads++;
      return;
    end
    eu_check::check(!entry.finished, $sformatf("%s after %s finished", what, entry.name()));
    eu_check::check(read.page == entry.next_page && read.cw == entry.next_cw, $sformatf(
                    "%s, expected page %0d cw %0d of %s", what, entry.next_page, entry.next_cw,
                    entry.name()));
    entry.last = read;
    entry.reads++;
    entry.next_cw = (read.cw + 1) % eu_patrol_entry::CODEWORDS;
    entry.next_page = read.cw == eu_patrol_entry::CODEWORDS - 1 ? read.page + 1 : read.page;
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Clean verdict, or Errors for a failed read and every other verdict
  function bit read_clean(eu_read read);
    read.predicted   = 1'b1;
    read.hard_failed = read.plan.fault != FAULT_NONE && read.plan.fault_plane == 0;
    if (read.hard_failed) return 0;
    read.verdict =
        eu_ref_code::verdict(read.hard, cfg.erased_zeros, read.crc_ok, read.weight, read.zeros);
    return read.verdict == eu_pkg::VERDICT_CLEAN;
  endfunction

  function void on_delivered(eu_read read);
    eu_patrol_entry entry = entry_of(read.die, read.block);
    bit             clean = read_clean(read);

    if (in_flight.exists(read.die) && in_flight[read.die] == read) in_flight.delete(read.die);
    if (entry == null || entry.last != read) return;
    if (!clean) errors_seen++;
    entry.last_marked = !clean && !entry.marked.exists(read.page);
    if (!clean) entry.marked[read.page] = 1;

    if (read.page == entry.pages - 1 && read.cw == eu_patrol_entry::CODEWORDS - 1) begin
      entry.finished     = 1;
      entry.finish_cycle = eu_check::now();
      board.note_record(entry.die, entry.block, expected_record(entry));
    end
  endfunction
endclass
