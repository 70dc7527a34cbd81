// =============================================================================
// eu_test_soft_room.svh : clean reads beside soft slots held for eu_ms
// =============================================================================

class eu_test_soft_room extends eu_test_soft_base;
  // Die model: a sensing takes SENSE_CYCLES, and the first beat of a read
  // follows its last sensing by up to SENSE_SPREAD cycles
  localparam int SENSE_CYCLES  = 20;
  localparam int SENSE_SPREAD  = 20;
  localparam int SENSE_MAX     = SENSE_CYCLES + SENSE_SPREAD;
  localparam int MS_ITERATIONS = 12;

  // eu_bf figures of the functional specification, section 6: the header of
  // a decode 17 + t cycles after its last beat, 12 + t after the header of the
  // decode before, 3 more at the limit, a buffer turned round in about 85
  // cycles, and t = 73 (i + 1) + 8 at a stall
  localparam int BF_FIRST      = 17;
  localparam int BF_NEXT       = 12;
  localparam int BF_LIMIT_TAIL = 3;
  localparam int BF_TURN       = 85;
  localparam int BF_STALL_STEP = 8;

  int     heavy_count;
  int     capacity;
  int     max_bf_iterations;
  longint trigger;

  function new(eu_env env, string name = "soft_room");
    super.new(name, env);
    watchdog = 400_000;
  endfunction

  // ---------------------------------------------------------------------------
  // Heavy jobs
  // ---------------------------------------------------------------------------
  // Bit-flipping depends on the error pattern only, so the model decodes the
  // pattern on the all-zero codeword to find its iterations
  function eu_plan bad_plan();
    eu_plan plan = eu_media::flip_plan($urandom_range(900, 700));
    eu_cw_t pattern;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    foreach (pattern[b]) pattern[b] = plan.flips[b];
    cfg.bf.decode(pattern, ok, iterations, corrected, decisions);
    eu_check::check(!ok, $sformatf("bit-flipping model fails a plan of 700 to 900 errors (%0d iterations)",
                                   iterations));
    if (iterations > max_bf_iterations) max_bf_iterations = iterations;
    return plan;
  endfunction

  // Soft-rung reads whose three planes are in
  function int soft_delivered(eu_job heavy[$]);
    int count = 0;
    foreach (heavy[i]) if (heavy[i].reads.size() > 1 && heavy[i].reads[1].all_delivered) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Point at which the soft slots hold planes that wait for eu_ms
  // ---------------------------------------------------------------------------
  // Every soft slot and every eu_ms has taken a Soft-rung read once
  // `capacity` of them are in, in any design that keeps a read with sensings
  // until it has room. Every hard decode and every Soft-rung decode of eu_bf
  // is over by `bf_drain` after the last hard plane, even with one instance
  // taking them in turn.
  task wait_full(eu_job heavy[$]);
    longint start = eu_check::now();
    longint last_hard;
    longint bf_drain;
    int     decodes = (2 * heavy_count + cfg.num_bf - 1) / cfg.num_bf;
    int     steps = eu_pkg::CW_BEATS * max_bf_iterations + BF_STALL_STEP + BF_LIMIT_TAIL;
    bit     hard_in;

    bf_drain = BF_FIRST + BF_TURN + decodes * (BF_NEXT + steps);
    do begin
      env.cycles(1);
      hard_in   = 1'b1;
      last_hard = 0;
      foreach (heavy[i]) begin
        if (heavy[i].reads.size() == 0 || !heavy[i].reads[0].all_delivered) hard_in = 1'b0;
        else if (heavy[i].reads[0].planes_cycle > last_hard)
          last_hard = heavy[i].reads[0].planes_cycle;
      end
    end while (!(hard_in && soft_delivered(heavy) >= capacity
                 && eu_check::now() >= last_hard + bf_drain)
               && eu_check::now() - start < 300_000);
    trigger = eu_check::now();
    eu_check::check(hard_in && soft_delivered(heavy) >= capacity, $sformatf(
                    "%0d of %0d Soft-rung reads in by cycle %0d, %0d soft slots and %0d eu_ms",
                    soft_delivered(heavy), heavy_count, trigger, cfg.pool_size[eu_pkg::POOL_SOFT],
                    cfg.num_ms));
    $display("figures: clean reads sent at cycle %0d, %0d Soft-rung reads in, last hard plane at %0d, eu_bf drain %0d cycles, %0d soft credits held",
             trigger, soft_delivered(heavy), last_hard, bf_drain,
             env.chan.slot_credits[eu_pkg::POOL_SOFT]);
  endtask

  // ---------------------------------------------------------------------------
  // Wait allowed to a clean read of a heavy die
  // ---------------------------------------------------------------------------
  // Over the idle-die read of the same cycle, a heavy-die read may wait for
  // the three sensings and the three-plane transfer of the read ahead on its
  // die, for one plane of every other clean read of the cycle and a
  // three-plane transfer for each eu_ms that frees a soft slot, all on the one
  // read stream, and for one other completion on the host port. The rest is
  // the spread of the record fetch and the sensing, and one request and one
  // descriptor a cycle.
  function int allowance(int others);
    int sensings = 3 * SENSE_MAX;
    int ahead = 3 * eu_pkg::CW_BEATS;
    int stream = others * eu_pkg::CW_BEATS + cfg.num_ms * 3 * eu_pkg::CW_BEATS;
    int host = eu_pkg::HOST_BEATS;
    int spread = (env.dram.latency_max - env.dram.latency_min) + SENSE_SPREAD + 2 * (others + 1);
    $display("figures: allowance %0d cycles = sensings %0d + read ahead %0d + read stream %0d + host %0d + spread %0d",
             sensings + ahead + stream + host + spread, sensings, ahead, stream, host, spread);
    return sensings + ahead + stream + host + spread;
  endfunction

  task body();
    eu_job  heavy  [$];
    eu_job  clean  [$];
    eu_job  waited [$];
    eu_job  idle_read;
    int     idle_die = cfg.num_dies - 1;
    longint idle_latency;
    longint bound;

    heavy_count = cfg.small_build ? 6 : 13;
    capacity    = cfg.pool_size[eu_pkg::POOL_SOFT] + cfg.num_ms;

    env.regs.set_retry_count(0);
    env.regs.set_ms_limits(MS_ITERATIONS, 0);
    env.chan.hard_sense_cycles = SENSE_CYCLES;
    env.chan.soft_sense_cycles = SENSE_CYCLES;
    env.chan.latency_min       = 0;
    env.chan.latency_max       = SENSE_SPREAD;

    // Heavy reads, one a die
    for (int i = 0; i < heavy_count; i++) begin
      eu_plan plans[$] = '{bad_plan(), bad_plan()};
      heavy.push_back(scripted_read(i, plans));
    end
    $display("figures: %0d heavy reads, bit-flipping model at most %0d iterations", heavy_count,
             max_bf_iterations);

    // Clean reads of every heavy die and of an idle die, together
    wait_full(heavy);
    idle_read = clean_read(idle_die);
    foreach (heavy[i]) clean.push_back(clean_read(heavy[i].die));
    waited = clean;
    waited.push_back(idle_read);
    env.wait_all(waited, 200_000);

    // Latencies from request to last host beat
    expect_outcome(idle_read, eu_pkg::OUTCOME_CLEAN);
    idle_latency = idle_read.done_cycle - idle_read.accept_cycle;
    bound = idle_latency + allowance(clean.size());
    $display("figures: idle die %0d clean read %0d cycles", idle_die, idle_latency);
    foreach (clean[i]) begin
      eu_job  job = clean[i];
      eu_job  owner = heavy[i];
      longint latency = job.done_cycle - job.accept_cycle;
      bit     behind = owner.reads.size() > 1 && owner.reads[1].offer_cycle <= job.accept_cycle
                       && !(owner.reads[1].all_delivered
                            && owner.reads[1].planes_cycle < job.accept_cycle);
      string  where = behind ? "at the die" : "not at the die";
      expect_outcome(job, eu_pkg::OUTCOME_CLEAN);
      $display("figures: die %0d clean read %0d cycles, bound %0d, Soft-rung read %s", job.die,
               latency, bound, where);
      eu_check::check(job.done && latency <= bound, $sformatf(
                      "%s done %0d cycles after its request, bound %0d (idle die %0d)", job.name(),
                      latency, bound, idle_latency));
    end

    // Heavy jobs end uncorrectable after min-sum at the Soft rung
    finish();
    foreach (heavy[i]) begin
      eu_job job = heavy[i];
      expect_path(job, eu_pkg::OUTCOME_UNCORRECTABLE, eu_pkg::PATH_MS, 0);
      eu_check::check(job.reads.size() == 2 && job.reads[1].soft_rung, $sformatf(
                      "%s reads %0d, the last on the Soft rung", job.name(), job.reads.size()));
      if (job.reads.size() == 2) begin
        eu_read sensed = job.reads[1];
        eu_check::check(sensed.ms_ran && !sensed.ms_ok && sensed.ms_iterations == MS_ITERATIONS,
                        $sformatf("%s min-sum model fails after %0d iterations", job.name(),
                                  sensed.ms_iterations));
        $display("figures: die %0d Soft-rung read offered %0d, planes %0d to %0d, done %0d",
                 job.die, sensed.offer_cycle, sensed.last_cycle, sensed.planes_cycle, job.done_cycle);
      end
    end
  endtask
endclass
