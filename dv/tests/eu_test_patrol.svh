// =============================================================================
// eu_test_patrol.svh : patrol passes and the deadline bound
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers shared by the patrol tests
// -----------------------------------------------------------------------------
virtual class eu_test_patrol_base extends eu_test_soft_base;
  int dies        [$];
  int blocks      [$];
  int start_passes;
  int start_reads;
  int start_blocks;
  int start_ended;

  function new(string name, eu_env env);
    super.new(name, env);
  endfunction

  // Every codeword of the patrolled pages, clean unless a plan says otherwise
  function void program_block(int die, int block, int pages);
    for (int page = 0; page < pages; page++) begin
      for (int cw = 0; cw < 4; cw++) env.program_random(die, block, page, cw);
    end
  endfunction

  function void page_errors(int die, int block, int page, int errors = 30);
    for (int cw = 0; cw < 4; cw++)
      env.media.add_plan(die, block, page, cw, eu_media::flip_plan(errors));
  endfunction

  function void list_block(int die, int block);
    dies.push_back(die);
    blocks.push_back(block);
  endfunction

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  task start_pass(int pages);
    bit [31:0] value;
    bit        busy;
    int        next;
    int        passes;

    env.regs.set_patrol_pages(pages);
    foreach (dies[i]) env.regs.set_patrol_entry(i, dies[i], blocks[i]);
    env.regs.patrol_status(busy, next, start_passes);
    env.regs.stat(eu_regs_agent::STAT_PATROL_READ, start_reads);
    env.regs.stat(eu_regs_agent::STAT_PATROL_BLOCK, start_blocks);
    env.regs.stat(eu_regs_agent::STAT_PATROL_PASS, start_ended);
    eu_check::check(!busy, "PATROL_STATUS.BUSY clear before START");
    env.regs.irq_status(value);
    if (value[eu_regs_agent::IRQ_PATROL_DONE])
      env.regs.write(eu_regs_agent::IRQ_STATUS, 32'd1 << eu_regs_agent::IRQ_PATROL_DONE);

    env.patrol.begin_pass(dies, blocks);
    env.regs.patrol_start(dies.size());
    env.regs.patrol_status(busy, next, passes);
    eu_check::check(busy || env.patrol.pass_done(), "PATROL_STATUS.BUSY set after START");
  endtask

  // The pass has ended, with its counters, status and records as modelled
  task wait_pass(longint limit = 1_000_000);
    longint    start = eu_check::now();
    bit        busy = 1;
    int        next;
    int        passes;
    int        value;
    int        skipped = 0;
    bit [31:0] status;

    while (busy && eu_check::now() - start < limit) begin
      env.cycles(200);
      env.regs.patrol_status(busy, next, passes);
    end
    eu_check::check(!busy, $sformatf("patrol pass ended within %0d cycles", limit));
    eu_check::check(env.patrol.pass_done(), "every listed block without the detected flag patrolled");
    eu_check::check(passes == ((start_passes + 1) & 16'hFFFF), $sformatf(
                    "PATROL_STATUS.PASSES %0d after the pass, %0d before", passes, start_passes));
    eu_check::check(next == dies.size(), $sformatf("PATROL_STATUS.NEXT %0d after %0d entries", next,
                                                   dies.size()));
    env.regs.irq_status(status);
    eu_check::check(status[eu_regs_agent::IRQ_PATROL_DONE], "IRQ_STATUS.PATROL_DONE set");
    env.regs.write(eu_regs_agent::IRQ_STATUS, 32'd1 << eu_regs_agent::IRQ_PATROL_DONE);

    foreach (env.patrol.entries[i]) if (env.patrol.entries[i].skip) skipped++;
    env.regs.stat(eu_regs_agent::STAT_PATROL_PASS, value);
    eu_check::check(value == start_ended + 1, $sformatf(
                    "STAT_PATROL_PASS %0d, expected %0d", value, start_ended + 1));
    env.regs.stat(eu_regs_agent::STAT_PATROL_BLOCK, value);
    eu_check::check(value == start_blocks + env.patrol.blocks_to_write(), $sformatf(
                    "STAT_PATROL_BLOCK %0d, expected %0d", value,
                    start_blocks + env.patrol.blocks_to_write()));

    // A skipped block still costs one patrol job, the one that found the flag
    env.regs.stat(eu_regs_agent::STAT_PATROL_READ, value);
    eu_check::check(value == start_reads + env.patrol.pass_reads + skipped, $sformatf(
                    "STAT_PATROL_READ %0d, expected %0d (%0d reads, %0d skipped)", value,
                    start_reads + env.patrol.pass_reads + skipped, env.patrol.pass_reads, skipped));
    $display("figures: patrol pass of %0d entries, %0d reads, %0d skipped, in %0d cycles",
             dies.size(), env.patrol.pass_reads, skipped, eu_check::now() - env.patrol.start_cycle);
    env.patrol.end_pass();
    check_patrol_records();
  endtask

  task check_patrol_records();
    foreach (env.patrol.entries[i]) begin
      eu_patrol_entry     entry = env.patrol.entries[i];
      eu_pkg::eu_record_t expected = env.patrol.expected_record(entry);
      eu_pkg::eu_record_t seen;
      record_of(entry.die, entry.block, seen);
      eu_check::check(seen == expected, $sformatf(
                      "%s record %h (%0d pages, detected %0b), expected %h (%0d pages, detected %0b)",
                      entry.name(), seen, seen.error_pages, seen.detected, expected,
                      expected.error_pages, expected.detected));
    end
  endtask

  // The patrol read of a die whose sensing still has `ahead` cycles to run
  task wait_patrol_sensing(int die, int ahead, output bit found, input longint limit = 200000);
    longint start = eu_check::now();
    found = 0;
    while (!found && eu_check::now() - start < limit) begin
      env.cycles(1);
      found = env.chan.patrol_sensing[die].size() > 0 &&
          env.chan.patrol_sensing[die][$] - eu_check::now() >= ahead;
    end
    eu_check::check(found, $sformatf("patrol read sensing on die %0d", die));
  endtask
endclass

// -----------------------------------------------------------------------------
// A host read arriving during a patrol read of an over-threshold block
// -----------------------------------------------------------------------------
class eu_test_patrol_preempt extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_preempt", env);
    watchdog = 600_000;
  endfunction

  task body();
    int    die = 9;
    int    block = fresh_block();
    int    pages = 3;
    int    rounds = 4;
    eu_job hosts[$];
    eu_job after;

    // Sensings long enough for a host request to land inside one
    env.chan.hard_sense_cycles = 4 * cfg.tick_prescale;
    env.chan.soft_sense_cycles = 4 * cfg.tick_prescale;
    env.regs.set_break_even(2);
    over_threshold(die, block, 6, 0, 0);
    program_block(die, block, pages);
    list_block(die, block);
    start_pass(pages);

    for (int i = 0; i < rounds; i++) begin
      bit     found;
      eu_job  job;
      longint ahead;
      int     waited_before = int'(env.chan.waited_reads);
      wait_patrol_sensing(die, 3 * cfg.tick_prescale, found);
      if (!found) break;
      ahead = env.chan.patrol_sensing[die][$];
      env.program_random(die, block, 20 + i, i % 4);
      job = env.request(die, block, 20 + i, i % 4);
      env.wait_done(job, 100000);
      hosts.push_back(job);
      if (job.reads.size() == 0) continue;
      $display("figures: host read %0d offered %0d cycles after its request, %0d cycles before the patrol sensing ended",
               i, job.reads[0].offer_cycle - job.accept_cycle, ahead - job.reads[0].offer_cycle);
      eu_check::check(job.reads[0].offer_cycle < ahead, $sformatf(
                      "%s issued while the patrol read of its die was sensing", job.name()));
      eu_check::check(env.chan.waited_reads == waited_before + 1, $sformatf(
                      "%s counted as waiting behind patrol", job.name()));
      eu_check::check(job.reads[0].sensings && job.reads[0].pool == int'(eu_pkg::POOL_SOFT),
                      $sformatf("%s of the over-threshold block starts with sensings", job.name()));
    end
    eu_check::check(hosts.size() == rounds, $sformatf(
                    "%0d of %0d host reads met a patrol sensing", hosts.size(), rounds));
    foreach (hosts[i]) expect_path(hosts[i], eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);

    wait_pass();
    $display("figures: host reads waited behind at most %0d patrol sensings (target at most 1), %0d cycles",
             env.chan.worst_patrol_wait, env.chan.worst_patrol_cycles);
    eu_check::check(env.chan.worst_patrol_wait <= 1, $sformatf(
                    "host reads waited behind %0d patrol sensings, at most 1",
                    env.chan.worst_patrol_wait));

    // The clean pass wrote a count of 0, under the threshold of 2
    env.program_random(die, block, 40, 0);
    after = env.request(die, block, 40, 0);
    env.wait_done(after, 100000);
    eu_check::check(after.reads.size() > 0 && !after.reads[0].sensings, $sformatf(
                    "%s after a clean pass starts with one hard sensing", after.name()));
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// The error count of a pass, with host reads of the bad page
// -----------------------------------------------------------------------------
class eu_test_patrol_count extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_count", env);
    watchdog = 800_000;
  endfunction

  task body();
    int                 die = 12;
    int                 other = 13;
    int                 block = fresh_block();
    int                 second = fresh_block();
    int                 pages = 4;
    int                 bad = 2;
    eu_job              hosts[$];
    eu_pkg::eu_record_t seen;

    env.chan.hard_sense_cycles = cfg.tick_prescale;
    program_block(die, block, pages);
    page_errors(die, block, bad);

    // Second block: one erased codeword and one failed read, two pages counted
    for (int page = 0; page < pages; page++) begin
      for (int cw = 0; cw < 4; cw++) begin
        if (page != 0 || cw != 3) env.program_random(other, second, page, cw);
      end
    end
    env.media.add_plan(other, second, 3, 0, eu_media::fault_plan(FAULT_READ_ERROR, 5));
    list_block(die, block);
    list_block(other, second);
    start_pass(pages);

    // Host reads of the bad page and a clean page while the pass runs
    for (int i = 0; i < 24 && !env.patrol.entries[0].finished; i++) begin
      eu_job job = env.request(die, block, i % 2 == 0 ? bad : 1, (i / 2) % 4);
      env.wait_done(job, 100000);
      hosts.push_back(job);
      env.cycles($urandom_range(600, 100));
    end
    $display("figures: %0d host reads of the block during its pass", hosts.size());
    eu_check::check(hosts.size() >= 4, $sformatf("%0d host reads overlapped the pass", hosts.size()));
    foreach (hosts[i]) begin
      eu_check::check(hosts[i].done && hosts[i].outcome inside {eu_pkg::OUTCOME_CLEAN,
                                                               eu_pkg::OUTCOME_CORRECTED},
                      $sformatf("%s returned data", hosts[i].name()));
    end
    wait_pass();

    record_of(die, block, seen);
    eu_check::check(seen.error_pages == 1 && seen.detected, $sformatf(
                    "block with one bad page has count %0d, detected %0b", seen.error_pages,
                    seen.detected));
    record_of(other, second, seen);
    eu_check::check(seen.error_pages == 2, $sformatf(
                    "block with an erased codeword and a failed read has count %0d",
                    seen.error_pages));

    // Reads after the pass leave the count alone
    for (int i = 0; i < 8; i++) begin
      eu_job job = env.request(die, block, bad, i % 4);
      env.wait_done(job, 100000);
    end
    record_of(die, block, seen);
    eu_check::check(seen.error_pages == 1, $sformatf(
                    "count %0d after eight more host reads of the bad page", seen.error_pages));
    check_patrol_records();
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Listed blocks with the detected flag set are skipped
// -----------------------------------------------------------------------------
class eu_test_patrol_skip extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_skip", env);
    watchdog = 600_000;
  endfunction

  task body();
    int                 pages = 2;
    eu_pkg::eu_record_t marked = '0;

    for (int i = 0; i < 5; i++) begin
      int die = 3 + 2 * i;
      int block = fresh_block();
      program_block(die, block, pages);
      list_block(die, block);
      if (i % 2 == 1) begin
        marked.error_pages = eu_pkg::ERRCNT_W'(7 + i);
        marked.best_retry  = eu_pkg::RETRY_W'(i);
        marked.detected    = 1'b1;
        fw_write_record(die, block, marked);
      end
    end
    page_errors(dies[0], blocks[0], 1);
    start_pass(pages);
    wait_pass();

    // Every block now has the detected flag, so a second pass reads nothing
    foreach (env.patrol.entries[i]) begin
      eu_check::check(env.patrol.entries[i].skip || env.patrol.entries[i].reads == 4 * pages,
                      $sformatf("%s read %0d codewords", env.patrol.entries[i].name(),
                                env.patrol.entries[i].reads));
    end
    start_pass(pages);
    wait_pass();
    eu_check::check(env.patrol.pass_reads == 0, $sformatf(
                    "second pass over detected blocks made %0d reads", env.patrol.pass_reads));
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// A pass that takes a block over BREAK_EVEN
// -----------------------------------------------------------------------------
class eu_test_patrol_threshold extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_threshold", env);
    watchdog = 600_000;
  endfunction

  task body();
    int    die = 21;
    int    block = fresh_block();
    int    quiet = fresh_block();
    int    pages = 3;
    eu_job early;
    eu_job later;
    eu_job under;

    env.regs.set_break_even(1);
    program_block(die, block, pages);
    program_block(die, quiet, pages);
    env.media.add_plan(die, block, 1, 2, eu_media::flip_plan(40));
    env.program_random(die, block, 30, 0);
    env.program_random(die, block, 30, 1);
    env.program_random(die, quiet, 30, 0);

    early = env.request(die, block, 30, 0);
    env.wait_done(early, 100000);
    eu_check::check(early.reads.size() > 0 && !early.reads[0].sensings, $sformatf(
                    "%s before the pass starts with one hard sensing", early.name()));

    list_block(die, block);
    list_block(die, quiet);
    start_pass(pages);
    wait_pass();

    later = env.request(die, block, 30, 1);
    under = env.request(die, quiet, 30, 0);
    env.wait_done(later, 100000);
    env.wait_done(under, 100000);
    expect_path(later, eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 0);
    eu_check::check(later.reads.size() > 0 && later.reads[0].sensings
                    && later.reads[0].offset == 0, $sformatf(
                    "%s after the pass starts with sensings at the best offset", later.name()));
    eu_check::check(under.reads.size() > 0 && !under.reads[0].sensings, $sformatf(
                    "%s of a clean block after the pass starts with one hard sensing",
                    under.name()));
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Every completion before its deadline, under traffic, patrol and backpressure
// -----------------------------------------------------------------------------
class eu_test_deadline_bound extends eu_test_patrol_base;
  eu_job  jobs[$];
  int     guard_us = 20;
  int     groups = 4;
  int     group_dies[$][$];

  function new(eu_env env);
    super.new("deadline_bound", env);
    watchdog = 3_000_000;
  endfunction

  task over_threshold_job(int die, longint deadline);
    int     block = fresh_block();
    int     page = $urandom_range(255);
    eu_plan plans[$];
    over_threshold(die, block, cfg.break_even + $urandom_range(3), $urandom_range(cfg.retry_count), 0);
    env.program_random(die, block, page, 0);
    if ($urandom_range(1)) plans = '{clean_plan()};
    else plans = '{eu_media::flip_plan($urandom_range(60, 1))};
    foreach (plans[i]) env.media.add_plan(die, block, page, 0, plans[i]);
    jobs.push_back(env.request(die, block, page, 0, deadline));
  endtask

  // ---------------------------------------------------------------------------
  // Stripes
  // ---------------------------------------------------------------------------
  task set_group(int group, int members[$]);
    bit [63:0] mask = eu_stripe_table::mask_of(members);
    int        base = eu_stripe_table::STRIPE_BASE + eu_stripe_table::STRIPE_STRIDE * group;
    env.regs.write(base, mask[31:0]);
    env.regs.write(base + 4, mask[63:32]);
    env.regs.write(base + 8, 32'(members[$]));
    env.board.stripes.set(group, mask, members[$]);
  endtask

  // Groups of three to five dies spread over the build
  task make_groups();
    for (int g = 0; g < groups; g++) begin
      int members[$];
      int size = 3 + g % 3;
      for (int i = 0; i < size; i++) members.push_back((g + 1 + i * (cfg.num_dies / size)) % cfg.num_dies);
      members.sort();
      set_group(g, members);
      group_dies.push_back(members);
    end
  endtask

  // Every read of the parent fails both decoders and the members read clean
  task stripe_job(longint deadline);
    int     group = $urandom_range(groups - 1);
    int     members[$] = group_dies[group];
    int     die = members[$urandom_range(members.size() - 1)];
    int     block = fresh_block();
    int     page = $urandom_range(255);
    int     cw = $urandom_range(3);
    eu_job  job;
    env.media.program_stripe(members, members[$], block, page, cw, env.ptype_of_page(page), 1'b0);
    env.media.add_plan(die, block, page, cw, heavy_plan());
    job              = env.request(die, block, page, cw, deadline);
    job.stripe_en    = 1'b1;
    job.stripe_group = group;
    jobs.push_back(job);
  endtask

  // Half the requests go to dies on the patrol list, to meet patrol reads
  task random_job();
    int     die = $urandom_range(1) ? dies[$urandom_range(dies.size() - 1)] :
                                      $urandom_range(cfg.num_dies - 1);
    int     pick = $urandom_range(99);
    longint deadline = env.board.now_us() + $urandom_range(250, 80);
    eu_plan plans[$];

    if (pick < 35) begin
      jobs.push_back(clean_read(die, deadline));
    end else if (pick < 60) begin
      plans = '{eu_media::flip_plan($urandom_range(90, 1))};
      jobs.push_back(scripted_read(die, plans, deadline));
    end else if (pick < 75) begin
      repeat ($urandom_range(cfg.retry_count, 1)) plans.push_back(heavy_plan());
      plans.push_back($urandom_range(1) ? clean_plan() : eu_media::flip_plan(20));
      jobs.push_back(scripted_read(die, plans, deadline));
    end else if (pick < 80) begin
      repeat (cfg.retry_count + 1) plans.push_back(eu_media::flip_plan($urandom_range(1500, 300)));
      plans.push_back($urandom_range(1) ? eu_media::soft_plan($urandom_range(500, 200), 150) :
                                          heavy_plan());
      jobs.push_back(scripted_read(die, plans, deadline));
    end else if (pick < 90) begin
      over_threshold_job(die, deadline);
    end else if (pick < 93) begin
      jobs.push_back(env.request(die, fresh_block(), $urandom_range(255), $urandom_range(3),
                                 deadline));
    end else if (pick < 96) begin
      stripe_job(deadline + 150);
    end else begin
      plans = '{eu_media::fault_plan(FAULT_READ_ERROR, $urandom_range(72, 1)), clean_plan()};
      jobs.push_back(scripted_read(die, plans, deadline));
    end
  endtask

  task body();
    int     count = cfg.small_build ? 60 : 120;
    int     pages = 2;
    int     listed = cfg.small_build ? 4 : 10;
    real    worst_margin = 1.0e9;
    int     late = 0;
    int     by_deadline = 0;
    string  what;

    env.regs.set_retry_count(3);
    env.regs.set_break_even(4);
    env.regs.set_deadline_guard(guard_us);
    env.chan.hard_sense_cycles = cfg.tick_prescale / 2;
    env.chan.soft_sense_cycles = cfg.tick_prescale / 2;
    env.host.ready_flow.set(FLOW_RANDOM, 90);
    make_groups();

    // Patrol over blocks of the dies that the traffic also reads
    for (int i = 0; i < listed; i++) begin
      int die = (5 * i) % cfg.num_dies;
      int block = fresh_block();
      program_block(die, block, pages);
      if (i % 3 == 0) page_errors(die, block, i % pages, 25);
      list_block(die, block);
    end
    start_pass(pages);

    for (int i = 0; i < count; i++) begin
      random_job();
      if ($urandom_range(99) < 40) env.cycles($urandom_range(300));
      while (env.req.pending.size() > 12) env.cycles(1);
    end
    wait_pass(2_000_000);
    env.drain(2_000_000);

    foreach (jobs[i]) begin
      eu_job  job = jobs[i];
      longint due = env.board.reset_cycle + cfg.us_to_cycles(job.deadline_us);
      real    margin;
      if (!job.done) continue;
      margin = real'(due - job.done_cycle) / cfg.tick_prescale;
      if (margin < worst_margin) worst_margin = margin;
      if (job.outcome == eu_pkg::OUTCOME_DEADLINE) by_deadline++;
      if (job.done_cycle > due) begin
        late++;
        what = $sformatf("%s completed %0d cycles after its deadline at cycle %0d", job.name(),
                         job.done_cycle - due, due);
        eu_check::fail(what);
      end
    end
    $display("figures: %0d jobs, %0d ended by deadline, %0d late, guard %0d us", jobs.size(),
             by_deadline, late, guard_us);
    $display("figures: %0d member jobs, %0d rebuilds corrected, %0d failed",
             env.board.member_jobs, env.board.rebuilds_corrected, env.board.rebuilds_failed);
    $display("figures: deadline worst margin %0.2f us (target 0 or more), patrol wait worst %0d sensings (target at most 1)",
             worst_margin, env.chan.worst_patrol_wait);
    eu_check::check(env.chan.worst_patrol_wait <= 1, $sformatf(
                    "host reads waited behind %0d patrol sensings, at most 1",
                    env.chan.worst_patrol_wait));
    env.host.ready_flow.set(FLOW_FULL);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// PATROL_CTRL.STOP in the middle of a pass
// -----------------------------------------------------------------------------
class eu_test_patrol_stop extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_stop", env);
    watchdog = 600_000;
  endfunction

  // The stopped pass ends as a normal one does, and only finished blocks
  // get their record write
  task wait_stopped_pass(longint limit = 200_000);
    longint    start = eu_check::now();
    bit        busy = 1;
    int        next;
    int        passes;
    int        value;
    int        finished = 0;
    bit [31:0] status;

    while (busy && eu_check::now() - start < limit) begin
      env.cycles(100);
      env.regs.patrol_status(busy, next, passes);
    end
    eu_check::check(!busy, $sformatf("stopped pass ended within %0d cycles", limit));
    eu_check::check(passes == ((start_passes + 1) & 16'hFFFF), $sformatf(
                    "PATROL_STATUS.PASSES %0d after the stopped pass, %0d before", passes,
                    start_passes));
    eu_check::check(next == dies.size(), $sformatf(
                    "PATROL_STATUS.NEXT %0d after a stopped pass of %0d entries", next, dies.size()));
    env.regs.irq_status(status);
    eu_check::check(status[eu_regs_agent::IRQ_PATROL_DONE], "IRQ_STATUS.PATROL_DONE set");
    env.regs.write(eu_regs_agent::IRQ_STATUS, 32'd1 << eu_regs_agent::IRQ_PATROL_DONE);

    foreach (env.patrol.entries[i]) if (env.patrol.entries[i].finished) finished++;
    env.regs.stat(eu_regs_agent::STAT_PATROL_PASS, value);
    eu_check::check(value == start_ended + 1, $sformatf(
                    "STAT_PATROL_PASS %0d, expected %0d", value, start_ended + 1));
    env.regs.stat(eu_regs_agent::STAT_PATROL_BLOCK, value);
    eu_check::check(value == start_blocks + finished, $sformatf(
                    "STAT_PATROL_BLOCK %0d, expected %0d for the finished blocks", value,
                    start_blocks + finished));
    env.regs.stat(eu_regs_agent::STAT_PATROL_READ, value);
    eu_check::check(value == start_reads + env.patrol.pass_reads, $sformatf(
                    "STAT_PATROL_READ %0d, expected %0d", value,
                    start_reads + env.patrol.pass_reads));
    foreach (env.patrol.entries[i]) begin
      eu_patrol_entry entry = env.patrol.entries[i];
      $display("figures: %s, %0d reads, finished %0b", entry.name(), entry.reads, entry.finished);
    end
  endtask

  task body();
    int pages = 3;
    int reads_at_stop;
    int reads_after;
    int unfinished = 0;

    env.chan.hard_sense_cycles = cfg.tick_prescale;
    for (int i = 0; i < 4; i++) begin
      int die = 4 + 3 * i;
      int block = fresh_block();
      program_block(die, block, pages);
      list_block(die, block);
    end
    page_errors(dies[0], blocks[0], 1);
    start_pass(pages);

    // Stop once both cursors are well into their blocks
    while (env.patrol.pass_reads < 8 && eu_check::now() - env.patrol.start_cycle < 200_000)
      env.cycles(10);
    eu_check::check(env.patrol.pass_reads >= 8, "patrol reads before STOP");
    env.regs.patrol_stop(dies.size());
    env.patrol.stop();
    reads_at_stop = int'(env.patrol.pass_reads);
    wait_stopped_pass();

    // No patrol read once the pass has ended
    reads_after = int'(env.patrol.pass_reads);
    env.cycles(4000);
    eu_check::check(env.patrol.pass_reads == reads_after, $sformatf(
                    "%0d patrol reads after the stopped pass ended",
                    env.patrol.pass_reads - reads_after));
    foreach (env.patrol.entries[i]) if (!env.patrol.entries[i].finished) unfinished++;
    $display("figures: %0d patrol reads at STOP, %0d in all, %0d blocks left unfinished",
             reads_at_stop, reads_after, unfinished);
    eu_check::check(unfinished > 0 && reads_after < 4 * pages * dies.size(), $sformatf(
                    "STOP left %0d blocks unfinished after %0d reads", unfinished, reads_after));
    env.patrol.end_pass();
    check_patrol_records();

    // A new pass covers what the stopped one left, and skips blocks it finished
    start_pass(pages);
    wait_pass();
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// A patrol job that ends by its deadline
// -----------------------------------------------------------------------------
class eu_test_patrol_lost extends eu_test_patrol_base;
  function new(eu_env env);
    super.new("patrol_lost", env);
    watchdog = 400_000;
  endfunction

  task body();
    int        die = 7;
    int        block = fresh_block();
    int        pages = 2;
    int        deadline_us = 5;
    int        late_start;
    int        late_end;
    longint    held_at;
    bit [31:0] status;

    // The first patrol read is held at the channel past its deadline
    env.regs.set_deadline_default(deadline_us);
    program_block(die, block, pages);
    page_errors(die, block, 1);
    list_block(die, block);
    env.regs.stat(eu_regs_agent::STAT_LATE_PLANE, late_start);
    env.chan.die_hold[die] = 1'b1;
    start_pass(pages);
    while (env.patrol.pass_reads == 0 && eu_check::now() - env.patrol.start_cycle < 50_000)
      env.cycles(1);
    eu_check::check(env.patrol.pass_reads == 1, "first patrol read accepted by the channel");
    held_at = eu_check::now();

    // Past the deadline, a sweep pass and a tick before the planes go
    env.cycles(cfg.us_to_cycles(deadline_us) + 4 * cfg.num_jobs + 2 * cfg.tick_prescale);
    eu_check::check(env.patrol.pass_reads == 1, $sformatf(
                    "%0d patrol reads while the first was held", env.patrol.pass_reads));
    env.chan.die_hold[die] = 1'b0;
    wait_pass();

    // The Lost codeword was read again, and its late plane drained and counted
    eu_check::check(env.patrol.entries[0].reads == 4 * pages + 1, $sformatf(
                    "%s read %0d codewords, expected %0d with the lost one again",
                    env.patrol.entries[0].name(), env.patrol.entries[0].reads, 4 * pages + 1));
    env.regs.stat(eu_regs_agent::STAT_LATE_PLANE, late_end);
    eu_check::check(late_end - late_start == 1, $sformatf(
                    "STAT_LATE_PLANE counted %0d, expected the one plane of the lost read",
                    late_end - late_start));
    env.regs.irq_status(status);
    eu_check::check(status[eu_regs_agent::IRQ_LATE_PLANE], "IRQ_STATUS.LATE_PLANE set");
    env.regs.set_deadline_default(100000);
    finish();
  endtask
endclass
