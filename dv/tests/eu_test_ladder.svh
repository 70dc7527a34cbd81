// =============================================================================
// eu_test_ladder.svh : retries, block records, deadlines and DRAM errors
// =============================================================================

// -----------------------------------------------------------------------------
// Retry that succeeds after failing reads, and the best offset it leaves
// -----------------------------------------------------------------------------
class eu_test_retry extends eu_test;
  function new(eu_env env);
    super.new("retry", env);
  endfunction

  task body();
    int                 die = 9;
    int                 block = fresh_block();
    eu_job              first;
    eu_job              second;
    eu_job              third;
    eu_job              miscorrected;
    eu_plan             pattern = new();
    eu_pkg::eu_record_t record;

    // Two failing reads, then a clean one at retry 2
    env.program_random(die, block, 10, 0);
    env.media.add_plan(die, block, 10, 0, heavy_plan());
    env.media.add_plan(die, block, 10, 0, heavy_plan());
    env.media.add_plan(die, block, 10, 0, clean_plan());
    first = env.request(die, block, 10, 0);
    env.drain();
    expect_outcome(first, eu_pkg::OUTCOME_CLEAN, 2);
    record_of(die, block, record);
    eu_check::check(record.best_retry == 2, $sformatf(
                    "block %0d best retry %0d after a read at retry 2", block, record.best_retry));

    // A clean read at offset 0 moves the best offset back to entry 0
    env.program_random(die, block, 11, 1);
    second = env.request(die, block, 11, 1);
    env.drain();
    expect_outcome(second, eu_pkg::OUTCOME_CLEAN, 0);
    record_of(die, block, record);
    eu_check::check(record.best_retry == 0, $sformatf(
                    "block %0d best retry %0d after a clean first read", block, record.best_retry));

    // A decoded read at retry 3
    env.program_random(die, block, 12, 2);
    env.media.add_plan(die, block, 12, 2, heavy_plan());
    env.media.add_plan(die, block, 12, 2, eu_media::fault_plan(FAULT_READ_ERROR, 5));
    env.media.add_plan(die, block, 12, 2, zero_plan());
    env.media.add_plan(die, block, 12, 2, corrected_plan(12));
    third = env.request(die, block, 12, 2);
    env.drain();
    expect_outcome(third, eu_pkg::OUTCOME_CORRECTED, 3);
    record_of(die, block, record);
    eu_check::check(record.best_retry == 3, $sformatf(
                    "block %0d best retry %0d after a decode at retry 3", block, record.best_retry
                    ));

    // A zero-syndrome pattern on every read leaves the record alone
    pattern.has_flips = 1'b1;
    eu_media::random_codeword(pattern.flips);
    env.program_random(die, block, 13, 3);
    env.media.add_plan(die, block, 13, 3, pattern);
    miscorrected = env.request(die, block, 13, 3);
    env.drain();
    expect_outcome(miscorrected, eu_pkg::OUTCOME_UNCORRECTABLE, cfg.retry_count);
    record_of(die, block, record);
    eu_check::check(record.best_retry == 3, $sformatf(
                    "block %0d best retry %0d after miscorrections only", block, record.best_retry
                    ));
    retention();
    finish();
  endtask

  // A block read through the die model with a retention shift that the retry
  // offsets undo, so the first reads fail and a later one decodes
  task retention();
    int                 die = 10;
    int                 block = fresh_block();
    int                 page = 21;
    int                 ptype = env.ptype_of_page(page);
    eu_cw_t             data;
    eu_job              job;
    bit                 recovered;
    string              what;
    eu_pkg::eu_record_t record;

    eu_media::random_codeword(data);
    env.media.die_model.set_retention(die, block, 0.4);
    env.media.program_page(die, block, page, 1, ptype, data, 1'b1);
    job = env.request(die, block, page, 1);
    env.drain();
    foreach (job.reads[i]) begin
      int errors = env.media.die_model.errors(die, block, page, 1, ptype, job.reads[i].hard);
      $display("figures: retention read %0d at offset %0d has %0d bit errors", i,
               job.reads[i].offset, errors);
    end
    recovered = job.done && job.retries >= 2;
    recovered &= job.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED};
    what = $sformatf("%s recovered at retry %0d", job.name(), job.retries);
    eu_check::check(recovered, what);
    record_of(die, block, record);
    what = $sformatf(
        "block %0d best retry %0d after recovery at retry %0d",
        block,
        record.best_retry,
        job.retries
    );
    eu_check::check(record.best_retry == job.retries, what);
  endtask
endclass

