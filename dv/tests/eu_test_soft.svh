// =============================================================================
// eu_test_soft.svh : soft rung, up-front soft reads and sensing timing
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers shared by the soft-read tests
// -----------------------------------------------------------------------------
virtual class eu_test_soft_base extends eu_test;
  function new(string name, eu_env env);
    super.new(name, env);
  endfunction

  // A block at or over the break-even threshold, as firmware leaves it
  task over_threshold(int die, int block, int pages, int best_retry = 0, int llr_field = 0);
    eu_pkg::eu_record_t record = '0;
    record.error_pages = eu_pkg::ERRCNT_W'(pages);
    record.best_retry  = eu_pkg::RETRY_W'(best_retry);
    record.llr_field   = eu_pkg::LLR_FIELD_W'(llr_field);
    fw_write_record(die, block, record);
  endtask

  // A scripted page on a block whose record firmware has written first
  task over_threshold_read(int die, eu_plan plans[$], int best_retry, int llr_field,
                           output eu_job job, input int page = -1);
    int block = fresh_block();
    int cw = $urandom_range(3);
    if (page < 0) page = $urandom_range(255);
    over_threshold(die, block, cfg.break_even, best_retry, llr_field);
    env.program_random(die, block, page, cw);
    foreach (plans[i]) env.media.add_plan(die, block, page, cw, plans[i]);
    job = env.request(die, block, page, cw);
  endtask

  // An error pattern that the bit-flipping model corrects in `least` iterations or more
  function eu_plan slow_plan(int least);
    eu_plan plan;
    eu_cw_t pattern;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    int     errors = 60;
    do begin
      plan = eu_media::flip_plan(errors);
      foreach (pattern[b]) pattern[b] = plan.flips[b];
      cfg.bf.decode(pattern, ok, iterations, corrected, decisions);
      errors = ok ? errors + 5 : errors - 3;
    end while (!ok || iterations < least);
    return plan;
  endfunction

  function void expect_path(eu_job job, eu_pkg::outcome_e outcome, eu_pkg::path_e path,
                            int retries);
    expect_outcome(job, outcome, retries);
    eu_check::check(job.done && job.path == path, $sformatf(
                    "%s path %s, expected %s", job.name(), job.path.name(), path.name()));
  endfunction

  // The firmware view of a record against the ladder's own bookkeeping
  task check_record(int die, int block);
    eu_pkg::eu_record_t seen;
    eu_pkg::eu_record_t expected = env.board.record(die, block);
    record_of(die, block, seen);
    eu_check::check(seen == expected, $sformatf(
                    "die %0d block %0d record %h, expected %h", die, block, seen, expected));
  endtask

  function void print_reads(eu_job job);
    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      $display(
          "figures: %s read %0d offset %0d sensings %0b weight %0d bf %0b ms %0b, planes %0d to %0d",
          job.name(), i, read.offset, read.sensings, read.weight, read.guard_ok, read.ms_guard_ok,
          read.last_cycle, read.planes_cycle);
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Soft rung after failed retries, at the offset of lowest syndrome weight
// -----------------------------------------------------------------------------
class eu_test_soft extends eu_test_soft_base;
  function new(eu_env env);
    super.new("soft", env);
    watchdog = 400_000;
  endfunction

  // The die model alone: a page whose hard reads all fail bit-flipping decoding
  // and whose three sensings decode by min-sum
  task die_model_gain();
    eu_ref_die die_model = env.media.die_model;
    bit        found = 0;
    int        tried = 0;
    while (!found && tried < 8) begin
      int       die = 40 % cfg.num_dies;
      int       block = fresh_block();
      int       page = 3 * tried + 1;
      int       ptype = env.ptype_of_page(page);
      int       lowest = -1;
      int       best = 0;
      bit       hard_ok = 0;
      eu_cw_t   written;
      eu_cw_t   hard;
      eu_cw_t   high;
      eu_cw_t   low;
      eu_cw_t   decisions;
      eu_llrs_t llr;
      bit       ok;
      bit       crc_ok;
      int       weight;
      int       zeros;
      int       iterations;
      int       corrected;

      tried++;
      eu_media::random_codeword(written);
      die_model.set_sigma(0.17, 0.20);
      die_model.set_retention(die, block, 0.35);
      die_model.program_page(die, block, page, 0, ptype, written);
      die_model.set_sigma(0.11, 0.20);
      for (int entry = 0; entry <= eu_pkg::MAX_RETRIES; entry++) begin
        int offset = cfg.read_offset(ptype, entry);
        die_model.read(die, block, page, 0, ptype, offset, hard);
        void'(eu_ref_code::verdict(hard, cfg.erased_zeros, crc_ok, weight, zeros));
        cfg.bf.decode(hard, ok, iterations, corrected, decisions);
        hard_ok |= ok && same_codeword(decisions, written);
        if (lowest < 0 || weight < lowest) begin
          lowest = weight;
          best   = offset;
        end
      end
      die_model.read_soft(die, block, page, 0, ptype, best, 8, hard, high, low);
      env.board.soft_llrs(hard, high, low, cfg.llr_table(ptype, 0), llr);
      cfg.ms.decode(llr, ok, iterations, corrected, decisions);
      $display("figures: die model page %0d, hard reads decode %0b, min-sum at offset %0d %0b",
               tried, hard_ok, best, ok && same_codeword(decisions, written));
      found = !hard_ok && ok && same_codeword(decisions, written);
    end
    eu_check::check(found, $sformatf(
                    "die model: sensings decode a page that no hard read decodes (%0d tried)", tried
                    ));
  endtask

  // Scripted weights pick the soft offset, the first lowest winning a tie
  task scripted();
    eu_plan heavy = heavy_plan();
    eu_plan low_weight = eu_media::flip_plan(400);
    eu_plan middle = eu_media::flip_plan(700);
    eu_plan tie = eu_media::flip_plan(450);
    eu_job  lowest;
    eu_job  tied;
    eu_job  lost;
    eu_job  hard_late;
    eu_job  short_limit;

    env.regs.set_retry_count(4);
    begin
      eu_plan plans[$] = '{heavy, middle, low_weight, middle, heavy, soft_case(500, 250, 0)};
      lowest = scripted_read(1, plans);
    end
    begin
      eu_plan plans[$] = '{heavy, middle, tie, tie, heavy, soft_case(500, 250, 0)};
      tied = scripted_read(2, plans);
    end
    begin
      eu_plan plans[$] = '{heavy};
      lost = scripted_read(3, plans);
    end
    begin
      eu_plan plans[$] = '{middle, heavy, heavy, heavy, low_weight, corrected_plan(20)};
      hard_late = scripted_read(4, plans);
    end
    env.drain();
    expect_path(lowest, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 4);
    expect_path(tied, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 4);
    expect_path(lost, eu_pkg::OUTCOME_UNCORRECTABLE, eu_pkg::PATH_MS, 4);
    expect_path(hard_late, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 4);
    if (lowest.reads.size() == 6) begin
      eu_check::check(lowest.reads[5].offset == cfg.read_offset(lowest.ptype, 2), $sformatf(
                      "%s soft read at offset %0d", lowest.name(), lowest.reads[5].offset));
    end
    if (tied.reads.size() == 6) begin
      eu_check::check(tied.reads[5].offset == cfg.read_offset(tied.ptype, 2), $sformatf(
                      "%s soft read at the first of two equal weights (offset %0d)", tied.name(),
                      tied.reads[5].offset));
    end
    print_reads(lowest);
    print_reads(tied);

    // Fewer iterations and a larger offset are sampled at the next decode
    env.regs.set_ms_limits(2, 3);
    begin
      eu_plan plans[$] = '{heavy, heavy, heavy, heavy, heavy, eu_media::soft_plan(900, 600)};
      short_limit = scripted_read(5, plans);
    end
    env.drain();
    $display("figures: %s with MS_LIMITS 2 iterations, offset 3, ended %s by %s", short_limit.name(),
             short_limit.outcome.name(), short_limit.path.name());
    env.regs.set_ms_limits(20, 1);
  endtask

  // Soft-rung reads whose hard plane fails, so the uncorrectable status
  // carries the iterations of an earlier rung's decode
  task undecoded_soft_rung();
    eu_plan failed = eu_media::fault_plan(FAULT_READ_ERROR, 20);
    eu_job  after_bf;
    eu_job  after_ms;
    eu_read read;

    env.regs.set_retry_count(1);
    env.regs.set_break_even(4);
    begin
      eu_plan plans[$] = '{heavy_plan(), heavy_plan(), failed};
      after_bf = scripted_read(5, plans);
    end
    begin
      eu_plan plans[$] = '{heavy_plan(), failed, failed};
      over_threshold_read(6, plans, 0, 0, after_ms);
    end
    env.drain();
    expect_path(after_bf, eu_pkg::OUTCOME_UNCORRECTABLE, eu_pkg::PATH_MS, 1);
    expect_path(after_ms, eu_pkg::OUTCOME_UNCORRECTABLE, eu_pkg::PATH_MS, 1);
    print_reads(after_bf);
    print_reads(after_ms);

    // The model's last decodes, so that the case cannot pass on zero iterations
    if (after_bf.reads.size() == 3) begin
      read = after_bf.reads[1];
      eu_check::check(read.bf_ran && !read.decode_ok && read.iterations > 0, $sformatf(
                      "%s retry read failed eu_bf after %0d iterations", after_bf.name(),
                      read.iterations));
      eu_check::check(!after_bf.reads[2].bf_ran && !after_bf.reads[2].ms_ran, $sformatf(
                      "%s soft read has no decode", after_bf.name()));
    end
    if (after_ms.reads.size() == 3) begin
      read = after_ms.reads[0];
      eu_check::check(read.ms_ran && !read.ms_ok && read.ms_iterations > 0, $sformatf(
                      "%s first read failed eu_ms after %0d iterations", after_ms.name(),
                      read.ms_iterations));
      $display("figures: %s eu_bf %0d iterations, eu_ms %0d", after_ms.name(), read.iterations,
               read.ms_iterations);
    end
    env.regs.set_break_even(0);
  endtask

  // Die-model pages whose retries all fail: the soft rung decodes most of them
  task gaussian();
    eu_job jobs[$];
    int    by_soft = 0;
    int    count = cfg.small_build ? 3 : 5;
    env.regs.set_retry_count(8);
    env.regs.set_soft_delta(8);
    for (int i = 0; i < count; i++) begin
      int     die = 20 + i;
      int     block = fresh_block();
      int     page = 7 + i;
      eu_cw_t data;
      eu_media::random_codeword(data);
      env.media.die_model.set_sigma(0.17, 0.20);
      env.media.die_model.set_retention(die, block, 0.35);
      env.media.program_page(die, block, page, 0, env.ptype_of_page(page), data, 1'b1);
      jobs.push_back(env.request(die, block, page, 0));
    end
    env.media.die_model.set_sigma(0.11, 0.20);
    env.drain(2_000_000);
    foreach (jobs[i]) begin
      print_reads(jobs[i]);
      if (jobs[i].done && jobs[i].path == eu_pkg::PATH_MS
          && jobs[i].outcome == eu_pkg::OUTCOME_CORRECTED)
        by_soft++;
    end
    $display("figures: %0d of %0d die-model pages corrected by min-sum on the soft rung", by_soft,
             jobs.size());
    eu_check::check(by_soft > 0, "a die-model page corrected by min-sum on the soft rung");
    env.regs.set_soft_delta(4);
  endtask

  task body();
    die_model_gain();
    scripted();
    undecoded_soft_rung();
    gaussian();
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Up-front soft reads of blocks at or over the break-even threshold
// -----------------------------------------------------------------------------
class eu_test_upfront_soft extends eu_test_soft_base;
  function new(eu_env env);
    super.new("upfront_soft", env);
    watchdog = 200_000;
  endfunction

  task body();
    int    sharp[eu_pkg::LLR_CODES] = '{12, -4, 4, -4, 4, -4, 4, -16};
    int    flat[eu_pkg::LLR_CODES] = '{1, -1, 1, -1, 1, -1, 1, -1};
    eu_job clean;
    eu_job by_bf;
    eu_job by_ms;
    eu_job by_table;
    eu_job retried;
    eu_job under;
    eu_job again;
    int    die = 6;

    env.regs.set_break_even(5);

    begin
      eu_plan plans[$] = '{clean_plan()};
      over_threshold_read(die, plans, 2, 0, clean);
    end
    begin
      eu_plan plans[$] = '{corrected_plan(30)};
      over_threshold_read(die + 1, plans, 3, 1, by_bf);
    end
    begin
      eu_plan plans[$] = '{soft_case(500, 200, 0)};
      over_threshold_read(die + 2, plans, 0, 0, by_ms);
    end
    begin
      eu_plan plans[$] = '{heavy_plan(), clean_plan()};
      over_threshold_read(die + 3, plans, 4, 2, retried);
    end
    env.drain();
    expect_path(clean, eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
    expect_path(by_bf, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 0);
    // With two soft slots the min-sum case can find none spare beside the
    // other decodes, give up its min-sum decode and reach the Soft rung
    // through every retry
    expect_path(by_ms, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS,
                (by_ms.reads[0].gave_up || by_ms.reads[0].give_up_open) ? cfg.retry_count : 0);
    expect_path(retried, eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
    print_reads(clean);
    print_reads(by_ms);

    // Every other table is flat, and a flat table gives no check message at
    // offset 1, so only table 16 x page type + 7 decodes. Its entry -16 of
    // code 7 is used as -15.
    for (int t = 0; t < eu_pkg::LLR_TABLES; t++) env.regs.set_llr_table(t, flat);
    env.regs.set_llr_table(cfg.llr_table(env.ptype_of_page(40), 7), sharp);
    begin
      int     target = cfg.llr_table(env.ptype_of_page(40), 7);
      eu_plan plans[$] = '{soft_case(600, 200, target, cfg.llr_table(env.ptype_of_page(40), 0))};
      over_threshold_read(die + 4, plans, 0, 7, by_table, 40);
    end
    env.drain();
    expect_path(by_table, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 0);

    // Below the threshold the first read is hard at offset 0
    begin
      int     block = fresh_block();
      eu_plan plans[$] = '{corrected_plan(12)};
      over_threshold(die, block, 4, 5, 0);
      env.program_random(die, block, 9, 1);
      env.media.add_plan(die, block, 9, 1, plans[0]);
      under = env.request(die, block, 9, 1);
    end
    env.drain();
    expect_path(under, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 0);

    // The retry success moved the best offset, which the next read starts from
    check_record(retried.die, retried.block);
    env.program_random(retried.die, retried.block, 200, 3);
    again = env.request(retried.die, retried.block, 200, 3);
    env.drain();
    expect_path(again, eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
    eu_check::check(again.reads.size() == 1 && again.reads[0].sensings
                    && again.reads[0].offset == cfg.read_offset(again.ptype, 1), $sformatf(
                    "%s starts with sensings at retry entry 1", again.name()));
    check_record(clean.die, clean.block);
    check_record(by_ms.die, by_ms.block);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Up-front soft read of a block whose record firmware wrote during the reset
// sweep of the record cache
// -----------------------------------------------------------------------------
// Four record writes from the start of the test, the last two ending only
// once the sweep is over, then a read of the last block at once and one of
// each other block. Every read starts with sensings.
class eu_test_upfront_sweep extends eu_test_soft_base;
  function new(eu_env env);
    super.new("upfront_sweep", env);
    watchdog = 200_000;
  endfunction

  task body();
    int     sweep = cfg.small_build ? 128 : 512;
    int     blocks [4];
    eu_job  jobs   [$];
    longint first;
    longint last;

    env.regs.set_break_even(5);
    first = eu_check::now();
    foreach (blocks[die]) begin
      blocks[die] = fresh_block();
      over_threshold(die, blocks[die], cfg.break_even + die);
    end
    last = eu_check::now();
    eu_check::check(first < longint'(sweep), $sformatf(
                    "record writes start at cycle %0d, within the sweep of %0d cycles", first, sweep));
    $display("figures: record writes from cycle %0d to %0d, sweep of %0d cycles", first, last,
             sweep);

    for (int die = 3; die >= 0; die--) begin
      int page = $urandom_range(255);
      int cw = $urandom_range(3);
      env.program_random(die, blocks[die], page, cw);
      jobs.push_back(env.request(die, blocks[die], page, cw));
    end
    env.drain();
    foreach (jobs[i]) begin
      expect_path(jobs[i], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
      eu_check::check(jobs[i].reads.size() >= 1 && jobs[i].reads[0].sensings, $sformatf(
                      "%s on a block with %0d error pages starts with sensings", jobs[i].name(),
                      cfg.break_even + 3 - i));
    end
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Failed sensing planes while eu_bf decodes the hard plane
// -----------------------------------------------------------------------------
class eu_test_sensing_error extends eu_test_soft_base;
  function new(eu_env env);
    super.new("sensing_error", env);
    watchdog = 300_000;
  endfunction

  task body();
    eu_job jobs[$];
    eu_job late;
    eu_job lost;
    int    count;
    int    die = 2;

    // Failing decodes run all 40 iterations, so every sensing plane lands mid-decode
    env.regs.set_bf_limits(40, 0);
    env.regs.set_break_even(3);
    env.regs.set_retry_count(2);

    begin
      eu_plan plans[$] = '{
          eu_media::sensing_fault(heavy_plan(), FAULT_READ_ERROR, 1, 10), clean_plan()
      };
      over_threshold_read(die, plans, 0, 0, late);
      jobs.push_back(late);
    end
    begin
      eu_plan plans[$] = '{
          eu_media::sensing_fault(heavy_plan(), FAULT_READ_ERROR, 2, 72),
          corrected_plan(20)
      };
      over_threshold_read(die + 1, plans, 1, 0, late);
      jobs.push_back(late);
    end
    begin
      eu_plan plans[$] = '{
          eu_media::sensing_fault(eu_media::soft_plan(500, 200), FAULT_SHORT, 2, 40), clean_plan()
      };
      over_threshold_read(die + 2, plans, 0, 0, late);
      jobs.push_back(late);
    end
    begin
      eu_plan plans[$] = '{
          eu_media::sensing_fault(eu_media::soft_plan(500, 200), FAULT_LONG, 1, 0),
          heavy_plan(),
          clean_plan()
      };
      plans[0].extra_beats = 3;
      over_threshold_read(die + 3, plans, 0, 0, late);
      jobs.push_back(late);
    end
    begin
      eu_plan hard_fault = eu_media::soft_plan(500, 200);
      hard_fault.fault      = FAULT_READ_ERROR;
      hard_fault.fault_beat = 20;
      begin
        eu_plan plans[$] = '{hard_fault, clean_plan()};
        over_threshold_read(die + 4, plans, 0, 0, late);
        jobs.push_back(late);
      end
    end
    begin
      eu_plan plans[$] = '{
          heavy_plan(),
          heavy_plan(),
          heavy_plan(),
          eu_media::sensing_fault(eu_media::soft_plan(500, 200), FAULT_READ_ERROR, 1, 0)
      };
      lost = scripted_read(die + 5, plans);
    end
    env.drain(1_000_000);
    expect_path(jobs[0], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
    expect_path(jobs[1], eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 1);
    expect_path(jobs[2], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
    expect_path(jobs[3], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 2);
    expect_path(jobs[4], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
    expect_path(lost, eu_pkg::OUTCOME_UNCORRECTABLE, eu_pkg::PATH_MS, 2);
    foreach (jobs[i]) print_reads(jobs[i]);
    print_reads(lost);
    env.regs.stat(eu_regs_agent::STAT_READ_FAIL, count);
    eu_check::check(count == 6, $sformatf("STAT_READ_FAIL %0d after six failed planes", count));

    // A failed sensing does not hold back a bit-flipping success
    begin
      eu_plan plans[$] = '{eu_media::sensing_fault(corrected_plan(30), FAULT_READ_ERROR, 1, 5)};
      over_threshold_read(die + 6, plans, 0, 0, late);
    end
    env.drain();
    expect_path(late, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 0);
    env.regs.set_bf_limits(40, 4);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// eu_bf ending before and after the last sensing plane, and long sensings
// -----------------------------------------------------------------------------
class eu_test_soft_timing extends eu_test_soft_base;
  function new(eu_env env);
    super.new("soft_timing", env);
    watchdog = 600_000;
  endfunction

  // The read stream runs at a fifth of full rate, and the stall rule ends a
  // failing decode after two iterations, so eu_bf is done long before plane 2
  task bf_first();
    eu_job fast;
    eu_job waits;
    env.chan.data_flow.set(FLOW_RANDOM, 20);
    env.regs.set_bf_limits(40, 1);
    begin
      eu_plan plans[$] = '{corrected_plan(15)};
      over_threshold_read(10, plans, 0, 0, fast);
    end
    begin
      eu_plan plans[$] = '{soft_case(500, 200, 0)};
      over_threshold_read(11, plans, 0, 0, waits);
    end
    env.drain();
    env.chan.data_flow.set(FLOW_FULL);
    expect_path(fast, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 0);
    expect_path(waits, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 0);
    print_reads(fast);
    print_reads(waits);
    if (fast.reads.size() == 1) begin
      eu_check::check(fast.done_cycle < fast.reads[0].planes_cycle, $sformatf(
                      "%s completed at %0d, before its last sensing plane at %0d", fast.name(),
                      fast.done_cycle, fast.reads[0].planes_cycle));
    end
    if (waits.reads.size() == 1) begin
      longint bf_end = waits.reads[0].last_cycle + 73 * (waits.reads[0].iterations + 1);
      eu_check::check(bf_end < waits.reads[0].planes_cycle, $sformatf(
                      "%s eu_bf done by about %0d, before the last sensing plane at %0d",
                      waits.name(), bf_end, waits.reads[0].planes_cycle));
    end
  endtask

  // Full-rate planes and decodes of many iterations, so eu_bf ends well after plane 2
  task bf_last();
    eu_job slow;
    eu_job waits;
    env.regs.set_bf_limits(40, 0);
    begin
      eu_plan plans[$] = '{slow_plan(8)};
      over_threshold_read(12, plans, 0, 0, slow);
    end
    begin
      eu_plan plans[$] = '{soft_case(500, 200, 0)};
      over_threshold_read(13, plans, 0, 0, waits);
    end
    env.drain();
    print_reads(slow);
    print_reads(waits);
    expect_path(waits, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 0);
    expect_path(slow, eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_BF, 0);
    if (slow.reads.size() == 1) begin
      eu_check::check(slow.done_cycle > slow.reads[0].planes_cycle, $sformatf(
                      "%s completed at %0d, after its last sensing plane at %0d", slow.name(),
                      slow.done_cycle, slow.reads[0].planes_cycle));
    end
    if (waits.reads.size() == 1) begin
      eu_check::check(waits.reads[0].last_cycle + 73 * 40 > waits.reads[0].planes_cycle,
                      $sformatf("%s eu_bf ran past the last sensing plane", waits.name()));
    end
    env.regs.set_bf_limits(40, 4);
  endtask

  // Sensings of 10 us each while hard reads of other dies go on
  task long_sensings();
    eu_job  soft_jobs[$];
    eu_job  hard_jobs[$];
    int     sensing;
    longint start = eu_check::now();
    env.chan.soft_sense_cycles = 10 * cfg.tick_prescale;
    env.regs.set_retry_count(1);
    for (int i = 0; i < 6; i++) begin
      eu_job  job;
      eu_plan plans[$];
      case (i % 3)
        0: plans = '{clean_plan()};
        1: plans = '{soft_case(500, 200, 0)};
        default: plans = '{heavy_plan(), clean_plan()};
      endcase
      over_threshold_read(30 + i % 2, plans, 0, 0, job);
      soft_jobs.push_back(job);
    end
    begin
      eu_plan plans[$] = '{heavy_plan(), heavy_plan(), soft_case(500, 200, 0)};
      soft_jobs.push_back(scripted_read(29, plans));
    end
    for (int i = 0; i < 24; i++) hard_jobs.push_back(clean_read(i % 8));
    env.wait_all(hard_jobs, 100_000);
    sensing = 0;
    foreach (soft_jobs[i]) if (!soft_jobs[i].done) sensing++;
    $display("figures: %0d reads with sensings still open when the hard reads finished", sensing);
    eu_check::check(sensing > 0, "hard reads of other dies finish while sensings are in progress");
    env.drain(1_000_000);
    foreach (soft_jobs[i]) print_reads(soft_jobs[i]);
    foreach (hard_jobs[i]) expect_outcome(hard_jobs[i], eu_pkg::OUTCOME_CLEAN, 0);
    // Two first reads that fail eu_bf beside other reads with sensings can
    // find no spare soft slot. One that gives up its min-sum decode, or whose
    // min-sum decode the model fails, goes through Retry 1 to the Soft rung.
    for (int i = 0; i < 6; i++) begin
      eu_read first = soft_jobs[i].reads[0];
      case (i % 3)
        0: expect_path(soft_jobs[i], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
        1: expect_path(soft_jobs[i], eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS,
                       (first.gave_up || first.give_up_open) ? 1 : 0);
        default: expect_path(soft_jobs[i], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
      endcase
    end
    expect_path(soft_jobs[6], eu_pkg::OUTCOME_CORRECTED, eu_pkg::PATH_MS, 1);
    $display("figures: long sensings, %0d jobs in %0d cycles", soft_jobs.size() + hard_jobs.size(),
             eu_check::now() - start);
    env.chan.soft_sense_cycles = 0;
    env.regs.set_retry_count(8);
  endtask

  task body();
    env.regs.set_break_even(2);
    bf_first();
    bf_last();
    long_sensings();
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Rate of over-threshold host reads
// -----------------------------------------------------------------------------
// Every read is clean at its stored best offset, so the rate is set by the read
// input, which carries 219 beats a codeword. Each sensing takes 4 us on the die
// (a TLC tR is tens of microseconds, cut down to keep the run short), so a die
// is busy 12 us a read and the dies can supply about 5.3 M (large) and 2.7 M
// (small) reads a second, above the 1.8 M of the read input.
class eu_test_soft_rate extends eu_test_soft_base;
  function new(eu_env env);
    super.new("soft_rate", env);
    watchdog = 600_000;
  endfunction

  task body();
    int     total = cfg.small_build ? 120 : 300;
    int     warmup = total / 6;
    real    target = 1.8e6;
    eu_job  jobs[$];
    int     block[eu_pkg::MAX_DIES];
    longint start;
    longint stop;
    real    rate;

    env.chan.soft_sense_cycles = 4 * cfg.tick_prescale;
    env.chan.latency_min       = 4;
    env.chan.latency_max       = 12;
    env.regs.set_break_even(1);
    env.media.die_model.set_sigma(0.05, 0.08);
    env.media.die_model.read_noise = 0.01;
    for (int die = 0; die < cfg.num_dies; die++) begin
      block[die] = fresh_block();
      over_threshold(die, block[die], 1);
    end
    for (int i = 0; i < total; i++) begin
      int     die = i % cfg.num_dies;
      int     page = i / cfg.num_dies;
      eu_cw_t data;
      eu_media::random_codeword(data);
      env.media.program_page(die, block[die], page, 0, env.ptype_of_page(page), data, 1'b1);
      jobs.push_back(env.request(die, block[die], page, 0));
    end

    while (env.board.completions < warmup) env.cycles(1);
    start = env.board.last_completion_cycle;
    while (env.board.completions < total && eu_check::now() - start < 1_000_000) env.cycles(1);
    stop = env.board.last_completion_cycle;
    finish();
    foreach (jobs[i]) begin
      expect_path(jobs[i], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
      eu_check::check(jobs[i].reads.size() == 1 && jobs[i].reads[0].sensings, $sformatf(
                      "%s read once with sensings", jobs[i].name()));
    end
    rate = real'(total - warmup) / (real'(stop - start) * 2.5e-9);
    $display("figures: over-threshold reads %0.3f million codewords a second (figure %0.1f)",
             rate / 1.0e6, target / 1.0e6);
    eu_check::check(rate >= target, $sformatf(
                    "over-threshold reads %0.3f M/s reach %0.1f M/s", rate / 1.0e6, target / 1.0e6
                    ));
  endtask
endclass
