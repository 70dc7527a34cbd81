// =============================================================================
// eu_test_rec_cache.svh : record cache corner cases at the top level
// =============================================================================

// -----------------------------------------------------------------------------
// Set mates, DRAM event log and record values
// -----------------------------------------------------------------------------
virtual class eu_rec_test extends eu_test;
  int index_bits;

  function new(string name, eu_env env);
    super.new(name, env);
    index_bits = cfg.small_build ? 7 : 9;
    watchdog   = 600_000;
  endfunction

  // The set index folds the table row onto the index width, so flipping bit j
  // and bit j + index_bits together keeps the set
  function int set_mate(int block, int mate);
    return block ^ (mate | (mate << index_bits));
  endfunction

  function int set_of(int die, int block);
    longint row = (longint'(die) << cfg.block_bits) | (longint'(block) & ((64'd1 << cfg.block_bits) - 1));
    int     index = 0;
    while (row != 0) begin
      index ^= int'(row & ((64'd1 << index_bits) - 1));
      row = row >> index_bits;
    end
    return index;
  endfunction

  function longint word_of(int die, int block);
    return cfg.record_addr(die, block) >> 4;
  endfunction

  function eu_pkg::eu_record_t make_record(int best, int pages, bit detected);
    eu_pkg::eu_record_t record = eu_pkg::eu_record_t'($urandom);
    record.best_retry  = 4'(best);
    record.error_pages = 12'(pages);
    record.detected    = detected;
    return record;
  endfunction

  function eu_pkg::eu_record_t with_best(eu_pkg::eu_record_t record, int best);
    record.best_retry = 4'(best);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM event log
  // ---------------------------------------------------------------------------
  function int count_events(string kind, longint word, int from);
    int total = 0;
    for (int i = from; i < env.dram.events.size(); i++) begin
      if (env.dram.events[i].kind == kind && env.dram.events[i].word == word) total++;
    end
    return total;
  endfunction

  function longint event_cycle(string kind, longint word, int from);
    for (int i = from; i < env.dram.events.size(); i++) begin
      if (env.dram.events[i].kind == kind && env.dram.events[i].word == word)
        return env.dram.events[i].cycle;
    end
    return -1;
  endfunction

  // No read address of a block between its write-back data and the B response
  function void check_read_after_b(int die, int block, int from);
    longint word = word_of(die, block);
    int     open = 0;
    int     early = 0;
    for (int i = from; i < env.dram.events.size(); i++) begin
      if (env.dram.events[i].word != word) continue;
      case (env.dram.events[i].kind)
        "W": open++;
        "B": open--;
        "AR": early += int'(open > 0);
        default: ;
      endcase
    end
    eu_check::check(early == 0, $sformatf(
                    "die %0d block %0d: %0d record reads issued while its write-back was open",
                    die,
                    block,
                    early
                    ));
  endfunction

  // ---------------------------------------------------------------------------
  // Eviction by firmware reads of blocks in the same set
  // ---------------------------------------------------------------------------
  task evict(int die, int block);
    longint             word = word_of(die, block);
    int                 from = env.dram.events.size();
    eu_pkg::eu_record_t unused;
    for (int mate = 1; mate <= 7 && count_events("W", word, from) == 0; mate++) begin
      fw_read_record(die, set_mate(block, mate), unused);
      env.cycles(8);
    end
    eu_check::check(count_events("W", word, from) == 1, $sformatf(
                    "die %0d block %0d written back after reads of its set", die, block));
  endtask

  // A firmware write ends when the cache takes it, so a read follows to wait
  // until the record is installed and to check it
  task install(int die, int block, eu_pkg::eu_record_t record);
    fw_write_record(die, block, record);
    expect_record(die, block, record, "firmware read after the write");
  endtask

  task wait_event(string kind, longint word, int from, longint limit);
    longint start = eu_check::now();
    while (count_events(kind, word, from) == 0 && eu_check::now() - start < limit) env.cycles(1);
  endtask

  task expect_record(int die, int block, eu_pkg::eu_record_t expected, string what);
    eu_pkg::eu_record_t seen;
    fw_read_record(die, block, seen);
    eu_check::check(seen == expected, $sformatf(
                    "%s: die %0d block %0d record %h, expected %h", what, die, block, seen, expected));
  endtask

  task expect_stored(int die, int block, eu_pkg::eu_record_t expected, string what);
    eu_pkg::eu_record_t seen;
    record_of(die, block, seen);
    eu_check::check(seen == expected, $sformatf(
                    "%s: die %0d block %0d record %h after a flush, expected %h",
                    what,
                    die,
                    block,
                    seen,
                    expected
                    ));
  endtask

  task check_flushed(int die, int blocks[$], eu_pkg::eu_record_t expected[$]);
    bit error;
    env.regs.flush(error);
    eu_check::check(!error, "flush leaves REC_STATUS.ERR clear");
    foreach (blocks[i]) begin
      eu_check::check(env.dram.record(die, blocks[i]) == expected[i], $sformatf(
                      "die %0d block %0d stored %h after the flush, expected %h",
                      die,
                      blocks[i],
                      env.dram.record(die, blocks[i]),
                      expected[i]
                      ));
    end
  endtask

  task stat_delta(int index, int start_value, int expected, string what);
    int now_value;
    env.regs.stat(index, now_value);
    eu_check::check(now_value - start_value == expected, $sformatf(
                    "%s: counter %0d rose by %0d, expected %0d", what, index, now_value - start_value, expected
                    ));
  endtask
