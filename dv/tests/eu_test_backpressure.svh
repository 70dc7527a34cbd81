// =============================================================================
// eu_test_backpressure.svh : host at 90 percent acceptance under clean load
// =============================================================================

class eu_test_backpressure extends eu_test;
  localparam int HOST_PCT = 90;
  localparam int DEADLINE_US = 60;

  function new(eu_env env);
    super.new("backpressure", env);
    watchdog = 400_000;
  endfunction

  // A bit-flipping decode depends on the error pattern only, so the pattern is
  // tried on the all-zero codeword
  function eu_plan decodable_plan();
    eu_plan plan;
    eu_cw_t zero;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    do begin
      plan = eu_media::flip_plan($urandom_range(60, 10));
      foreach (zero[b]) zero[b] = plan.flips[b];
      cfg.bf.decode(zero, ok, iterations, corrected, decisions);
    end while (!ok || iterations == 0);
    return plan;
  endfunction

  // Clean reads fill most of the input, decoded and status jobs are mixed in
  function eu_job next_job(int index, output eu_pkg::outcome_e outcome);
    int     die = index % cfg.num_dies;
    int     pick = $urandom_range(99);
    longint deadline = env.board.now_us() + DEADLINE_US;
    if (pick < 78) begin
      outcome = eu_pkg::OUTCOME_CLEAN;
      return clean_read(die, deadline);
    end
    if (pick < 92) begin
      eu_plan plans[$] = '{decodable_plan()};
      outcome = eu_pkg::OUTCOME_CORRECTED;
      return scripted_read(die, plans, deadline);
    end
    begin
      eu_plan plans[$] = '{heavy_plan()};
      outcome = eu_pkg::OUTCOME_UNCORRECTABLE;
      return scripted_read(die, plans, deadline);
    end
  endfunction

  task body();
    int               total = cfg.small_build ? 400 : 800;
    int               window = cfg.small_build ? 40 : 120;
    eu_job            jobs                                [$];
    eu_pkg::outcome_e expected                            [$];
    int               by_outcome                          [8];
    int               late                                [8];
    int               by_deadline                         [8];
    longint           worst_margin = 64'h7fff_ffff_ffff_ffff;
    longint           worst_other = 0;

    // Failing jobs end after one retry, so status completions come early
    env.regs.set_retry_count(1);
    env.host.ready_flow.set(FLOW_RANDOM, HOST_PCT);

    // Requests go in as completions leave, so deadlines count from a bounded queue. The
    // clean load lasts well past one deadline, so a starved completion misses its own.
    for (int i = 0; i < total; i++) begin
      eu_pkg::outcome_e outcome;
      while (env.live_jobs() + env.req.pending.size() >= window) env.cycles(1);
      jobs.push_back(next_job(i, outcome));
      expected.push_back(outcome);
    end
    env.wait_all(jobs, 400_000);
    env.host.ready_flow.set(FLOW_FULL);
    finish();

    // The scoreboard has judged every completion against the model, and a
    // deadline completion against its deadline cycle and the job's last read.
    // Only a heavy job may end by its deadline. The heavy jobs queue for eu_ms,
    // where each failing decode runs 20 iterations, and one that reaches it
    // late in its deadline is ended there, so no uncorrectable completion is
    // assured.
    foreach (by_outcome[o]) by_outcome[o] = 0;
    foreach (jobs[i]) begin
      longint due = env.board.deadline_cycle(jobs[i]);
      bit     heavy = expected[i] == eu_pkg::OUTCOME_UNCORRECTABLE;
      if (!jobs[i].done) continue;
      if (jobs[i].outcome == eu_pkg::OUTCOME_DEADLINE) begin
        by_deadline[expected[i]]++;
        if (!heavy) expect_outcome(jobs[i], expected[i]);
      end else begin
        expect_outcome(jobs[i], expected[i], heavy ? 1 : 0);
        by_outcome[jobs[i].outcome]++;
        if (jobs[i].done_cycle > due) late[jobs[i].outcome]++;
      end
      if (due - jobs[i].done_cycle < worst_margin)
        worst_margin = due - jobs[i].done_cycle;
      if (expected[i] != eu_pkg::OUTCOME_CLEAN && jobs[i].reads.size() > 0) begin
        longint wait_cycles = jobs[i].done_cycle - jobs[i].reads[$].last_cycle;
        if (wait_cycles > worst_other) worst_other = wait_cycles;
      end
    end

    $display(
        "figures: host ready %0d percent, %0d clean, %0d corrected, %0d uncorrectable, %0d deadline",
        HOST_PCT, by_outcome[eu_pkg::OUTCOME_CLEAN], by_outcome[eu_pkg::OUTCOME_CORRECTED],
        by_outcome[eu_pkg::OUTCOME_UNCORRECTABLE],
        by_deadline[eu_pkg::OUTCOME_CLEAN] + by_deadline[eu_pkg::OUTCOME_CORRECTED]
            + by_deadline[eu_pkg::OUTCOME_UNCORRECTABLE]);
    $display("figures: ended by deadline, %0d planned clean, %0d decodable, %0d heavy",
             by_deadline[eu_pkg::OUTCOME_CLEAN], by_deadline[eu_pkg::OUTCOME_CORRECTED],
             by_deadline[eu_pkg::OUTCOME_UNCORRECTABLE]);
    $display("figures: least deadline margin %0d cycles", worst_margin);
    $display("figures: decoded or status job done at most %0d cycles after its last plane",
             worst_other);
    eu_check::check(late.sum() == 0, $sformatf(
                    "%0d clean, %0d corrected, %0d uncorrectable completions after their deadline",
                    late[eu_pkg::OUTCOME_CLEAN], late[eu_pkg::OUTCOME_CORRECTED],
                    late[eu_pkg::OUTCOME_UNCORRECTABLE]));
    eu_check::check(
        by_deadline[eu_pkg::OUTCOME_CLEAN] + by_deadline[eu_pkg::OUTCOME_CORRECTED] == 0,
        $sformatf("%0d planned clean and %0d decodable jobs ended by their deadline",
                  by_deadline[eu_pkg::OUTCOME_CLEAN], by_deadline[eu_pkg::OUTCOME_CORRECTED]));
    eu_check::check(
        by_outcome[eu_pkg::OUTCOME_CLEAN] > 0 && by_outcome[eu_pkg::OUTCOME_CORRECTED] > 0
            && by_outcome[eu_pkg::OUTCOME_UNCORRECTABLE]
               + by_deadline[eu_pkg::OUTCOME_UNCORRECTABLE] > 0,
        "clean and decoded completions and heavy-job uncorrectable or deadline completions seen");
  endtask
endclass
