// =============================================================================
// eu_test_system.svh : latency, throughput, backpressure, reset and random
// =============================================================================

// -----------------------------------------------------------------------------
// Clean bypass latency with every decoder busy and 32 jobs in recovery
// -----------------------------------------------------------------------------
class eu_test_bypass_latency extends eu_test;
  function new(eu_env env);
    super.new("bypass_latency", env);
    watchdog = 400_000;
  endfunction

  task recovering(output int count);
    bit [31:0] value;
    env.regs.read(eu_regs_agent::JOBS, value);
    count = int'(value[24:16]);
  endtask

  task body();
    int load_jobs = 32;
    int clean_dies = cfg.num_dies / 2;
    int per_phase = cfg.small_build ? 12 : 20;
    eu_flow_e patterns[3] = '{FLOW_BURSTY, FLOW_ALTERNATE, FLOW_RANDOM};
    eu_job load[$];
    eu_job clean[$];
    int count = 0;
    int low;
    longint start;
    string what;

    // A failed first read puts every load job in recovery at once, and its failing
    // decodes run to the iteration limit, so every decoder stays busy
    env.regs.set_bf_limits(40, 0);
    env.regs.set_retry_count(3);
    for (int i = 0; i < load_jobs; i++) begin
      eu_plan plans[$] = '{eu_media::fault_plan(FAULT_READ_ERROR, 3), heavy_plan()};
      load.push_back(scripted_read(clean_dies + i % (cfg.num_dies - clean_dies), plans));
    end
    start = eu_check::now();
    while (count < load_jobs && eu_check::now() - start < 100000) begin
      env.cycles(100);
      recovering(count);
    end
    what = $sformatf("%0d jobs in recovery before the clean reads", count);
    eu_check::check(count == load_jobs, what);
    low = count;

    // Clean reads on the lower dies under each input pattern
    cfg.check_latency = 1;
    foreach (patterns[p]) begin
      eu_job phase[$];
      bit    open = 1;
      env.chan.data_flow.set(patterns[p], 60);
      for (int i = 0; i < per_phase; i++) phase.push_back(clean_read(i % clean_dies));
      while (open) begin
        env.cycles(100);
        recovering(count);
        if (count < low) low = count;
        open = 0;
        foreach (phase[i]) if (!phase[i].done) open = 1;
      end
      foreach (phase[i]) clean.push_back(phase[i]);
    end
    cfg.check_latency = 0;
    $display("figures: at least %0d jobs were in recovery while clean reads completed", low);
    what = $sformatf("all %0d load jobs stayed in recovery (low %0d)", load_jobs, low);
    eu_check::check(low == load_jobs, what);

    // Heavy patterns fail at any iteration limit, so the load drains at one iteration
    env.regs.set_bf_limits(1, 0);
    env.regs.set_ms_limits(1, 1);
    finish(2000000);
    foreach (clean[i]) expect_outcome(clean[i], eu_pkg::OUTCOME_CLEAN, 0);
    foreach (load[i]) expect_outcome(load[i], eu_pkg::OUTCOME_UNCORRECTABLE, 3);
    $display("figures: clean bypass worst first beat %0d cycles (target %0d)",
             env.board.worst_first, cfg.first_beat_limit);
    $display("figures: clean bypass worst last beat %0d cycles (target %0d)", env.board.worst_last,
             cfg.last_beat_limit);
  endtask
endclass

