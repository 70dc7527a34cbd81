// =============================================================================
// eu_test_guard.svh : guard events and late decode results
// =============================================================================

// -----------------------------------------------------------------------------
// Statistics counters and interrupt bits of one test
// -----------------------------------------------------------------------------
class eu_event_marks;
  eu_env env;
  int    start[eu_regs_agent::STAT_COUNT];

  function new(eu_env env);
    this.env = env;
  endfunction

  task mark();
    foreach (start[n]) env.regs.stat(n, start[n]);
  endtask

  task check_count(int index, string name, int expected);
    int value;
    env.regs.stat(index, value);
    eu_check::check(value - start[index] == expected, $sformatf(
                    "%s counted %0d, expected %0d", name, value - start[index], expected));
  endtask

  task clear_irq(bit [31:0] bits);
    bit [31:0] status;
    env.regs.write(eu_regs_agent::IRQ_STATUS, bits);
    env.regs.irq_status(status);
    eu_check::check((status & bits) == 0, $sformatf(
                    "IRQ_STATUS %h after writing ones to %h", status, bits));
  endtask

  task check_irq(int index, string name, bit expected);
    bit [31:0] status;
    env.regs.irq_status(status);
    eu_check::check(status[index] == expected, $sformatf(
                    "IRQ_STATUS %h, %s %0b expected", status, name, expected));
  endtask

  // The pin follows the enabled status bits
  task check_pin(string when);
    bit [31:0] status;
    bit [31:0] enable;
    env.regs.irq_status(status);
    env.regs.read(eu_regs_agent::IRQ_ENABLE, enable);
    env.cycles(2);
    eu_check::check(
        env.clock.irq === |(status & enable), $sformatf(
        "%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", when, env.clock.irq, status, enable));
  endtask
endclass

