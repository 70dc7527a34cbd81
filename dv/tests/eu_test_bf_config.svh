// =============================================================================
// eu_test_bf_config.svh : decoder configuration sampled at decode start
// =============================================================================

// -----------------------------------------------------------------------------
// Register writes while an eu_bf decode runs
// -----------------------------------------------------------------------------
// The old values of each phase make the decode of a noisy hard plane fail at
// its limit, 73 x 40 = 2,920 steps after it starts, and its job then finds a
// clean Retry 1 read. A threshold of 7 flips no bit, because no column has
// weight above 4, and a bound of 8,191 is above every syndrome weight, so it
// keeps level 0. The new value of each phase would end the decode otherwise:
// corrected at the hard read, or failed before the limit.
class eu_test_bf_config_start extends eu_test;
  localparam int STEPS       = eu_pkg::CW_BEATS;
  localparam int LIMIT_STEPS = STEPS * eu_pkg::BF_MAX_ITER;
  localparam int STALL_STEPS = STEPS + eu_pkg::BF_STALL_DELAY;
  localparam int NO_FLIP     = 7;
  localparam int TOP_BOUND   = 8191;
  localparam int SHORT_ITER  = 20;
  localparam int ERRORS      = 16;

  // The write is issued WRITE_MARGIN cycles after the latest decode start that
  // the calibration read allows. Outside its decode steps, the Retry 1 offer
  // of every later job may come at most SPREAD cycles later than in the
  // calibration.
  localparam int WRITE_MARGIN = 150;
  localparam int SPREAD       = 64;

  typedef enum int {
    GROUP_THRESH,
    GROUP_BOUNDS,
    GROUP_STALL,
    GROUP_ITER
  } group_e;

  int       die = 6;
  longint   overhead;
  eu_ref_bf reset_values;

  function new(eu_env env);
    super.new("bf_config_start", env);
    reset_values = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Registers and models
  // ---------------------------------------------------------------------------
  task set_thresh_level(int level, int value);
    env.regs.set_bf_thresh(level, value, value, value);
  endtask

  task set_thresh_reset(int level);
    env.regs.set_bf_thresh(level, reset_values.thresh[level][0], reset_values.thresh[level][1],
                           reset_values.thresh[level][2]);
  endtask

  task set_bounds_reset();
    for (int b = 0; b < 3; b++) env.regs.set_bf_bound(b, reset_values.weight_bound[b]);
  endtask

  task write_new(group_e group);
    case (group)
      GROUP_THRESH: for (int level = 0; level < 4; level++) set_thresh_reset(level);
      GROUP_BOUNDS: for (int b = 0; b < 3; b++) env.regs.set_bf_bound(b, 0);
      GROUP_STALL:  env.regs.set_bf_limits(eu_pkg::BF_MAX_ITER, 1);
      GROUP_ITER:   env.regs.set_bf_limits(SHORT_ITER, 0);
      default:      eu_check::fail($sformatf("register group %0d", group));
    endcase
  endtask

  function eu_ref_bf model_now();
    eu_ref_bf model = new();
    model.set_cfg(cfg.bf.get_cfg());
    return model;
  endfunction

  function eu_ref_bf model_after(group_e group);
    eu_ref_bf model = model_now();
    case (group)
      GROUP_THRESH: model.thresh = reset_values.thresh;
      GROUP_BOUNDS: model.weight_bound = '{0, 0, 0};
      default:      ;
    endcase
    return model;
  endfunction

  // Bit-flipping depends on the error pattern only, so the model decodes the
  // pattern on the all-zero codeword
  static function bit corrects(eu_ref_bf model, eu_plan plan);
    eu_cw_t pattern;
    eu_cw_t zero;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    foreach (pattern[b]) begin
      pattern[b] = plan.flips[b];
      zero[b]    = '0;
    end
    model.decode(pattern, ok, iterations, corrected, decisions);
    return ok && same_codeword(decisions, zero);
  endfunction

  // A pattern that `fixes` corrects (any when null) and `misses` does not
  function eu_plan split_plan(eu_ref_bf fixes, eu_ref_bf misses, string what);
    eu_plan plan;
    bit     found = 1'b0;
    for (int draw = 0; draw < 100 && !found; draw++) begin
      plan  = eu_media::flip_plan(ERRORS);
      found = (fixes == null || corrects(fixes, plan)) && !corrects(misses, plan);
    end
    eu_check::check(found, $sformatf("%s: pattern of %0d errors that the old values fail%s", what,
                                     ERRORS, fixes == null ? "" : " and the new values correct"));
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Port timing of a hard read
  // ---------------------------------------------------------------------------
  // Cycles from the last beat of the hard plane to the offer of Retry 1, -1
  // when the job has no second read
  function longint retry_gap(eu_job job, string what);
    eu_check::check(job.reads.size() == 2, $sformatf(
                    "%s: %s has %0d reads, expected the hard read and Retry 1", what, job.name(),
                    job.reads.size()));
    if (job.reads.size() < 2) return -1;
    return job.reads[1].offer_cycle - job.reads[0].last_cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Calibration
  // ---------------------------------------------------------------------------
  // A decode starts after the last beat of its plane and runs a step a cycle,
  // so one that fails at its limit leaves the Retry 1 offer at least 2,920
  // cycles after that beat, and the rest of the gap bounds the cycles from
  // the beat to the decode start.
  task calibrate();
    eu_plan plans[$] = '{split_plan(null, model_now(), "calibration"), clean_plan()};
    eu_job  job = scripted_read(die, plans);
    longint gap;

    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 1);
    gap = retry_gap(job, "calibration");
    if (gap < 0) return;
    eu_check::check(gap >= LIMIT_STEPS, $sformatf(
                    "calibration: Retry 1 offered %0d cycles after the hard plane, a decode of 40 iterations takes %0d",
                    gap, LIMIT_STEPS));
    overhead = gap > LIMIT_STEPS ? gap - LIMIT_STEPS : 0;
    $display("figures: calibration Retry 1 offer %0d cycles after the hard plane, %0d outside the decode",
             gap, overhead);
  endtask

  // ---------------------------------------------------------------------------
  // New value of one group written during a decode
  // ---------------------------------------------------------------------------
  // The write must be complete `act_steps` after the last beat of the plane,
  // where a decoder that took the new value would still act on it.
  task long_decode(string what, group_e group, eu_plan noisy, longint act_steps = LIMIT_STEPS);
    eu_plan plans[$] = '{noisy, clean_plan()};
    eu_job  job = scripted_read(die, plans);
    eu_read hard;
    longint plane_end;
    longint write_from;
    longint write_to;
    longint gap;
    longint latest_start;

    wait_first_plane(job);
    if (job.reads.size() == 0) return;
    hard      = job.reads[0];
    plane_end = hard.last_cycle;

    // The scoreboard predicts the read on its delivery. It is evaluated here
    // again, before the mirror takes the new value, in case that changes.
    env.board.evaluate(hard);
    eu_check::check(hard.bf_ran && !hard.decode_ok && hard.iterations == eu_pkg::BF_MAX_ITER,
                    $sformatf(
                    "%s: hard read predicted to fail at the limit under the old values (ran %0b, ok %0b, %0d iterations)",
                    what, hard.bf_ran, hard.decode_ok, hard.iterations));

    while (eu_check::now() < plane_end + overhead + WRITE_MARGIN) env.cycles(1);
    write_from = eu_check::now();
    write_new(group);
    write_to = eu_check::now();

    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 1);
    gap = retry_gap(job, what);
    if (gap < 0) return;
    latest_start = job.reads[1].offer_cycle - LIMIT_STEPS;
    $display("figures: %s written %0d to %0d cycles after the hard plane, decode start by %0d, Retry 1 offer at %0d",
             what, write_from - plane_end, write_to - plane_end, latest_start - plane_end, gap);

    // The decode kept the old values
    eu_check::check(gap >= LIMIT_STEPS && gap <= overhead + LIMIT_STEPS + SPREAD, $sformatf(
                    "%s: Retry 1 offered %0d cycles after the hard plane, a decode of 40 iterations takes %0d and %0d more",
                    what, gap, LIMIT_STEPS, overhead));

    // The write landed within the decode
    eu_check::check(write_from >= latest_start, $sformatf(
                    "%s: write began at %0d, after the latest decode start at %0d", what,
                    write_from, latest_start));
    eu_check::check(write_to < plane_end + act_steps, $sformatf(
                    "%s: write completed at %0d, before cycle %0d of the decode at the earliest (%0d)",
                    what, write_to, act_steps, plane_end + act_steps));
    eu_check::check(job.reads[1].offer_cycle > write_to, $sformatf(
                    "%s: Retry 1 offered at %0d, after the write at %0d", what,
                    job.reads[1].offer_cycle, write_to));
  endtask

  // ---------------------------------------------------------------------------
  // Decodes that start after the write
  // ---------------------------------------------------------------------------
  // A hard plane that the old values fail, corrected under the new ones
  task corrected_after(string what, eu_ref_bf old_model);
    eu_plan plans[$] = '{split_plan(model_now(), old_model, what)};
    eu_job  job = scripted_read(die, plans);
    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CORRECTED, 0);
  endtask

  // A hard decode that fails after `steps`, well before the old limit, in
  // `iterations`
  task failed_after(string what, int steps, int iterations);
    eu_plan plans[$] = '{split_plan(null, model_now(), what), clean_plan()};
    eu_job  job = scripted_read(die, plans);
    eu_read hard;
    longint gap;

    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 1);
    gap = retry_gap(job, what);
    if (gap < 0) return;
    hard = job.reads[0];
    eu_check::check(hard.bf_ran && !hard.decode_ok && hard.iterations == iterations, $sformatf(
                    "%s: hard read after the write predicted to fail in %0d iterations (ran %0b, ok %0b, %0d iterations)",
                    what, iterations, hard.bf_ran, hard.decode_ok, hard.iterations));
    $display("figures: %s decode after the write, Retry 1 offer %0d cycles after the hard plane",
             what, gap);
    eu_check::check(gap >= steps && gap < LIMIT_STEPS, $sformatf(
                    "%s: Retry 1 offered %0d cycles after the hard plane of a decode after the write, expected %0d to %0d",
                    what, gap, steps, LIMIT_STEPS - 1));
    eu_check::check(gap <= overhead + steps + SPREAD, $sformatf(
                    "%s: Retry 1 offered %0d cycles after the hard plane, at most %0d outside the %0d steps",
                    what, gap, overhead + SPREAD, steps));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task body();
    eu_ref_bf old_model;
    eu_plan   plans    [$];
    eu_job    job;

    // No flips, no stall rule, 40 iterations
    env.regs.set_bf_limits(eu_pkg::BF_MAX_ITER, 0);
    for (int level = 0; level < 4; level++) set_thresh_level(level, NO_FLIP);
    calibrate();

    // Thresholds back to their reset values
    old_model = model_now();
    long_decode("thresholds", GROUP_THRESH, split_plan(model_after(GROUP_THRESH), old_model,
                                                       "thresholds"));
    corrected_after("thresholds", old_model);

    // Weight bounds from level 0 to level 3
    set_thresh_level(0, NO_FLIP);
    for (int b = 0; b < 3; b++) env.regs.set_bf_bound(b, TOP_BOUND);
    old_model = model_now();
    long_decode("weight bounds", GROUP_BOUNDS, split_plan(model_after(GROUP_BOUNDS), old_model,
                                                          "weight bounds"));
    corrected_after("weight bounds", old_model);

    // Stall rule turned on
    set_bounds_reset();
    for (int level = 1; level < 4; level++) set_thresh_level(level, NO_FLIP);
    long_decode("stall limit", GROUP_STALL, split_plan(null, model_now(), "stall limit"));
    failed_after("stall limit", STALL_STEPS, 1);

    // Iteration limit lowered
    env.regs.set_bf_limits(eu_pkg::BF_MAX_ITER, 0);
    long_decode("iteration limit", GROUP_ITER, split_plan(null, model_now(), "iteration limit"),
                SHORT_ITER * STEPS);
    failed_after("iteration limit", SHORT_ITER * STEPS, SHORT_ITER);

    // Reset values
    env.regs.set_bf_limits(reset_values.max_iter, reset_values.stall_limit);
    for (int level = 0; level < 4; level++) set_thresh_reset(level);
    plans = '{corrected_plan(ERRORS)};
    job   = scripted_read(die, plans);
    env.wait_done(job);
    expect_outcome(job, eu_pkg::OUTCOME_CORRECTED, 0);
    finish();
  endtask
endclass
