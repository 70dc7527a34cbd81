// =============================================================================
// eu_test_upfront_room.svh : clean read behind a sensed up-front read
// =============================================================================

class eu_test_upfront_room extends eu_test_soft_room;
  localparam int BREAK_EVEN  = 4;
  localparam int ERROR_PAGES = 40;

  int fill_count;

  function new(eu_env env);
    super.new(env, "upfront_room");
    watchdog = 300_000;
  endfunction

  // ---------------------------------------------------------------------------
  // Up-front jobs
  // ---------------------------------------------------------------------------
  // Every plane of the first read carries the same errors, so both decoders
  // fail it, and the Retry 1 read is clean
  task upfront_block(int die, output int block, output int page, output int cw);
    eu_plan plans[$] = '{bad_plan(), clean_plan()};
    block = fresh_block();
    page  = $urandom_range(255);
    cw    = $urandom_range(3);
    over_threshold(die, block, ERROR_PAGES);
    env.program_random(die, block, page, cw);
    foreach (plans[i]) env.media.add_plan(die, block, page, cw, plans[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Point at which the soft slots hold planes that wait for eu_ms
  // ---------------------------------------------------------------------------
  // With one job for every soft slot and every eu_ms, the slots are full once
  // every first read is in and each eu_bf decode of them is over, even with
  // one instance taking them in turn, in a design that sends each to eu_ms
  task wait_fill(eu_job fill[$]);
    longint start = eu_check::now();
    longint last_hard;
    longint bf_drain;
    int     decodes = (fill_count + cfg.num_bf - 1) / cfg.num_bf;
    int     steps = eu_pkg::CW_BEATS * max_bf_iterations + BF_STALL_STEP + BF_LIMIT_TAIL;
    bit     hard_in;

    bf_drain = BF_FIRST + BF_TURN + decodes * (BF_NEXT + steps);
    do begin
      env.cycles(1);
      hard_in   = 1'b1;
      last_hard = 0;
      foreach (fill[i]) begin
        if (fill[i].reads.size() == 0 || !fill[i].reads[0].all_delivered) hard_in = 1'b0;
        else if (fill[i].reads[0].planes_cycle > last_hard) last_hard = fill[i].reads[0].planes_cycle;
      end
    end while (!(hard_in && eu_check::now() >= last_hard + bf_drain)
               && eu_check::now() - start < 100_000);
    trigger = eu_check::now();
    eu_check::check(hard_in, $sformatf("every first read of %0d fill jobs in by cycle %0d",
                                       fill_count, trigger));
    $display("figures: clean reads sent at cycle %0d, last fill plane at %0d, eu_bf drain %0d cycles, %0d soft credits held",
             trigger, last_hard, bf_drain, env.chan.slot_credits[eu_pkg::POOL_SOFT]);
  endtask

  // ---------------------------------------------------------------------------
  // Wait allowed to the clean read of the busy die
  // ---------------------------------------------------------------------------
  // Over the idle-die read of the same cycle, the busy-die read may wait for
  // the sensings and the three-plane transfer of the up-front read ahead on
  // its die, for one plane of the idle-die read and of the Retry 1 read of
  // every fill job on the one read stream, and for one other completion on
  // the host port. The rest is the spread of the record fetch and the
  // sensing, and one request and one descriptor a cycle.
  function int room_allowance();
    int sensings = 3 * SENSE_MAX;
    int ahead = 3 * eu_pkg::CW_BEATS;
    int stream = (1 + fill_count) * eu_pkg::CW_BEATS;
    int host = eu_pkg::HOST_BEATS;
    int spread = (env.dram.latency_max - env.dram.latency_min) + SENSE_SPREAD + 2 * 2;
    $display("figures: allowance %0d cycles = sensings %0d + read ahead %0d + read stream %0d + host %0d + spread %0d",
             sensings + ahead + stream + host + spread, sensings, ahead, stream, host, spread);
    return sensings + ahead + stream + host + spread;
  endfunction

  task body();
    eu_job  fill    [$];
    eu_job  jobs    [$];
    eu_job  waited  [$];
    eu_job  ahead;
    eu_job  busy_read;
    eu_job  idle_read;
    int     busy_die;
    int     idle_die = cfg.num_dies - 1;
    int     block   [int];
    int     page    [int];
    int     cw      [int];
    longint idle_latency;
    longint latency;
    longint bound;
    bit     behind;
    string  where;

    fill_count = cfg.pool_size[eu_pkg::POOL_SOFT] + cfg.num_ms;
    busy_die   = fill_count;

    env.regs.set_retry_count(1);
    env.regs.set_ms_limits(MS_ITERATIONS, 0);
    env.regs.set_break_even(BREAK_EVEN);
    env.chan.hard_sense_cycles = SENSE_CYCLES;
    env.chan.soft_sense_cycles = SENSE_CYCLES;
    env.chan.latency_min       = 0;
    env.chan.latency_max       = SENSE_SPREAD;

    // Records first, so that every up-front read leaves before any verdict.
    // The busy die's read is requested first and its sensings end only at the
    // trigger.
    for (int i = 0; i <= fill_count; i++) begin
      int die = (busy_die + i) % (fill_count + 1);
      int b;
      int p;
      int c;
      upfront_block(die, b, p, c);
      block[die] = b;
      page[die]  = p;
      cw[die]    = c;
    end
    $display("figures: %0d fill jobs and one on die %0d, bit-flipping model at most %0d iterations",
             fill_count, busy_die, max_bf_iterations);
    env.chan.die_hold[busy_die] = 1'b1;
    ahead = env.request(busy_die, block[busy_die], page[busy_die], cw[busy_die]);
    for (int die = 0; die < fill_count; die++)
      fill.push_back(env.request(die, block[die], page[die], cw[die]));
    jobs = fill;
    jobs.push_back(ahead);

    // Clean reads of the busy die and of an idle die, together
    wait_fill(fill);
    eu_check::check(ahead.reads.size() == 1 && !ahead.reads[0].delivered, $sformatf(
                    "%s first read at its die at cycle %0d (%0d reads)", ahead.name(), trigger,
                    ahead.reads.size()));
    env.chan.die_hold[busy_die] = 1'b0;
    idle_read = clean_read(idle_die);
    busy_read = clean_read(busy_die);
    waited = '{idle_read, busy_read};
    env.wait_all(waited, 200_000);

    // Latencies from request to last host beat
    expect_outcome(idle_read, eu_pkg::OUTCOME_CLEAN);
    expect_outcome(busy_read, eu_pkg::OUTCOME_CLEAN);
    idle_latency = idle_read.done_cycle - idle_read.accept_cycle;
    latency      = busy_read.done_cycle - busy_read.accept_cycle;
    bound        = idle_latency + room_allowance();
    behind = ahead.reads.size() > 0 && busy_read.reads.size() > 0
             && !(ahead.reads[0].all_delivered
                  && ahead.reads[0].planes_cycle < busy_read.reads[0].offer_cycle);
    $display("figures: idle die %0d clean read %0d cycles", idle_die, idle_latency);
    where = behind ? "at the die" : "not at the die";
    $display("figures: die %0d clean read %0d cycles, bound %0d, up-front read %s", busy_die,
             latency, bound, where);
    if (ahead.reads.size() > 0 && ahead.reads[0].all_delivered)
      $display("figures: die %0d up-front read planes %0d to %0d", busy_die,
               ahead.reads[0].last_cycle, ahead.reads[0].planes_cycle);
    eu_check::check(busy_read.done && latency <= bound, $sformatf(
                    "%s done %0d cycles after its request, bound %0d (idle die %0d)",
                    busy_read.name(), latency, bound, idle_latency));

    // Up-front jobs end clean at Retry 1 after both decoders fail the first read
    finish();
    foreach (jobs[i]) begin
      eu_job job = jobs[i];
      expect_path(job, eu_pkg::OUTCOME_CLEAN, eu_pkg::PATH_BYPASS, 1);
      eu_check::check(job.reads.size() == 2 && job.reads[0].sensings && !job.reads[1].sensings,
                      $sformatf("%s reads %0d, the first with sensings", job.name(),
                                job.reads.size()));
      if (job.reads.size() == 2) begin
        eu_read first = job.reads[0];
        string  fate = first.gave_up ? "gave up" : first.give_up_open ? "eu_ms or give-up" : "eu_ms";
        eu_check::check(first.bf_ran && !first.guard_ok && first.ms_ran && !first.ms_ok
                        && first.ms_iterations == MS_ITERATIONS, $sformatf(
                        "%s models fail the first read, min-sum after %0d iterations", job.name(),
                        first.ms_iterations));
        $display("figures: die %0d first read planes %0d to %0d, Retry 1 offered %0d, %s",
                 job.die, first.last_cycle, first.planes_cycle, job.reads[1].offer_cycle, fate);
      end
    end
  endtask
endclass