endclass

// -----------------------------------------------------------------------------
// Miss to a block whose write-back waits for its B response
// -----------------------------------------------------------------------------
class eu_test_record_wb_wait extends eu_rec_test;
  function new(eu_env env);
    super.new("record_wb_wait", env);
  endfunction

  task body();
    int                 die = 5;
    int                 block = fresh_block();
    longint             word = word_of(die, block);
    eu_pkg::eu_record_t written = make_record(6, 11, 1'b1);
    eu_pkg::eu_record_t seen;
    eu_job              job;
    longint             release_cycle;
    longint             b_cycle;
    longint             ar_cycle;
    int                 from;

    install(die, block, written);
    from    = env.dram.events.size();
    release_cycle = eu_check::now() + 3000;
    env.dram.hold_record_write(die, block, release_cycle);
    evict(die, block);

    // Job lookup and firmware read while the B response is held
    env.program_random(die, block, 7, 0);
    job = env.request(die, block, 7, 0);
    fw_read_record(die, block, seen);
    eu_check::check(eu_check::now() >= release_cycle, $sformatf(
                    "firmware read answered at cycle %0d, B response held until %0d",
                    eu_check::now(),
                    release_cycle
                    ));
    eu_check::check(seen == written, $sformatf(
                    "firmware read behind the write-back returned %h, expected %h", seen, written));
    env.drain();
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);

    b_cycle  = event_cycle("B", word, from);
    ar_cycle = event_cycle("AR", word, from);
    eu_check::check(b_cycle >= release_cycle && ar_cycle > b_cycle, $sformatf(
                    "record read at cycle %0d after the B response at cycle %0d", ar_cycle, b_cycle
                    ));
    eu_check::check(count_events("AR", word, from) == 1, $sformatf(
                    "%0d record reads after the write-back, expected 1",
                    count_events("AR", word, from)
                    ));
    check_read_after_b(die, block, from);

    // The clean read at offset 0 moves best retry to 0
    expect_stored(die, block, with_best(written, 0), "after the job");
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Set offset joining a write-back in flight, then a flush
// -----------------------------------------------------------------------------
class eu_test_record_flush_merge extends eu_rec_test;
  function new(eu_env env);
    super.new("record_flush_merge", env);
  endfunction

  task body();
    int                 die = 6;
    int                 block = fresh_block();
    longint             word = word_of(die, block);
    eu_pkg::eu_record_t written = make_record(5, 7, 1'b0);
    eu_plan             late = clean_plan();
    eu_job              job;
    longint             release_cycle;
    longint             flush_end;
    longint             b_cycle;
    int                 from;
    bit                 error;

    install(die, block, written);
    env.program_random(die, block, 9, 1);
    late.hold_until = eu_check::now() + 2500;
    env.media.add_plan(die, block, 9, 1, heavy_plan());
    env.media.add_plan(die, block, 9, 1, late);
    job = env.request(die, block, 9, 1);
    wait_until_issued(job);

    // Evict while the job waits for its retry read
    from    = env.dram.events.size();
    release_cycle = eu_check::now() + 6000;
    env.dram.hold_record_write(die, block, release_cycle);
    evict(die, block);
    eu_check::check(eu_check::now() < late.hold_until, "write-back issued before the retry read");
    env.wait_done(job, 20000);
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 1);
    env.cycles(200);
    eu_check::check(eu_check::now() < release_cycle, $sformatf(
                    "set offset reached the cache by cycle %0d, before the B response at %0d",
                    eu_check::now(),
                    release_cycle
                    ));

    env.regs.flush(error);
    flush_end = eu_check::now();
    b_cycle   = event_cycle("B", word, from);
    eu_check::check(b_cycle >= 0 && flush_end > b_cycle, $sformatf(
                    "flush answered at cycle %0d, after the B response at cycle %0d",
                    flush_end,
                    b_cycle
                    ));
    check_read_after_b(die, block, from);

    // The merged offset is seen now and reaches DRAM at the next flush
    expect_record(die, block, with_best(written, 1), "lookup after the flush");
    expect_stored(die, block, with_best(written, 1), "second flush");
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Lookup joining a write-back, a flush, and a failed read after the B response
// -----------------------------------------------------------------------------
class eu_test_record_refetch_err extends eu_rec_test;
  function new(eu_env env);
    super.new("record_refetch_err", env);
  endfunction

  task body();
    int                 die = 7;
    int                 block = fresh_block();
    longint             word = word_of(die, block);
    eu_pkg::eu_record_t written = make_record(2, 6, 1'b1);
    eu_job              job;
    longint             release_cycle;
    longint             flush_end;
    longint             b_cycle;
    int                 errors_before;
    int                 from;
    bit                 error;

    env.regs.stat(eu_regs_agent::STAT_RECORD_ERROR, errors_before);
    install(die, block, written);
    from    = env.dram.events.size();
    release_cycle = eu_check::now() + 4000;
    env.dram.hold_record_write(die, block, release_cycle);
    evict(die, block);
    eu_check::check(env.dram.record(die, block) == written, $sformatf(
                    "write-back stored %h, expected %h", env.dram.record(die, block), written));
    env.dram.fail_record_read(die, block);

    // Lookup waits on the write-back, then the flush is requested
    env.program_random(die, block, 3, 2);
    job = env.request(die, block, 3, 2);
    env.wait_accepted(job);
    env.cycles(20);
    eu_check::check(job.reads.size() == 0, "lookup waits for the held write-back");
    env.regs.flush(error);
    flush_end = eu_check::now();
    b_cycle   = event_cycle("B", word, from);
    eu_check::check(b_cycle >= 0 && flush_end > b_cycle, $sformatf(
                    "flush answered at cycle %0d, after the B response at cycle %0d",
                    flush_end,
                    b_cycle
                    ));

    // The job ran with the default record, so its clean read leaves it alone
    env.drain();
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);
    eu_check::check(count_events("AR", word, from) == 1, $sformatf(
                    "%0d record reads after the write-back, expected 1",
                    count_events("AR", word, from)
                    ));
    check_read_after_b(die, block, from);
    record_error_seen();
    stat_delta(eu_regs_agent::STAT_RECORD_ERROR, errors_before, 1, "failed read after the B");
    expect_record(die, block, '0, "later lookup");
    expect_stored(die, block, '0, "later flush");
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Firmware write arriving next to a lookup miss of the same block
// -----------------------------------------------------------------------------
// The cycle in which each port hands an operation to the cache is not visible
// at the top level, so the write is swept over the cycles around the request.
class eu_test_record_p1_hold extends eu_rec_test;
  function new(eu_env env);
    super.new("record_p1_hold", env);
  endfunction

  task body();
    int                 die = 8;
    int                 blocks  [$];
    eu_pkg::eu_record_t expected[$];
    bit                 error;

    for (int delay = -8; delay <= 12; delay++) begin
      int                 block = fresh_block();
      longint             word = word_of(die, block);
      eu_pkg::eu_record_t stored = make_record(3, 20 + delay, 1'b0);
      eu_pkg::eu_record_t written = make_record(4, 40 + delay, 1'b1);
      eu_job              job;
      int                 from;

      env.dram.set_record(die, block, stored);
      env.program_random(die, block, 5, 0);
      env.regs.write(eu_regs_agent::REC_WDATA, written);
      from = env.dram.events.size();
      fork
        begin
          if (delay > 0) env.cycles(delay);
          job = env.request(die, block, 5, 0);
        end
        begin
          if (delay < 0) env.cycles(-delay);
          env.regs.command(eu_regs_agent::REC_OP_WRITE, die, block, error);
        end
      join
      env.drain();
      expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);
      eu_check::check(count_events("AR", word, from) == 1, $sformatf(
                      "request %0d cycles after the write: %0d record reads, expected 1",
                      delay,
                      count_events("AR", word, from)
                      ));

      // Either lookup snapshot has best retry 3 or 4, so the clean read sets 0
      expect_record(die, block, with_best(written, 0), $sformatf("request delay %0d", delay));
      blocks.push_back(block);
      expected.push_back(with_best(written, 0));
    end
    check_flushed(die, blocks, expected);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Lookup arriving next to the fill of a miss of the same block
// -----------------------------------------------------------------------------
class eu_test_record_p2_hold extends eu_rec_test;
  function new(eu_env env);
    super.new("record_p2_hold", env);
  endfunction

  task body();
    int                 die = 9;
    int                 blocks  [$];
    eu_pkg::eu_record_t expected[$];

    for (int delay = -8; delay <= 16; delay++) begin
      int                 block = fresh_block();
      longint             word = word_of(die, block);
      eu_pkg::eu_record_t stored = make_record(3, 60 + delay, 1'b1);
      eu_job              first;
      eu_job              second;
      longint             fill;
      longint             r_cycle;
      int                 from;

      env.dram.set_record(die, block, stored);
      env.program_random(die, block, 6, 0);
      env.program_random(die, block, 6, 1);
      from = env.dram.events.size();
      fill = eu_check::now() + 400;
      env.dram.hold_record_read(die, block, fill);
      first = env.request(die, block, 6, 0);
      while (eu_check::now() < fill + delay) env.cycles(1);
      second = env.request(die, block, 6, 1);
      env.drain();
      expect_outcome(first, eu_pkg::OUTCOME_CLEAN, 0);
      expect_outcome(second, eu_pkg::OUTCOME_CLEAN, 0);
      r_cycle = event_cycle("R", word, from);
      eu_check::check(r_cycle >= fill, $sformatf(
                      "fill at cycle %0d, held until %0d", r_cycle, fill));
      eu_check::check(count_events("AR", word, from) == 1, $sformatf(
                      "second request %0d cycles after the held fill: %0d record reads, expected 1",
                      delay,
                      count_events("AR", word, from)
                      ));

      // The first clean read sets best retry 0 whichever snapshot the second saw
      expect_record(die, block, with_best(stored, 0), $sformatf("second request delay %0d", delay));
      blocks.push_back(block);
      expected.push_back(with_best(stored, 0));
    end
    check_flushed(die, blocks, expected);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Firmware read arriving next to a set offset from the sequencer
// -----------------------------------------------------------------------------
// A coarse sweep finds the first read that sees the new offset, and a fine
// sweep then steps cycle by cycle up to it. Every read must return the old or
// the new record, and once the new one is seen no later read returns the old.
class eu_test_record_port_order extends eu_rec_test;
  localparam int COARSE_STEP = 10;
  localparam int COARSE_LAST = 300;

  int die = 10;

  function new(eu_env env);
    super.new("record_port_order", env);
  endfunction

  // 1 when the read returned the new offset, 0 for the old, -1 for neither
  task probe(int delay, output int result);
    int                 block = fresh_block();
    eu_pkg::eu_record_t stored = make_record(3, 100 + delay, 1'b0);
    eu_pkg::eu_record_t seen;
    eu_plan             late = clean_plan();
    eu_job              job;

    env.dram.set_record(die, block, stored);
    env.program_random(die, block, 8, 0);
    late.hold_until = eu_check::now() + 500;
    env.media.add_plan(die, block, 8, 0, late);
    job = env.request(die, block, 8, 0);
    wait_until_issued(job);
    while (eu_check::now() < late.hold_until + delay) env.cycles(1);
    fw_read_record(die, block, seen);
    env.drain();
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);
    if (seen == with_best(stored, 0)) result = 1;
    else if (seen == stored) result = 0;
    else result = -1;
    eu_check::check(result >= 0, $sformatf(
                    "read %0d cycles after the plane: record %h, neither old %h nor new", delay, seen,
                    stored));
    expect_record(die, block, with_best(stored, 0), $sformatf("after the job, delay %0d", delay));
  endtask

  task body();
    int switch_at = -1;
    int result;
    int old_after_new = 0;
    int olds = 0;

    for (int delay = 0; delay <= COARSE_LAST && switch_at < 0; delay += COARSE_STEP) begin
      probe(delay, result);
      if (result == 1) switch_at = delay;
      olds += int'(result == 0);
    end
    eu_check::check(switch_at > 0 && olds > 0, $sformatf(
                    "coarse sweep brackets the set offset (first new at %0d, %0d old)", switch_at, olds
                    ));

    if (switch_at > 0) begin
      bit seen_new = 1'b0;
      int first_new = switch_at;
      for (int delay = switch_at - COARSE_STEP + 1; delay <= switch_at; delay++) begin
        probe(delay, result);
        if (result == 1 && !seen_new) first_new = delay;
        if (result == 1) seen_new = 1'b1;
        else if (result == 0 && seen_new) old_after_new++;
      end
      eu_check::check(seen_new && old_after_new == 0, $sformatf(
                      "fine sweep: %0d old records returned after a new one", old_after_new));
      $display("figures: firmware reads from %0d cycles after the plane see the new offset",
               first_new);
    end
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Flush with two dirty ways in each of two neighbouring sets
// -----------------------------------------------------------------------------
class eu_test_record_flush_walk extends eu_rec_test;
  function new(eu_env env);
    super.new("record_flush_walk", env);
  endfunction

  // A block of the die whose set index is `index`
  function int block_in_set(int die, int index);
    for (int block = 1024; block < 4096; block += 4) begin
      if (set_of(die, block) == index) return block;
    end
    return -1;
  endfunction

  task body();
    int                 die = 12;
    int                 last = (1 << index_bits) - 2;
    int                 firsts  [$];
    int                 blocks  [$];
    eu_pkg::eu_record_t written [$];
    longint             flush_end;
    bit                 error;

    firsts.push_back(block_in_set(die, 0));
    firsts.push_back(block_in_set(die, 20));
    firsts.push_back(block_in_set(die, last));
    env.dram.latency_min = 100;
    env.dram.latency_max = 400;

    foreach (firsts[p]) begin
      int first = firsts[p];
      eu_check::check(first >= 0 && set_of(die, first) % 2 == 0 && set_of(die, first ^ 1) ==
                      set_of(die, first) + 1, $sformatf("block %0d opens an even set", first));
      blocks.delete();
      written.delete();
      for (int mate = 1; mate <= 2; mate++) begin
        blocks.push_back(set_mate(first, mate));
        blocks.push_back(set_mate(first ^ 1, mate));
      end
      foreach (blocks[i]) written.push_back(make_record(i + 1, 200 + i, i % 2));
      foreach (blocks[i]) fw_write_record(die, blocks[i], written[i]);
      foreach (blocks[i]) expect_record(die, blocks[i], written[i], "before the flush");
      env.regs.flush(error);
      flush_end = eu_check::now();
      eu_check::check(!error, "flush leaves REC_STATUS.ERR clear");
      foreach (blocks[i]) begin
        longint b_cycle = event_cycle("B", word_of(die, blocks[i]), 0);
        eu_check::check(env.dram.record(die, blocks[i]) == written[i], $sformatf(
                        "sets %0d and %0d: block %0d stored %h at the flush response, expected %h",
                        set_of(die, first),
                        set_of(die, first) + 1,
                        blocks[i],
                        env.dram.record(die, blocks[i]),
                        written[i]
                        ));
        eu_check::check(b_cycle >= 0 && b_cycle < flush_end, $sformatf(
                        "block %0d write-back answered at %0d, flush answered at %0d",
                        blocks[i],
                        b_cycle,
                        flush_end
                        ));
      end
    end
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Guard failures leave the record alone
// -----------------------------------------------------------------------------
class eu_test_record_guard extends eu_rec_test;
  function new(eu_env env);
    super.new("record_guard", env);
  endfunction

  task body();
    int                 die = 11;
    int                 block = fresh_block();
    eu_pkg::eu_record_t written = make_record(4, 9, 1'b1);
    eu_plan             pattern = new();
    eu_plan             once     [$];
    eu_job              lost;
    eu_job              recovered;
    int                 miscorrections;

    // A valid codeword as the error pattern gives a zero syndrome and failing CRCs
    pattern.has_flips = 1'b1;
    eu_media::random_codeword(pattern.flips);
    install(die, block, written);
    env.regs.stat(eu_regs_agent::STAT_MISCORRECTION, miscorrections);

    // Every read fails the guard
    env.program_random(die, block, 14, 0);
    env.media.add_plan(die, block, 14, 0, pattern);
    lost = env.request(die, block, 14, 0);
    env.drain();
    expect_outcome(lost, eu_pkg::OUTCOME_UNCORRECTABLE, cfg.retry_count);
    // The Hard and Retry reads fail the guard once each, and the Soft rung twice
    // (its eu_bf decode and its eu_ms decode)
    stat_delta(eu_regs_agent::STAT_MISCORRECTION, miscorrections, cfg.retry_count + 3,
               "guard failure on every read");
    expect_record(die, block, written, "after guard failures only");

    // A guard failure, then a clean retry, moves best retry to 1 only
    env.regs.stat(eu_regs_agent::STAT_MISCORRECTION, miscorrections);
    once.push_back(pattern);
    once.push_back(clean_plan());
    env.program_random(die, block, 15, 1);
    foreach (once[i]) env.media.add_plan(die, block, 15, 1, once[i]);
    recovered = env.request(die, block, 15, 1);
    env.drain();
    expect_outcome(recovered, eu_pkg::OUTCOME_CLEAN, 1);
    stat_delta(eu_regs_agent::STAT_MISCORRECTION, miscorrections, 1, "guard failure on the hard read");
    expect_stored(die, block, with_best(written, 1), "after a clean retry");
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Write-back and fetch error responses
// -----------------------------------------------------------------------------
// REC_ERR_ADDR belongs to a register added alongside this test, so the checks
// on it fail on a register file that does not decode 0x0620 yet.
class eu_test_record_wb_error extends eu_rec_test;
  function new(eu_env env);
    super.new("record_wb_error", env);
  endfunction

  task check_error_addr(bit write, int die, int block);
    bit [31:0] value;
    env.regs.read(eu_regs_agent::REC_ERR_ADDR, value);
    eu_check::check(value[0] == write && value[13:8] == die[5:0] && value[31:16] == block[15:0],
                    $sformatf("REC_ERR_ADDR %h, expected write %0d die %0d block %0d", value, write, die,
                              block));
  endtask

  task body();
    int                 die = 13;
    int                 block = fresh_block();
    int                 other = fresh_block();
    longint             word = word_of(die, block);
    eu_pkg::eu_record_t stored = make_record(2, 3, 1'b0);
    eu_pkg::eu_record_t written = make_record(6, 8, 1'b1);
    eu_pkg::eu_record_t seen;
    bit         [ 31:0] status;
    int                 errors_before;
    int                 from;
    bit                 error;

    env.dram.set_record(die, block, stored);
    env.regs.write(eu_regs_agent::IRQ_STATUS, 32'(1) << eu_regs_agent::IRQ_RECORD_ERROR);
    env.regs.irq_status(status);
    eu_check::check(!status[eu_regs_agent::IRQ_RECORD_ERROR], "RECORD_ERROR clear at start");
    env.regs.stat(eu_regs_agent::STAT_RECORD_ERROR, errors_before);

    // Dirty record evicted into an error response
    install(die, block, written);
    env.dram.fail_record_write(die, block);
    from = env.dram.events.size();
    evict(die, block);
    wait_event("B", word, from, 2000);
    env.cycles(20);
    record_error_seen();
    stat_delta(eu_regs_agent::STAT_RECORD_ERROR, errors_before, 1, "write-back error");
    check_error_addr(1'b1, die, block);
    eu_check::check(env.dram.record(die, block) == stored, "failed write-back left DRAM unchanged");
    expect_record(die, block, stored, "update lost with the write-back");

    // Fetch error on a firmware read
    env.dram.fail_record_read(die, other);
    env.regs.command(eu_regs_agent::REC_OP_READ, die, other, error);
    eu_check::check(error, "firmware read of a failed fetch sets REC_STATUS.ERR");
    env.regs.read(eu_regs_agent::REC_RDATA, status);
    eu_check::check(status == 0, $sformatf("failed fetch returned %h, expected the default", status));
    stat_delta(eu_regs_agent::STAT_RECORD_ERROR, errors_before, 2, "fetch error");
    check_error_addr(1'b0, die, other);
    finish();
  endtask
endclass