// -----------------------------------------------------------------------------
// Decode throughput with errors in every codeword
// -----------------------------------------------------------------------------
class eu_test_throughput extends eu_test;
  int     total;
  int     warmup;
  real    target;
  int     errors      = 70;
  longint chosen      = 0;
  eu_job  jobs   [$];

  function new(eu_env env, string name = "throughput");
    super.new(name, env);
  endfunction

  virtual function void setup();
    total  = cfg.small_build ? 60 : 200;
    warmup = total / 8;
  endfunction

  // Error patterns that the model decodes, steered to an average near five iterations.
  // A bit-flipping decode depends on the error pattern only, so it is tried on the
  // all-zero codeword.
  virtual function eu_plan next_plan(int i);
    eu_plan plan;
    eu_cw_t zero;
    eu_cw_t decisions;
    bit     ok;
    int     taken;
    int     corrected;
    do begin
      plan = eu_media::flip_plan(errors);
      foreach (zero[b]) zero[b] = plan.flips[b];
      cfg.bf.decode(zero, ok, taken, corrected, decisions);
    end while (!ok || taken == 0);
    chosen += taken;
    if (real'(chosen) / (i + 1) < 4.75) errors = errors < 90 ? errors + 2 : errors;
    else errors = errors > 20 ? errors - 2 : errors;
    return plan;
  endfunction

  virtual function void prepared();
    $display("figures: %0d codewords prepared, %0.2f model iterations on average", total,
             real'(chosen) / total);
  endfunction

  task body();
    longint start;
    longint stop;
    real    rate;
    real    average;
    longint iterations = 0;
    int     counted = 0;

    target = cfg.small_build ? 1.0e6 : 3.5e6;
    setup();
    env.chan.latency_min = 4;
    env.chan.latency_max = 12;

    for (int i = 0; i < total; i++) begin
      eu_plan plans[$] = '{next_plan(i)};
      jobs.push_back(scripted_read(i % cfg.num_dies, plans));
    end
    prepared();
    while (env.board.completions < warmup) env.cycles(1);
    start = eu_check::now();
    while (env.board.completions < total && eu_check::now() - start < 2_000_000) env.cycles(1);
    stop = env.board.last_completion_cycle;
    finish();

    for (int i = warmup; i < total; i++) begin
      if (jobs[i].reads.size() > 0 && jobs[i].reads[0].predicted) begin
        iterations += jobs[i].reads[0].iterations;
        counted++;
      end
    end
    average = counted > 0 ? real'(iterations) / counted : 0.0;
    rate = real'(total - warmup) / (real'(stop - start) * 2.5e-9);
    $display(
        "figures: throughput %0.3f million codewords a second (target %0.1f), %0.2f model iterations on average",
        rate / 1.0e6, target / 1.0e6, average);
    eu_check::check(average <= 5.0 && average > 0.0, $sformatf(
                    "model averages %0.2f iterations, at most five", average));
    eu_check::check(rate >= target, $sformatf(
                    "throughput %0.3f M/s meets %0.1f M/s", rate / 1.0e6, target / 1.0e6));
    foreach (jobs[i]) expect_outcome(jobs[i], eu_pkg::OUTCOME_CORRECTED, 0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Host share of the job table full: request backpressure
// -----------------------------------------------------------------------------
class eu_test_table_full extends eu_test;
  function new(eu_env env);
    super.new("table_full", env);
  endfunction

  // The host share fills with descriptors blocked; those jobs then expire in their
  // die queues, which frees the entries for the requests held at the port
  task body();
    eu_job held[$];
    eu_job waiting[$];
    longint steady;
    longint deadline = env.board.now_us() + 15;
    string what;

    env.chan.desc_flow.set(FLOW_STOP);
    for (int i = 0; i < cfg.host_limit; i++) held.push_back(clean_read(i % cfg.num_dies, deadline));
    for (int i = 0; i < 8; i++) waiting.push_back(clean_read(i % cfg.num_dies));

    steady = eu_check::now();
    while (eu_check::now() - steady < 1000 && env.req.accepted <= cfg.host_limit) begin
      longint taken = env.req.accepted;
      env.cycles(1);
      if (env.req.accepted != taken) steady = eu_check::now();
    end
    $display("figures: %0d requests accepted with descriptors blocked (host limit %0d)",
             env.req.accepted, cfg.host_limit);
    what = $sformatf("accepted %0d requests, host limit %0d", env.req.accepted, cfg.host_limit);
    eu_check::check(env.req.accepted == cfg.host_limit, what);
    eu_check::check(env.req.vif.valid === 1'b1 && env.req.vif.ready !== 1'b1,
                    "req_ready low with the host share full");

    // Ended jobs still sit in their die queues, so the waiting requests may need the
    // queues to move before entries free up
    env.wait_all(held, 20000);
    env.chan.desc_flow.set(FLOW_FULL);
    finish();
    foreach (held[i]) expect_outcome(held[i], eu_pkg::OUTCOME_DEADLINE);
    foreach (waiting[i]) expect_outcome(waiting[i], eu_pkg::OUTCOME_CLEAN, 0);
    $display("figures: %0d descriptors offered before their jobs expired",
             env.board.late_descriptors);
    eu_check::check(env.board.late_descriptors <= 1, "at most the offered descriptor is late");
  endtask
endclass

// -----------------------------------------------------------------------------
// A die in recovery does not hold up other dies
// -----------------------------------------------------------------------------
class eu_test_die_isolation extends eu_test;
  function new(eu_env env);
    super.new("die_isolation", env);
  endfunction

  // Four failing jobs on one die keep its credits taken and its queue full while
  // clean reads go to eight other dies
  task body();
    int    slow_die = 5;
    eu_job slow[$];
    eu_job fast[$];
    int    worst = 0;
    bit    overlap;
    int    limit;
    string what;

    env.regs.set_bf_limits(10, 0);
    env.regs.set_retry_count(2);
    for (int i = 0; i < 4; i++) begin
      eu_plan plans[$] = '{heavy_plan()};
      slow.push_back(scripted_read(slow_die, plans));
    end
    env.cycles(300);
    for (int i = 0; i < 40; i++) fast.push_back(clean_read(6 + i % 8));
    env.wait_all(fast, 100000);
    overlap = 0;
    foreach (slow[i]) if (!slow[i].done) overlap = 1;
    foreach (fast[i]) begin
      if (fast[i].done && fast[i].done_cycle - fast[i].accept_cycle > worst)
        worst = int'(fast[i].done_cycle - fast[i].accept_cycle);
    end
    $display("figures: other dies' reads took at most %0d cycles from request to last beat", worst);
    eu_check::check(overlap, "die in recovery still busy when the other dies finished");
    // The shared read stream carries 73 beats a plane, so that is the only wait expected
    limit = 73 * fast.size() + 1500;
    what  = $sformatf("other dies' reads within %0d cycles (%0d)", limit, worst);
    eu_check::check(worst < limit, what);
    finish(2000000);
    foreach (slow[i]) expect_outcome(slow[i], eu_pkg::OUTCOME_UNCORRECTABLE, 2);
  endtask
endclass

// -----------------------------------------------------------------------------
// Reset with jobs mid-ladder, then clean traffic
// -----------------------------------------------------------------------------
class eu_test_reset extends eu_test;
  function new(eu_env env);
    super.new("reset", env);
  endfunction

  task body();
    eu_job  first   [$];
    eu_job  after   [$];
    int     mid = 0;
    longint start;

    for (int i = 0; i < 32; i++) begin
      eu_plan plans[$];
      if (i % 2 == 0) begin
        plans = '{heavy_plan(), heavy_plan(), heavy_plan(), eu_media::flip_plan(30)};
      end else begin
        plans = '{eu_media::flip_plan(25)};
      end
      first.push_back(scripted_read(i % 16, plans));
    end

    // Wait until several jobs are past their first read
    start = eu_check::now();
    while (mid < 6 && eu_check::now() - start < 100000) begin
      env.cycles(16);
      mid = 0;
      foreach (first[i]) if (!first[i].done && first[i].reads.size() >= 2) mid++;
    end
    $display("figures: reset with %0d live jobs, %0d of them past their first read",
             env.live_jobs(), mid);
    eu_check::check(mid >= 6, $sformatf("%0d jobs mid-ladder at reset", mid));
    env.reset();

    for (int i = 0; i < 24; i++) begin
      if (i % 4 == 0) begin
        eu_plan plans[$] = '{corrected_plan(15)};
        after.push_back(scripted_read(i % 16, plans));
      end else begin
        after.push_back(clean_read(i % 16));
      end
    end
    finish();
    foreach (after[i]) begin
      eu_check::check(
          after[i].done && after[i].outcome inside {eu_pkg::OUTCOME_CLEAN,
                                                                 eu_pkg::OUTCOME_CORRECTED},
          $sformatf("%s after reset returned data", after[i].name()));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Random traffic with backpressure, errors and a reset under traffic
// -----------------------------------------------------------------------------
class eu_test_random extends eu_test;
  function new(eu_env env);
    super.new("random", env);
  endfunction

  // Blocks at or over the break-even threshold, read with sensings first
  task over_threshold_job(int die, longint deadline);
    eu_pkg::eu_record_t record = '0;
    int                 block = fresh_block();
    int                 page = $urandom_range(255);
    int                 pick = $urandom_range(99);
    eu_plan             plans[$];
    record.error_pages = eu_pkg::ERRCNT_W'(cfg.break_even + $urandom_range(3));
    record.best_retry  = eu_pkg::RETRY_W'($urandom_range(cfg.retry_count));
    record.llr_field   = eu_pkg::LLR_FIELD_W'($urandom_range(1));
    fw_write_record(die, block, record);
    env.program_random(die, block, page, 0);
    if (pick < 25) plans = '{clean_plan()};
    else if (pick < 50) plans = '{eu_media::flip_plan($urandom_range(80, 1))};
    else if (pick < 75) plans = '{eu_media::soft_plan($urandom_range(600, 200), 200)};
    else plans = '{heavy_plan(), $urandom_range(1) ? clean_plan() : eu_media::flip_plan(20)};
    foreach (plans[i]) env.media.add_plan(die, block, page, 0, plans[i]);
    void'(env.request(die, block, page, 0, deadline));
  endtask

  // Every hard read fails, so the job reaches the soft rung
  function void soft_rung_job(int die, longint deadline);
    eu_plan plans[$];
    repeat (cfg.retry_count + 1) plans.push_back(eu_media::flip_plan($urandom_range(1500, 300)));
    plans.push_back($urandom_range(3) != 0 ? eu_media::soft_plan($urandom_range(600, 200), 150) :
                                             heavy_plan());
    void'(scripted_read(die, plans, deadline));
  endfunction

  task random_job();
    int     die = $urandom_range(cfg.num_dies - 1);
    int     pick = $urandom_range(99);
    int     ladder = $urandom_range(99);
    eu_plan plans                                  [$];
    longint deadline = 0;

    if ($urandom_range(99) < 4) deadline = env.board.now_us() + $urandom_range(40, 4);
    if (ladder < 12) begin
      over_threshold_job(die, deadline);
    end else if (ladder < 20) begin
      soft_rung_job(die, deadline);
    end else if (pick < 40) begin
      eu_job job = clean_read(die, deadline);
      if ($urandom_range(99) < 10) env.dram.fail_record_read(job.die, job.block);
    end else if (pick < 55) begin
      int block = fresh_block();
      int page = $urandom_range(255);
      eu_cw_t data;
      eu_media::random_codeword(data);
      env.media.die_model.set_retention(die, block, 0.05 * $urandom_range(6));
      env.media.program_page(die, block, page, 0, env.ptype_of_page(page), data, 1'b1);
      void'(env.request(die, block, page, 0, deadline));
    end else if (pick < 72) begin
      plans = '{eu_media::flip_plan($urandom_range(120, 1)), clean_plan()};
      void'(scripted_read(die, plans, deadline));
    end else if (pick < 82) begin
      repeat ($urandom_range(3, 1)) plans.push_back(heavy_plan());
      plans.push_back($urandom_range(1) ? clean_plan() : eu_media::flip_plan(20));
      void'(scripted_read(die, plans, deadline));
    end else if (pick < 87) begin
      void'(env.request(die, fresh_block(), $urandom_range(255), $urandom_range(3), deadline));
    end else if (pick < 94) begin
      eu_fault_e faults[3] = '{FAULT_READ_ERROR, FAULT_SHORT, FAULT_LONG};
      plans = '{
          eu_media::fault_plan
          (
              faults[$urandom_range(2)], $urandom_range(72, 1), $urandom_range(9, 1)
          ),
          clean_plan()
      };
      void'(scripted_read(die, plans, deadline));
    end else if (pick < 97) begin
      plans = '{zero_plan(), clean_plan()};
      void'(scripted_read(die, plans, deadline));
    end else begin
      // Only a sensing plane is stray for certain, since the channel model holds it
      // back from a job number with sensings outstanding. A stray hard plane could
      // meet a job whose descriptor was just issued.
      env.chan.inject($urandom_range(cfg.num_jobs - 1), $urandom_range(2, 1));
      void'(clean_read(die, deadline));
    end
  endtask

  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      random_job();
      if ($urandom_range(99) < 30) env.cycles($urandom_range(200));
      while (env.req.pending.size() > 16) env.cycles(1);
      if (i % 16 == 0) begin
        env.chan.data_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
        env.host.ready_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
        env.chan.desc_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
      end
    end
  endtask

  task body();
    int count = cfg.small_build ? 60 : 120;
    env.regs.set_retry_count(4);
    env.regs.set_break_even(6);
    env.dram.latency_max = 400;
    env.dram.r_flow.set(FLOW_RANDOM, 70);
    env.dram.ar_flow.set(FLOW_RANDOM, 70);
    env.chan.dirty_tail = 1'b1;

    traffic(count / 2);
    env.cycles($urandom_range(3000, 500));
    $display("figures: reset under traffic with %0d live jobs", env.live_jobs());
    env.reset();
    env.regs.set_retry_count(4);
    env.regs.set_break_even(6);
    traffic(count / 2);
    env.chan.data_flow.set(FLOW_FULL);
    env.host.ready_flow.set(FLOW_FULL);
    env.chan.desc_flow.set(FLOW_FULL);
    finish(3000000);
  endtask
endclass