// -----------------------------------------------------------------------------
// Deadline expiry in every waiting place, each followed by reuse
// -----------------------------------------------------------------------------
class eu_test_deadline extends eu_test;
  function new(eu_env env);
    super.new("deadline", env);
    watchdog = 150_000;
  endfunction

  function longint soon(int us);
    return env.board.now_us() + us;
  endfunction

  // New owners for the entries that were just freed
  task reuse(string place);
    eu_job jobs[$];
    for (int i = 0; i < 12; i++) begin
      if (i % 3 == 0) begin
        eu_plan plans[$] = '{eu_media::flip_plan(20), clean_plan()};
        jobs.push_back(scripted_read(i % 8, plans));
      end else begin
        jobs.push_back(clean_read(i % 8));
      end
    end
    env.drain();
    foreach (jobs[i]) begin
      eu_check::check(
          jobs[i].done && jobs[i].outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED},
          $sformatf("%s after the %s expiry returned data", jobs[i].name(), place));
    end
  endtask

  // Waiting in the die queue behind two held descriptors
  task in_die_queue();
    int    die = 20;
    eu_job front[2];
    eu_job late;
    env.chan.die_hold[die] = 1'b1;
    foreach (front[i]) front[i] = clean_read(die);
    foreach (front[i]) wait_until_issued(front[i]);
    late = clean_read(die, soon(4));
    env.wait_done(late, 20000);
    expect_outcome(late, eu_pkg::OUTCOME_DEADLINE);
    env.chan.die_hold[die] = 1'b0;
    env.drain();
    foreach (front[i]) expect_outcome(front[i], eu_pkg::OUTCOME_CLEAN, 0);
    eu_check::check(late.reads.size() == 0, $sformatf(
                    "%s never issued after its expiry in the die queue (%0d reads)",
                    late.name(),
                    late.reads.size()
                    ));
    reuse("die queue");
  endtask

  // Waiting in the decoder FIFO behind decodes that run to the iteration limit
  task in_decoder_fifo();
    eu_job load[$];
    eu_job late[$];
    int    expired = 0;
    env.regs.set_bf_limits(40, 0);
    for (int i = 0; i < 2 * cfg.num_bf + 4; i++) begin
      eu_plan plans[$] = '{heavy_plan(), clean_plan()};
      load.push_back(scripted_read(8 + i % 8, plans));
    end
    env.cycles(2000);
    for (int i = 0; i < 4; i++) begin
      eu_plan plans[$] = '{eu_media::flip_plan(40), clean_plan()};
      late.push_back(scripted_read(16 + i, plans, soon(3)));
    end
    env.wait_all(late, 200000);

    // The load only fails its decodes, so it drains at one iteration
    env.regs.set_bf_limits(1, 0);
    env.drain(1000000);
    foreach (late[i]) if (late[i].outcome == eu_pkg::OUTCOME_DEADLINE) expired++;
    $display("figures: %0d of %0d jobs queued for decoding expired", expired, late.size());
    eu_check::check(expired > 0, "a job queued for decoding expired by its deadline");
    env.regs.set_bf_limits(40, 4);
    reuse("decoder FIFO");
  endtask

  // Expiry in the middle of a long decode, with the stall rule off so that a
  // failing decode runs its 40 iterations (about 7 us)
  task in_decoder();
    eu_plan hold = heavy_plan();
    eu_job  job;
    env.regs.set_bf_limits(40, 0);
    hold.hold_until = eu_check::now() + 4 * cfg.tick_prescale;
    begin
      eu_plan plans[$] = '{hold, clean_plan()};
      job = scripted_read(24, plans, soon(7));
    end
    env.wait_done(job, 40000);
    expect_outcome(job, eu_pkg::OUTCOME_DEADLINE);
    eu_check::check(job.reads.size() == 1, $sformatf(
                    "%s ended during its first decode (%0d reads)", job.name(), job.reads.size()));
    env.drain();
    env.regs.set_bf_limits(40, 4);
    reuse("decoder");
  endtask

  // Expiry while its record lookup misses in DRAM
  task in_record_miss();
    int    die = 25;
    int    block = fresh_block();
    eu_job job;
    env.program_random(die, block, 3, 0);
    env.dram.hold_record_read(die, block, eu_check::now() + 8 * cfg.tick_prescale);
    job = env.request(die, block, 3, 0, soon(3));
    env.wait_done(job, 20000);
    expect_outcome(job, eu_pkg::OUTCOME_DEADLINE);
    env.cycles(6 * cfg.tick_prescale);
    eu_check::check(job.reads.size() == 0, $sformatf(
                    "%s never issued after expiring on a record miss", job.name()));
    job = env.request(die, block, 3, 0);
    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);
    reuse("record miss");
  endtask

  // Expiry with its planes still at the channel
  task with_planes_outstanding();
    eu_plan hold = new();
    eu_job  job;
    hold.hold_until = eu_check::now() + 9 * cfg.tick_prescale;
    begin
      eu_plan plans[$] = '{hold};
      job = scripted_read(26, plans, soon(4));
    end
    env.wait_done(job, 20000);
    expect_outcome(job, eu_pkg::OUTCOME_DEADLINE);
    while (!(job.reads.size() > 0 && job.reads[0].delivered) && eu_check::now() < hold.hold_until + 4000)
      env.cycles(1);
    eu_check::check(job.reads.size() == 1 && job.reads[0].delivered, $sformatf(
                    "late plane of %s delivered after its expiry", job.name()));
    reuse("outstanding planes");
  endtask

  task body();
    in_die_queue();
    in_decoder_fifo();
    in_decoder();
    in_record_miss();
    with_planes_outstanding();
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Deadline expiry with the descriptor port held off
// -----------------------------------------------------------------------------
class eu_test_deadline_blocked extends eu_test;
  function new(eu_env env);
    super.new("deadline_blocked", env);
  endfunction

  // Four jobs share die 0 and four sit on dies of their own
  task body();
    eu_job jobs[$];
    longint deadline = env.board.now_us() + 5;
    env.chan.desc_flow.set(FLOW_STOP);
    for (int i = 0; i < 4; i++) jobs.push_back(clean_read(0, deadline));
    for (int i = 1; i <= 4; i++) jobs.push_back(clean_read(i, deadline));
    env.wait_all(jobs, 6000);
    foreach (jobs[i]) begin
      $display("figures: %s %s at cycle %0d, deadline cycle %0d", jobs[i].name(),
               jobs[i].done ? jobs[i].outcome.name() : "live", jobs[i].done_cycle,
               env.board.deadline_cycle(jobs[i]));
    end
    env.chan.desc_flow.set(FLOW_FULL);
    finish();
    foreach (jobs[i]) expect_outcome(jobs[i], eu_pkg::OUTCOME_DEADLINE);
  endtask