// -----------------------------------------------------------------------------
// Decoded and rebuilt guard failures, each with its own event
// -----------------------------------------------------------------------------
// Every member has passed a CRC check (its clean verdict or the guard) before
// it enters the accumulator, and the CRC with the K rule is affine, so the
// model never predicts a guard failure of a rebuilt codeword from these
// stripes. The test checks that the decoded guard failures of the members
// raise the miscorrection event only, and that rebuilds with and without K
// leave the rebuild guard event alone.
class eu_test_rebuild_guard extends eu_test_rebuild_base;
  localparam bit [31:0] GUARD_BITS =
      (32'd1 << eu_regs_agent::IRQ_MISCORRECTION) | (32'd1 << eu_regs_agent::IRQ_REBUILD_GUARD);

  eu_event_marks events;

  function new(eu_env env, string name = "rebuild_guard");
    super.new(name, env);
    watchdog = 600_000;
    events   = new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Model counts
  // ---------------------------------------------------------------------------
  // Decodes that reported success and failed the guard, members included
  function int decoded_guard_failures(eu_job job);
    int count = 0;
    foreach (job.reads[i]) begin
      eu_read read = job.reads[i];
      if (!read.delivered) continue;
      env.board.evaluate(read);
      if (read.bf_ran && read.decode_ok && !read.guard_ok) count++;
      if (read.ms_ran && read.ms_ok && !read.ms_guard_ok) count++;
    end
    foreach (job.members[i]) count += decoded_guard_failures(job.members[i]);
    return count;
  endfunction

  // A valid codeword as the error pattern, so the read has a zero syndrome and
  // both CRC fields off by K
  function eu_plan codeword_plan();
    eu_plan plan = new();
    plan.has_flips = 1'b1;
    eu_media::random_codeword(plan.flips);
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map end
  // ---------------------------------------------------------------------------
  task check_map_end();
    int        last = eu_regs_agent::STAT_BASE + 4 * (eu_regs_agent::STAT_COUNT - 1);
    bit [31:0] value;
    env.apb.read(last, value);
    eu_check::check(value == 0, $sformatf("STAT_REBUILD_GUARD reads %h after reset", value));
    env.apb.write(last, 32'hffff_ffff);
    env.apb.read(last, value);
    eu_check::check(value == 0, $sformatf("STAT_REBUILD_GUARD reads %h after a write", value));
    env.apb.read(last + 4, value, 1'b1);
    eu_check::check(value == 0, $sformatf("word after the counters reads %h", value));
    env.apb.write(last + 4, 32'hffff_ffff, 1'b1);
  endtask

  // A member whose first read fails the guard after a decoder success
  task check_member_miscorrected(eu_job parent, int die);
    eu_job member = env.board.member_on(parent, die);
    eu_check::check(member != null, $sformatf("the member on die %0d was read", die));
    if (member == null || member.reads.size() < 2) return;
    eu_check::check(
        member.reads[0].bf_ran && member.reads[0].decode_ok && !member.reads[0].guard_ok, $sformatf(
        "%s first read decodes and fails the guard in the model", member.name()));
    eu_check::check(member.reads.size() == 2, $sformatf(
                    "%s completed at Retry 1 (%0d reads)", member.name(), member.reads.size()));
  endtask

  task body();
    int           five                        [$];
    int           four                        [$];
    int           block = fresh_block();
    int           other_block = fresh_block();
    int           rebuilt = 0;
    int           rebuild_failures = 0;
    int           decoded_failures = 0;
    int           uncorrectable = 0;
    eu_prediction p;
    eu_job        odd_parent;
    eu_job        even_parent;
    eu_job        outside;
    eu_job        parents                     [$];

    setup();
    check_map_end();

    // Both guard events clear and enabled
    events.clear_irq(GUARD_BITS);
    env.regs.write(eu_regs_agent::IRQ_ENABLE, GUARD_BITS);
    events.check_pin("before the rebuilds");
    events.mark();

    // Stripes of five (K in both fields) and four (no K)
    five = '{2, 5, 9, 12, 17};
    four = '{3, 6, 10, 14};
    set_group(3, five, 17);
    set_group(1, four, 3);
    write_stripe(five, 17, block, 24, 1);
    write_stripe(four, 3, block, 25, 2);
    make_failing(5, block);
    make_failing(10, block);
    eu_check::check(soft_rung_fails(5, block, 24, 1), "die model: the soft rung of die 5 fails");
    eu_check::check(soft_rung_fails(10, block, 25, 2), "die model: the soft rung of die 10 fails");
    eu_check::check(stripe_rebuilds(3, 5, block, 24, 1), "stored stripe of five rebuilds die 5");
    eu_check::check(stripe_rebuilds(1, 10, block, 25, 2), "stored stripe of four rebuilds die 10");

    // One member of each fails the guard on its Hard read
    env.media.add_plan(9, block, 24, 1, codeword_plan());
    env.media.add_plan(9, block, 24, 1, clean_plan());
    env.media.add_plan(14, block, 25, 2, codeword_plan());
    env.media.add_plan(14, block, 25, 2, clean_plan());

    // A group without the failed die ends with no rebuilt codeword
    env.program_random(12, other_block, 26, 0, 1'b1);
    make_failing(12, other_block);

    odd_parent  = stripe_request(3, 5, block, 24, 1);
    even_parent = stripe_request(1, 10, block, 25, 2);
    outside     = stripe_request(1, 12, other_block, 26, 0);
    env.drain(800000);

    expect_rebuild(odd_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    expect_rebuild(even_parent, eu_pkg::OUTCOME_CORRECTED, 3);
    expect_rebuild(outside, eu_pkg::OUTCOME_UNCORRECTABLE, 0);
    check_member_miscorrected(odd_parent, 9);
    check_member_miscorrected(even_parent, 14);
    print_members(odd_parent);
    print_members(even_parent);

    // Expected counts from the model
    parents = '{odd_parent, even_parent, outside};
    foreach (parents[i]) begin
      p = env.board.predict(parents[i]);
      if (p.rebuilt) rebuilt++;
      if (p.rebuilt && p.outcome != eu_pkg::OUTCOME_CORRECTED) rebuild_failures++;
      if (p.complete && p.outcome == eu_pkg::OUTCOME_UNCORRECTABLE) uncorrectable++;
      decoded_failures += decoded_guard_failures(parents[i]);
    end
    $display(
        "figures: model %0d rebuilt codewords, %0d rebuild guard failures, %0d decoded guard failures",
        rebuilt, rebuild_failures, decoded_failures);
    eu_check::check(rebuilt == 2 && decoded_failures >= 2, $sformatf(
                    "model: 2 rebuilt codewords and at least 2 decoded guard failures (%0d, %0d)",
                    rebuilt,
                    decoded_failures
                    ));
    events.check_count(eu_regs_agent::STAT_MISCORRECTION, "STAT_MISCORRECTION", decoded_failures);
    events.check_count(eu_regs_agent::STAT_REBUILD_GUARD, "STAT_REBUILD_GUARD", rebuild_failures);
    events.check_count(eu_regs_agent::STAT_REBUILT, "STAT_REBUILT", rebuilt);
    events.check_count(eu_regs_agent::STAT_UNCORRECTABLE, "STAT_UNCORRECTABLE", uncorrectable);

    // Status bits, the pin and the clear
    events.check_irq(eu_regs_agent::IRQ_MISCORRECTION, "MISCORRECTION", decoded_failures > 0);
    events.check_irq(eu_regs_agent::IRQ_REBUILD_GUARD, "REBUILD_GUARD", rebuild_failures > 0);
    events.check_pin("after the rebuilds");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'd1 << eu_regs_agent::IRQ_REBUILD_GUARD);
    events.check_pin("REBUILD_GUARD enabled alone");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, GUARD_BITS);
    events.clear_irq(GUARD_BITS);
    events.check_pin("after the clear");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'd0);

    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// Rebuilds from a stripe whose parity is stale
// -----------------------------------------------------------------------------
// A data member written again after its stripe's parity is still a valid
// codeword, so the rebuilt codeword passes the guard with K applied as usual
// and the wrong data are released as corrected.
class eu_test_rebuild_stale_parity extends eu_test_rebuild_guard;
  function new(eu_env env);
    super.new(env, "rebuild_stale_parity");
  endfunction

  // The model's rebuild of a stale stripe against the stored pages
  function void check_prediction(eu_job parent, string stripe);
    eu_prediction p = env.board.predict(parent);
    eu_cw_t       sum;
    eu_host_t     rebuilt;
    eu_host_t     written;
    longint       k = env.media.key(parent.die, parent.block, parent.page, parent.cw);
    stripe_sum(parent.stripe_group, parent.die, parent.block, parent.page, parent.cw, sum);
    eu_ref_code::host_of(sum, rebuilt);
    eu_ref_code::host_of(env.media.stored[k].data, written);
    eu_check::check(p.complete && p.rebuilt && p.outcome == eu_pkg::OUTCOME_CORRECTED, $sformatf(
                    "model: the stale stripe of %s rebuilds and passes the guard", stripe));
    eu_check::check(eu_ref_crc::fields_ok(sum), $sformatf(
                    "stored pages of the stale stripe of %s pass both CRCs", stripe));
    eu_check::check(same_host(p.data, rebuilt) && !same_host(rebuilt, written), $sformatf(
                    "model: the stale stripe of %s gives the XOR of its pages, not the page written",
                    stripe));
  endfunction

  task body();
    int           five                        [$];
    int           four                        [$];
    int           block = fresh_block();
    int           rebuilt = 0;
    int           rebuild_failures = 0;
    int           decoded_failures = 0;
    int           uncorrectable = 0;
    eu_prediction p;
    eu_job        odd_parent;
    eu_job        even_parent;
    eu_job        parents                     [$];

    setup();
    events.clear_irq(GUARD_BITS);
    env.regs.write(eu_regs_agent::IRQ_ENABLE, GUARD_BITS);
    events.mark();

    // Stripes of five (K in both fields) and four (no K)
    five = '{2, 5, 9, 12, 17};
    four = '{3, 6, 10, 14};
    set_group(3, five, 17);
    set_group(1, four, 3);
    write_stripe(five, 17, block, 24, 1);
    write_stripe(four, 3, block, 25, 2);
    make_failing(5, block);
    make_failing(10, block);
    eu_check::check(soft_rung_fails(5, block, 24, 1), "die model: the soft rung of die 5 fails");
    eu_check::check(soft_rung_fails(10, block, 25, 2), "die model: the soft rung of die 10 fails");
    eu_check::check(stripe_rebuilds(3, 5, block, 24, 1), "stored stripe of five rebuilds die 5");
    eu_check::check(stripe_rebuilds(1, 10, block, 25, 2), "stored stripe of four rebuilds die 10");

    // One data member of each written again after the parity
    env.program_random(9, block, 24, 1, 1'b1);
    env.program_random(14, block, 25, 2, 1'b1);
    eu_check::check(!stripe_rebuilds(3, 5, block, 24, 1),
                    "stripe of five no longer rebuilds die 5");
    eu_check::check(!stripe_rebuilds(1, 10, block, 25, 2),
                    "stripe of four no longer rebuilds die 10");

    // The rewritten member of five is decoded, the one of four reads clean
    env.media.add_plan(9, block, 24, 1, corrected_plan(20));

    odd_parent               = stripe_request(3, 5, block, 24, 1);
    odd_parent.stale_stripe  = 1'b1;
    even_parent              = stripe_request(1, 10, block, 25, 2);
    even_parent.stale_stripe = 1'b1;
    env.drain(800000);

    expect_rebuild(odd_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    expect_rebuild(even_parent, eu_pkg::OUTCOME_CORRECTED, 3);
    begin
      eu_job decoded = env.board.member_on(odd_parent, 9);
      eu_job clean = env.board.member_on(even_parent, 14);
      eu_check::check(decoded != null && decoded.reads.size() == 1 && decoded.reads[0].bf_ran
                      && decoded.reads[0].guard_ok,
                      "rewritten member on die 9 released by bit-flipping");
      eu_check::check(clean != null && clean.reads.size() == 1
                      && clean.reads[0].verdict == eu_pkg::VERDICT_CLEAN,
                      "rewritten member on die 14 clean at its Hard read");
    end
    check_prediction(odd_parent, "five");
    check_prediction(even_parent, "four");
    print_members(odd_parent);
    print_members(even_parent);

    // Expected counts from the model
    parents = '{odd_parent, even_parent};
    foreach (parents[i]) begin
      p = env.board.predict(parents[i]);
      if (p.rebuilt) rebuilt++;
      if (p.rebuilt && p.outcome != eu_pkg::OUTCOME_CORRECTED) rebuild_failures++;
      if (p.complete && p.outcome == eu_pkg::OUTCOME_UNCORRECTABLE) uncorrectable++;
      decoded_failures += decoded_guard_failures(parents[i]);
    end
    $display(
        "figures: model %0d rebuilt codewords, %0d rebuild guard failures, %0d decoded guard failures",
        rebuilt, rebuild_failures, decoded_failures);
    check_counters(2, rebuilt, 0, 7);
    events.check_count(eu_regs_agent::STAT_REBUILD_GUARD, "STAT_REBUILD_GUARD", rebuild_failures);
    events.check_count(eu_regs_agent::STAT_MISCORRECTION, "STAT_MISCORRECTION", decoded_failures);
    events.check_count(eu_regs_agent::STAT_UNCORRECTABLE, "STAT_UNCORRECTABLE", uncorrectable);

    // Status bits and the pin
    events.check_irq(eu_regs_agent::IRQ_REBUILD_GUARD, "REBUILD_GUARD", rebuild_failures > 0);
    events.check_irq(eu_regs_agent::IRQ_MISCORRECTION, "MISCORRECTION", decoded_failures > 0);
    events.check_pin("after the stale rebuilds");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'd0);

    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A decoded result that reaches the gate after its job's deadline completion
// -----------------------------------------------------------------------------
// The host holds TREADY low until every result section holds an earlier
// decoded completion, so the late job's decode ends but its result waits for
// a section. The deadline completion then wins the gate, and the result that
// follows is dropped as a duplicate claim.
class eu_test_note_lost extends eu_test;
  localparam int DEADLINE_US = 8;

  // Release of the host after the deadline cycle, over one sweep pass and one
  // tick and well within the deadline slack of the scoreboard
  localparam int RELEASE_CYCLES = 900;

  // The late plane must be in long before the deadline, so its decode has
  // ended by then
  localparam int DECODE_CYCLES = 1000;

  localparam bit [31:0] LATE_BITS =
      (32'd1 << eu_regs_agent::IRQ_DUP_CLAIM) | (32'd1 << eu_regs_agent::IRQ_DEADLINE);

  eu_event_marks events;

  function new(eu_env env);
    super.new("note_lost", env);
    events = new(env);
  endfunction

  function eu_job decoded_read(int die, longint deadline = 0);
    eu_plan plans[$] = '{corrected_plan(20)};
    return scripted_read(die, plans, deadline);
  endfunction

  function int count_outcome(eu_job jobs[$], eu_pkg::outcome_e outcome);
    int count = 0;
    foreach (jobs[i]) if (jobs[i].done && jobs[i].outcome == outcome) count++;
    return count;
  endfunction

  task body();
    eu_job         held               [$];
    eu_job         after              [$];
    eu_job         late;
    eu_read        read;
    longint        start;
    longint        due;
    bit     [31:0] value;
    int            count;
    int            late_successes = 0;

    events.clear_irq(LATE_BITS);
    events.mark();

    // Every section taken by a decoded completion that the host does not take
    env.host.ready_flow.set(FLOW_STOP);
    for (int i = 0; i < cfg.num_sections; i++) held.push_back(decoded_read(1 + i));
    start = eu_check::now();
    do begin
      env.cycles(100);
      env.regs.read(eu_regs_agent::SECTIONS_FREE, value);
    end while (value[2:0] != 0 && eu_check::now() - start < 40000);
    eu_check::check(value[2:0] == 0, $sformatf(
                    "SECTIONS_FREE reads %0d with the host stopped", value[2:0]));

    // The late job decodes while no section is free
    late  = decoded_read(8, env.board.now_us() + DEADLINE_US);
    wait_first_plane(late);
    if (late.reads.size() == 0) return;
    read = late.reads[0];
    due  = env.board.deadline_cycle(late);
    env.board.evaluate(read);
    eu_check::check(
        read.verdict == eu_pkg::VERDICT_DECODE && read.bf_ran && read.guard_ok, $sformatf(
        "model: %s decodes in %0d iterations and passes the guard", late.name(), read.iterations));
    eu_check::check(read.last_cycle + DECODE_CYCLES < due, $sformatf(
                    "%s plane in at %0d, deadline cycle %0d", late.name(), read.last_cycle, due));
    if (read.bf_ran && read.guard_ok && read.last_cycle + DECODE_CYCLES < due) late_successes = 1;

    // Past the deadline, with the result still waiting for a section
    while (eu_check::now() < due + RELEASE_CYCLES) env.cycles(1);
    eu_check::check(!late.done, $sformatf("%s not completed while the host is stopped", late.name()
                    ));
    env.regs.stat(eu_regs_agent::STAT_DUP_CLAIM, count);
    eu_check::check(count == events.start[eu_regs_agent::STAT_DUP_CLAIM], $sformatf(
                    "STAT_DUP_CLAIM counted %0d before a section was free",
                    count - events.start[eu_regs_agent::STAT_DUP_CLAIM]
                    ));
    env.host.ready_flow.set(FLOW_FULL);
    env.wait_done(late, 20000);
    env.wait_all(held, 20000);
    expect_outcome(late, eu_pkg::OUTCOME_DEADLINE, 0);
    eu_check::check(late.path == eu_pkg::PATH_BF, $sformatf(
                    "%s deadline completion on path %s, expected the bit-flipping path",
                    late.name(),
                    late.path.name()
                    ));
    foreach (held[i]) expect_outcome(held[i], eu_pkg::OUTCOME_CORRECTED, 0);
    $display("figures: %s deadline completion at %0d, %0d cycles after the deadline cycle",
             late.name(), late.done_cycle, late.done_cycle - due);

    // The freed entries serve new jobs on the same die
    for (int i = 0; i < 4; i++) after.push_back(i % 2 == 0 ? decoded_read(8) : clean_read(8));
    env.drain();
    foreach (after[i]) begin
      eu_check::check(
          after[i].done && after[i].outcome inside
                      {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED},
          $sformatf("%s after the late result returned data", after[i].name()));
    end

    // Counts from the model's outcomes
    events.check_count(eu_regs_agent::STAT_DUP_CLAIM, "STAT_DUP_CLAIM", late_successes);
    events.check_count(eu_regs_agent::STAT_DEADLINE, "STAT_DEADLINE", 1);
    events.check_count(eu_regs_agent::STAT_CPL_STATUS, "STAT_CPL_STATUS", 1);
    events.check_count(eu_regs_agent::STAT_CPL_CORRECTED, "STAT_CPL_CORRECTED", count_outcome(
                       held, eu_pkg::OUTCOME_CORRECTED) + count_outcome(
                       after, eu_pkg::OUTCOME_CORRECTED));
    events.check_count(eu_regs_agent::STAT_CPL_CLEAN, "STAT_CPL_CLEAN", count_outcome(
                       after, eu_pkg::OUTCOME_CLEAN));
    events.check_count(eu_regs_agent::STAT_MISCORRECTION, "STAT_MISCORRECTION", 0);
    events.check_count(eu_regs_agent::STAT_DEC_FAIL, "STAT_DEC_FAIL", 0);

    // Status bits, the pin and the clear
    events.check_irq(eu_regs_agent::IRQ_DUP_CLAIM, "DUP_CLAIM", late_successes > 0);
    events.check_irq(eu_regs_agent::IRQ_DEADLINE, "DEADLINE", 1'b1);
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'd1 << eu_regs_agent::IRQ_DUP_CLAIM);
    events.check_pin("DUP_CLAIM enabled");
    events.clear_irq(32'd1 << eu_regs_agent::IRQ_DUP_CLAIM);
    events.check_pin("after clearing DUP_CLAIM");
    events.check_irq(eu_regs_agent::IRQ_DEADLINE, "DEADLINE", 1'b1);
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'd0);
    finish();
  endtask
endclass
