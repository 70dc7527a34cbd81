// =============================================================================
// eu_test_gate.svh : short ladder run for netlist simulation
// =============================================================================

// -----------------------------------------------------------------------------
// Register setup, then one job on each of bypass, bit-flipping and min-sum
// -----------------------------------------------------------------------------
// Kept to a few thousand cycles, because the same test runs on the gate-level
// netlist. The retry count is set to zero, so a failed Hard read goes straight
// to the Soft rung.
class eu_test_gate_ladder extends eu_test;
  eu_case_file cases;

  function new(eu_env env);
    super.new("gate_ladder", env);
    watchdog = 60_000;
  endfunction

  task expect_read(int addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.regs.read(addr, value);
    if (cases != null) cases.expect_read(expected);
    eu_check::check(value == expected, $sformatf("%s reads %h, expected %h", what, value, expected
                    ));
  endtask

  // ---------------------------------------------------------------------------
  // Case file of the gate-level replay (+CASE=<file>)
  // ---------------------------------------------------------------------------
  function void open_case_file();
    string path;
    if (!$value$plusargs("CASE=%s", path)) return;
    cases          = new(path, name, watchdog, cfg, env.board, env.dram);
    env.apb.cases  = cases;
    env.req.cases  = cases;
    env.chan.cases = cases;
  endfunction

  // Values of the idle check's reads, from the build
  function void idle_expectations();
    longint settle = eu_env::ENDED_DECODE_CYCLES + eu_env::ENTRY_FREE_CYCLES;
    cases.expect_at(eu_regs_agent::JOBS, 32'h0, 32'h01FF_01FF, 1'b1, settle);
    cases.expect_at(eu_regs_agent::FREE_SLOTS, {
                    8'd0, 8'(cfg.pool_size[2]), 8'(cfg.pool_size[1]), 8'(cfg.pool_size[0])},
                    32'h007F_7F7F);
    cases.expect_at(eu_regs_agent::DIE_CREDITS_OUT, 32'h0, 32'h0000_01FF);
    cases.expect_at(eu_regs_agent::SECTIONS_FREE, 32'(cfg.num_sections), 32'h0000_0007);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task registers();
    int        units   = cfg.small_build ? 1 : 2;
    int        table63 [eu_pkg::LLR_CODES] = '{-12, -6, -3, -1, 1, 3, 6, 12};
    bit [31:0] value;

    // Identity and build
    expect_read(eu_regs_agent::ID, 32'h4555_4C44, "ID");
    expect_read(eu_regs_agent::BUILD_UNITS, {
                8'(cfg.num_sections), 8'(units), 8'(units), 8'(cfg.num_bf)}, "BUILD_UNITS");
    expect_read(eu_regs_agent::BUILD_JOBS, {16'(cfg.num_dies), 16'(cfg.num_jobs)}, "BUILD_JOBS");
    expect_read(eu_regs_agent::BUILD_SLOTS, {
                8'd0, 8'(cfg.pool_size[2]), 8'(cfg.pool_size[1]), 8'(cfg.pool_size[0])},
                "BUILD_SLOTS");
    expect_read(eu_regs_agent::BUILD_RECORDS, cfg.small_build ? 32'd512 : 32'd2048,
                "BUILD_RECORDS");

    // Reset values of the register map
    expect_read(eu_regs_agent::RETRY_COUNT, 32'h0000_0008, "RETRY_COUNT");
    expect_read(eu_regs_agent::SOFT_DELTA, 32'h0000_0004, "SOFT_DELTA");
    expect_read(eu_regs_agent::ERASED_ZEROS, 32'h0000_0200, "ERASED_ZEROS");
    expect_read(eu_regs_agent::RETRY_TABLE, 32'hF0F4_F8FC, "RETRY_P0_LO");
    expect_read(eu_regs_agent::BF_LIMITS, 32'h0000_0428, "BF_LIMITS");
    expect_read(eu_regs_agent::MS_LIMITS, 32'h0000_0014, "MS_LIMITS");
    expect_read(eu_regs_agent::TICK_PRESCALE, 32'h0000_0190, "TICK_PRESCALE");
    expect_read(eu_regs_agent::DEADLINE_DEFAULT, 32'h0001_86A0, "DEADLINE_DEFAULT");
    expect_read(eu_regs_agent::HOST_LIMIT, 32'(cfg.host_limit), "HOST_LIMIT");
    expect_read(eu_regs_agent::DIE_CREDITS, 32'h0000_0002, "DIE_CREDITS");
    expect_read(eu_regs_agent::LLR_BASE, 32'h1C04_1C0C, "LLR_T0_LO");
    expect_read(eu_regs_agent::LLR_BASE + 4, 32'h1404_1C04, "LLR_T0_HI");

    // Setup of the run, read back
    env.regs.set_retry_count(0);
    expect_read(eu_regs_agent::RETRY_COUNT, 32'h0000_0000, "RETRY_COUNT after a write of 0");
    env.regs.set_ms_limits(20, 0);
    expect_read(eu_regs_agent::MS_LIMITS, 32'h0000_0014, "MS_LIMITS after a write");
    env.regs.set_llr_table(63, table63);
    expect_read(eu_regs_agent::LLR_BASE + 8 * 63, 32'h1F1D_1A14, "LLR_T63_LO after a write");
    expect_read(eu_regs_agent::LLR_BASE + 8 * 63 + 4, 32'h0C06_0301, "LLR_T63_HI after a write");

    // Byte strobes, and an unmapped address with PSLVERR
    env.apb.write(eu_regs_agent::IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0, 4'b0001);
    expect_read(eu_regs_agent::IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE after a write of byte 0");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'h0);
    expect_read(eu_regs_agent::IRQ_ENABLE, 32'h0, "IRQ_ENABLE after a write of 0");
    env.apb.write('h0050, 32'hFFFF_FFFF, 1'b1);
    env.apb.read('h0050, value, 1'b1);
    if (cases != null) cases.expect_read(32'h0);
    eu_check::check(value == 0, $sformatf("unmapped address reads %h", value));
  endtask

  function void print_reads(eu_job job);
    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      $display("figures: %s read %0d sensings %0b verdict %s, bf %0b in %0d, ms %0b in %0d",
               job.name(), i, read.sensings, read.verdict.name(), read.decode_ok, read.iterations,
               read.ms_ok, read.ms_iterations);
    end
  endfunction

  // Random errors that the bit-flipping model corrects
  function eu_plan bf_plan(int errors);
    eu_plan plan;
    eu_cw_t pattern;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    int     tries = 0;
    do begin
      plan = eu_media::flip_plan(errors);
      foreach (pattern[b]) pattern[b] = plan.flips[b];
      cfg.bf.decode(pattern, ok, iterations, corrected, decisions);
      tries++;
    end while (!ok && tries < 20);
    eu_check::check(ok, $sformatf("%0d errors that the model corrects found in %0d tries", errors,
                                  tries));
    return plan;
  endfunction

  // Failed decodes that the reference model predicted for these jobs
  function int model_failures(eu_job jobs[$]);
    int failures = 0;
    foreach (jobs[j]) begin
      foreach (jobs[j].reads[r]) begin
        if (jobs[j].reads[r].bf_ran && !jobs[j].reads[r].decode_ok) failures++;
        if (jobs[j].reads[r].ms_ran && !jobs[j].reads[r].ms_ok) failures++;
      end
    end
    return failures;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  task body();
    eu_job clean;
    eu_job flipped;
    eu_job sensed;
    int    count;

    open_case_file();
    registers();

    clean = clean_read(1);
    begin
      eu_plan plans[$] = '{bf_plan(24), clean_plan()};
      flipped = scripted_read(2, plans);
    end
    begin
      eu_plan plans[$] = '{heavy_plan(), soft_case(500, 250, 0)};
      sensed = scripted_read(3, plans);
    end
    if (cases != null) idle_expectations();
    finish(40_000);
    print_reads(clean);
    print_reads(flipped);
    print_reads(sensed);

    eu_check::check(clean.done && clean.path == eu_pkg::PATH_BYPASS, $sformatf(
                    "%s path %s, expected bypass", clean.name(), clean.path.name()));
    expect_outcome(clean, eu_pkg::OUTCOME_CLEAN, 0);
    eu_check::check(flipped.done && flipped.path == eu_pkg::PATH_BF, $sformatf(
                    "%s path %s, expected bit-flipping", flipped.name(), flipped.path.name()));
    expect_outcome(flipped, eu_pkg::OUTCOME_CORRECTED, 0);
    eu_check::check(sensed.done && sensed.path == eu_pkg::PATH_MS, $sformatf(
                    "%s path %s, expected min-sum", sensed.name(), sensed.path.name()));
    expect_outcome(sensed, eu_pkg::OUTCOME_CORRECTED, 0);
    eu_check::check(sensed.reads.size() == 2 && sensed.reads[1].sensings, $sformatf(
                    "%s read twice, the second with sensings (%0d reads)", sensed.name(),
                    sensed.reads.size()));

    // Counters against the jobs of this test
    env.regs.stat(eu_regs_agent::STAT_ACCEPTED, count);
    if (cases != null) cases.expect_read(32'd3);
    eu_check::check(count == 3, $sformatf("STAT_ACCEPTED %0d, expected 3", count));
    env.regs.stat(eu_regs_agent::STAT_CPL_CLEAN, count);
    if (cases != null) cases.expect_read(32'd1);
    eu_check::check(count == 1, $sformatf("STAT_CPL_CLEAN %0d, expected 1", count));
    env.regs.stat(eu_regs_agent::STAT_CPL_CORRECTED, count);
    if (cases != null) cases.expect_read(32'd2);
    eu_check::check(count == 2, $sformatf("STAT_CPL_CORRECTED %0d, expected 2", count));
    env.regs.stat(eu_regs_agent::STAT_DEC_FAIL, count);
    if (cases != null) cases.expect_read(32'(model_failures('{clean, flipped, sensed})));
    eu_check::check(count == model_failures('{clean, flipped, sensed}), $sformatf(
                    "STAT_DEC_FAIL %0d, expected %0d from the model", count,
                    model_failures('{clean, flipped, sensed})));
    if (cases != null) cases.write();
  endtask
endclass