endclass

// -----------------------------------------------------------------------------
// DRAM error responses on record reads
// -----------------------------------------------------------------------------
class eu_test_dram_error extends eu_test;
  function new(eu_env env);
    super.new("dram_error", env);
  endfunction

  task body();
    eu_job              jobs                  [$];
    int                 die = 17;
    int                 block = fresh_block();
    eu_pkg::eu_record_t record;
    int                 count;
    bit                 error;

    // A stored record that an error response must not deliver
    record = '0;
    record.best_retry = 4'd6;
    env.dram.set_record(die, block, record);
    env.dram.fail_record_read(die, block);
    env.program_random(die, block, 1, 0);
    env.media.add_plan(die, block, 1, 0, heavy_plan());
    env.media.add_plan(die, block, 1, 0, clean_plan());
    jobs.push_back(env.request(die, block, 1, 0));

    // Errors under other traffic
    env.dram.latency_max = 300;
    for (int i = 0; i < 24; i++) begin
      eu_job job = clean_read(i % 12);
      if (i % 4 == 0) env.dram.fail_record_read(job.die, job.block);
      jobs.push_back(job);
    end
    env.drain();
    expect_outcome(jobs[0], eu_pkg::OUTCOME_CLEAN, 1);
    for (int i = 1; i < jobs.size(); i++) expect_outcome(jobs[i], eu_pkg::OUTCOME_CLEAN, 0);
    record_error_seen();
    env.regs.stat(eu_regs_agent::STAT_RECORD_ERROR, count);
    eu_check::check(count == 7, $sformatf("STAT_RECORD_ERROR %0d after 7 error fetches", count));

    // The default record was used, so the retry leaves best retry 1
    record_of(die, block, record);
    eu_check::check(
        record.best_retry == 1, $sformatf(
        "block %0d best retry %0d after an error fetch and a retry 1 read", block, record.best_retry
        ));

    // A write-back error on the flush of a dirty record
    block = fresh_block();
    env.program_random(die, block, 2, 0);
    env.media.add_plan(die, block, 2, 0, heavy_plan());
    env.media.add_plan(die, block, 2, 0, clean_plan());
    jobs.push_back(env.request(die, block, 2, 0));
    env.drain();
    expect_outcome(jobs[jobs.size()-1], eu_pkg::OUTCOME_CLEAN, 1);
    env.dram.fail_record_write(die, block);
    env.regs.flush(error);
    env.regs.stat(eu_regs_agent::STAT_RECORD_ERROR, count);
    eu_check::check(count == 8, $sformatf("STAT_RECORD_ERROR %0d after a write-back error", count));
    finish();
  endtask
endclass
