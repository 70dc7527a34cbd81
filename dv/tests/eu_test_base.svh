// =============================================================================
// eu_test_base.svh : common test flow and stimulus
// =============================================================================

virtual class eu_test;
  eu_env     env;
  eu_env_cfg cfg;
  string     name;
  longint    watchdog    = 100_000;
  int        next_block;

  function new(string name, eu_env env);
    this.name  = name;
    this.env   = env;
    this.cfg   = env.cfg;
    next_block = 16;
  endfunction

  pure virtual task body();

  task run();
    $display("test %s on the %s build", name, cfg.small_build ? "small" : "large");
    env.start();
    body();
    env.print_figures();
  endtask

  // ---------------------------------------------------------------------------
  // Addresses and pages
  // ---------------------------------------------------------------------------
  // A block never used before in this test, so its record starts from DRAM
  function int fresh_block();
    next_block += 4;
    return next_block;
  endfunction

  function eu_job clean_read(int die, longint deadline = 0);
    int block = fresh_block();
    int page = $urandom_range(255);
    int cw = $urandom_range(3);
    env.program_random(die, block, page, cw);
    return env.request(die, block, page, cw, deadline);
  endfunction

  // A programmed page whose reads follow `plans` (the last plan repeats)
  function eu_job scripted_read(int die, eu_plan plans[$], longint deadline = 0);
    int block = fresh_block();
    int page = $urandom_range(255);
    int cw = $urandom_range(3);
    env.program_random(die, block, page, cw);
    foreach (plans[i]) env.media.add_plan(die, block, page, cw, plans[i]);
    return env.request(die, block, page, cw, deadline);
  endfunction

  function eu_plan clean_plan();
    eu_plan plan = new();
    return plan;
  endfunction

  // Errors well past the decoder's reach
  function eu_plan heavy_plan();
    return eu_media::flip_plan(3000);
  endfunction

  // Random flips on columns `first_col` to `last_col` that the bit-flipping
  // model corrects under the limits now in force. eu_bf promises no correction
  // radius, so a pattern that the model fails is drawn again. Bit-flipping
  // depends on the error pattern only, so the model decodes it on the all-zero
  // codeword.
  function eu_plan corrected_plan(int count, int first_col = 0, int last_col = 144);
    eu_plan plan;
    eu_cw_t pattern;
    eu_cw_t decisions;
    bit     ok;
    int     iterations;
    int     corrected;
    for (int draw = 0; draw < 100; draw++) begin
      plan = eu_media::flip_plan(count, first_col, last_col);
      foreach (pattern[b]) pattern[b] = plan.flips[b];
      cfg.bf.decode(pattern, ok, iterations, corrected, decisions);
      if (ok) return plan;
    end
    eu_check::check(1'b0, $sformatf(
                    "no pattern of %0d errors on columns %0d to %0d in 100 that the model corrects",
                    count,
                    first_col,
                    last_col
                    ));
    return plan;
  endfunction

  function eu_plan zero_plan();
    eu_cw_t zeros;
    foreach (zeros[b]) zeros[b] = '0;
    return eu_media::data_plan(zeros);
  endfunction

  // A soft plan that bit-flipping cannot correct and min-sum corrects through
  // table `table_index`, and not through table `fails_with` when one is given.
  // Both decoders are symmetric in the data for a table that is odd in the
  // code (entry 7 - c equal to minus entry c), so such a pattern is tried on the
  // all-zero codeword.
  function eu_plan soft_case(int errors, int doubtful, int table_index, int fails_with = -1);
    eu_cw_t zero;
    foreach (zero[b]) zero[b] = '0;
    return soft_case_on(zero, errors, doubtful, table_index, fails_with);
  endfunction

  // The same, tried on the planes that a read of `written` returns
  function eu_plan soft_case_on(const ref eu_cw_t written, input int errors, input int doubtful,
                                input int table_index, input int fails_with = -1);
    eu_plan   plan;
    eu_cw_t   hard;
    eu_cw_t   high;
    eu_cw_t   low;
    eu_cw_t   decisions;
    eu_llrs_t llr;
    bit       ok;
    bit       wanted;
    int       iterations;
    int       corrected;
    int       tries = 0;
    do begin
      plan = eu_media::soft_plan(errors, doubtful);
      tries++;
      foreach (hard[b]) begin
        hard[b] = written[b] ^ plan.flips[b];
        high[b] = written[b] ^ plan.high_flips[b];
        low[b]  = written[b] ^ plan.low_flips[b];
      end
      cfg.bf.decode(hard, ok, iterations, corrected, decisions);
      wanted = !ok;
      env.board.soft_llrs(hard, high, low, table_index, llr);
      cfg.ms.decode(llr, ok, iterations, corrected, decisions);
      wanted &= ok && same_codeword(decisions, written);
      if (wanted && fails_with >= 0) begin
        env.board.soft_llrs(hard, high, low, fails_with, llr);
        cfg.ms.decode(llr, ok, iterations, corrected, decisions);
        wanted = !ok;
      end
    end while (!wanted && tries < 20);
    eu_check::check(wanted, $sformatf(
                    "soft plan of %0d errors for table %0d found in %0d tries", errors, table_index,
                    tries));
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on one job
  // ---------------------------------------------------------------------------
  function void expect_outcome(eu_job job, eu_pkg::outcome_e outcome, int retries = -1);
    eu_check::check(job.done && job.outcome == outcome, $sformatf(
                    "%s ended %s, expected %s",
                    job.name(),
                    job.done ? job.outcome.name() : "live",
                    outcome.name()
                    ));
    if (retries >= 0)
      eu_check::check(job.done && job.retries == retries, $sformatf(
                      "%s used %0d retries, expected %0d", job.name(), job.retries, retries));
  endfunction

  task wait_first_plane(eu_job job, longint limit = 20000);
    longint start = eu_check::now();
    while (!(job.reads.size() > 0 && job.reads[0].delivered) && eu_check::now() - start < limit)
      env.cycles(1);
    eu_check::check(job.reads.size() > 0 && job.reads[0].delivered, $sformatf(
                    "%s first plane delivered", job.name()));
  endtask

  task wait_until_issued(eu_job job, longint limit = 100000);
    longint start = eu_check::now();
    while (job.reads.size() == 0 && eu_check::now() - start < limit) env.cycles(1);
    eu_check::check(job.reads.size() > 0, $sformatf("%s descriptor issued", job.name()));
  endtask

  // ---------------------------------------------------------------------------
  // Block records through the register port
  // ---------------------------------------------------------------------------
  task fw_write_record(int die, int block, eu_pkg::eu_record_t record);
    env.regs.record_write(die, block, record);
    env.board.note_record(die, block, record);
  endtask

  task fw_read_record(int die, int block, output eu_pkg::eu_record_t record);
    env.regs.record_read(die, block, record);
  endtask

  task fw_reset_record(int die, int block);
    env.regs.record_reset(die, block);
    env.board.note_record(die, block, '0);
  endtask

  // The record as firmware reads it, checked against DRAM after a flush
  task record_of(int die, int block, output eu_pkg::eu_record_t record);
    eu_pkg::eu_record_t stored;
    bit                 error;
    env.regs.record_read(die, block, record);
    env.regs.flush(error);
    stored = env.dram.record(die, block);
    eu_check::check(stored == record, $sformatf(
                    "die %0d block %0d record %h in DRAM after a flush, firmware read %h",
                    die,
                    block,
                    stored,
                    record
                    ));
  endtask

  task record_error_seen();
    bit seen;
    env.regs.record_error(seen);
    eu_check::check(seen, "record error status raised");
  endtask

  task finish(longint limit = 400000);
    env.drain(limit);
    env.check_idle();
  endtask
endclass
