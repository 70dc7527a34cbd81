// =============================================================================
// eu_test_rebuild.svh : die-parity rebuild from stripe members
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers shared by the rebuild tests
// -----------------------------------------------------------------------------
virtual class eu_test_rebuild_base extends eu_test;
  // Retention shift of a failing die, spacing units. At this shift every
  // retry and soft offset of the table misreads the upper states.
  localparam real FAIL_SHIFT = 2.0;
  localparam int RETRIES = 2;
  localparam bit [15:0] K = 16'h4178;

  int counter_start[eu_stripe_table::STAT_REBUILD_START:eu_stripe_table::STAT_MEMBER];

  function new(string name, eu_env env);
    super.new(name, env);
    watchdog = 400_000;
  endfunction

  // ---------------------------------------------------------------------------
  // Stripes
  // ---------------------------------------------------------------------------
  task set_group(int group, int dies[$], int parity_die);
    bit [63:0] mask = eu_stripe_table::mask_of(dies);
    int        base = eu_stripe_table::STRIPE_BASE + eu_stripe_table::STRIPE_STRIDE * group;
    env.regs.write(base, mask[31:0]);
    env.regs.write(base + 4, mask[63:32]);
    env.regs.write(base + 8, 32'(parity_die));
    env.board.stripes.set(group, mask, parity_die);
  endtask

  // Dies first to first + count - 1, wrapped to the build
  function void die_list(int first, int count, ref int dies[$]);
    dies.delete();
    for (int i = 0; i < count; i++) dies.push_back((first + i) % cfg.num_dies);
  endfunction

  // One page of a stripe on every die of the group, read through the die model
  function void write_stripe(int dies[$], int parity_die, int block, int page, int cw);
    env.media.program_stripe(dies, parity_die, block, page, cw, env.ptype_of_page(page));
  endfunction

  function void make_failing(int die, int block);
    env.media.die_model.set_retention(die, block, FAIL_SHIFT);
  endfunction

  function eu_job stripe_request(int group, int die, int block, int page, int cw,
                                 longint deadline = 0);
    eu_job job = env.request(die, block, page, cw, deadline);
    job.stripe_en    = 1'b1;
    job.stripe_group = group;
    return job;
  endfunction

  // ---------------------------------------------------------------------------
  // Die-model check of the failing condition
  // ---------------------------------------------------------------------------
  // Every Hard and Retry offset and a soft read at each of them fail both
  // decoders on the model alone
  function bit soft_rung_fails(int die, int block, int page, int cw);
    eu_ref_die die_model = env.media.die_model;
    int        ptype = env.ptype_of_page(page);
    eu_cw_t    hard;
    eu_cw_t    high;
    eu_cw_t    low;
    eu_cw_t    decisions;
    eu_llrs_t  llr;
    bit        ok;
    int        iterations;
    int        corrected;
    for (int entry = 0; entry <= cfg.retry_count; entry++) begin
      int offset = cfg.read_offset(ptype, entry);
      die_model.read_soft(die, block, page, cw, ptype, offset, cfg.soft_delta, hard, high, low);
      cfg.bf.decode(hard, ok, iterations, corrected, decisions);
      if (ok && eu_ref_crc::fields_ok(decisions)) return 0;
      if (entry > 0) continue;
      env.board.soft_llrs(hard, high, low, cfg.llr_table(ptype, 0), llr);
      cfg.ms.decode(llr, ok, iterations, corrected, decisions);
      if (ok && eu_ref_crc::fields_ok(decisions)) return 0;
    end
    return 1;
  endfunction

  // XOR of the stored pages of the other members, with K in both CRC fields
  // for an even number of members
  function void stripe_sum(int group, int die, int block, int page, int cw, ref eu_cw_t sum);
    int others[$];
    foreach (sum[b]) sum[b] = '0;
    env.board.stripes.others(group, die, others);
    foreach (others[i]) begin
      longint k = env.media.key(others[i], block, page, cw);
      for (int b = 0; b <= eu_pkg::META_BEAT; b++) sum[b] ^= env.media.stored[k].data[b];
    end
    if (others.size() % 2 == 0) begin
      sum[eu_pkg::META_BEAT][eu_pkg::CRC_A_LSB+:16] ^= K;
      sum[eu_pkg::META_BEAT][eu_pkg::CRC_B_LSB+:16] ^= K;
    end
  endfunction

  // The stored pages of the other members give the parent's user data,
  // metadata and both CRC fields
  function bit stripe_rebuilds(int group, int die, int block, int page, int cw);
    eu_cw_t   sum;
    eu_host_t expected;
    eu_host_t rebuilt;
    stripe_sum(group, die, block, page, cw, sum);
    eu_ref_code::host_of(sum, rebuilt);
    eu_ref_code::host_of(env.media.stored[env.media.key(die, block, page, cw)].data, expected);
    return same_host(rebuilt, expected) && sum[eu_pkg::META_BEAT][255:224]
        == env.media.stored[env.media.key(die, block, page, cw)].data[eu_pkg::META_BEAT][255:224];
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The parent reached Rebuild because its own soft read failed in the model
  function void check_soft_failed(eu_job job);
    eu_read last;
    if (job.reads.size() == 0) begin
      eu_check::fail($sformatf("%s has no reads", job.name()));
      return;
    end
    last = job.reads[job.reads.size()-1];
    eu_check::check(last.soft_rung && last.predicted && !last.guard_ok && !last.ms_guard_ok,
                    $sformatf("%s soft rung failed in the model (%0d reads)", job.name(),
                              job.reads.size()));
  endfunction

  function void expect_rebuild(eu_job job, eu_pkg::outcome_e outcome, int members);
    eu_check::check(job.done && job.outcome == outcome && job.path == eu_pkg::PATH_REBUILD,
                    $sformatf("%s ended %s by %s, expected %s by rebuild", job.name(),
                              job.done ? job.outcome.name() : "live",
                              job.done ? job.path.name() : "-", outcome.name()));
    eu_check::check(job.done && job.retries == cfg.retry_count, $sformatf(
                    "%s retries %0d, expected %0d", job.name(), job.retries, cfg.retry_count));
    if (members >= 0)
      eu_check::check(job.members.size() == members, $sformatf(
                      "%s read %0d members, expected %0d", job.name(), job.members.size(),
                      members));
    check_soft_failed(job);
  endfunction

  function void print_members(eu_job job);
    foreach (job.members[i]) begin
      eu_job  member = job.members[i];
      eu_read first = member.reads[0];
      eu_read last = member.reads[member.reads.size()-1];
      $display("figures: %s, %0d reads, offered at %0d, last planes at %0d", member.name(),
               member.reads.size(), first.offer_cycle, last.planes_cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Statistics and status registers
  // ---------------------------------------------------------------------------
  task mark_counters();
    foreach (counter_start[n]) env.regs.stat(n, counter_start[n]);
  endtask

  task check_counter(int index, string name, int expected);
    int value;
    env.regs.stat(index, value);
    eu_check::check(value - counter_start[index] == expected, $sformatf(
                    "%s counted %0d, expected %0d", name, value - counter_start[index], expected));
  endtask

  // Counts since mark_counters for rebuilds that all took an accumulator. An
  // aborted rebuild may discard a requested member before its first read, so
  // `exact` is cleared where one can abort.
  task check_counters(int started, int rebuilt, int failed, int members, bit exact = 1);
    int value;
    check_counter(eu_stripe_table::STAT_REBUILD_START, "STAT_REBUILD_START", started);
    check_counter(eu_stripe_table::STAT_REBUILT, "STAT_REBUILT", rebuilt);
    check_counter(eu_stripe_table::STAT_REBUILD_FAIL, "STAT_REBUILD_FAIL", failed);
    if (exact) begin
      check_counter(eu_stripe_table::STAT_MEMBER, "STAT_MEMBER", members);
      return;
    end
    env.regs.stat(eu_stripe_table::STAT_MEMBER, value);
    value -= counter_start[eu_stripe_table::STAT_MEMBER];
    eu_check::check(value >= members && value <= members + eu_pkg::ACC_MEMBERS, $sformatf(
                    "STAT_MEMBER counted %0d with %0d members read", value, members));
  endtask

  task check_accumulators_free(string when);
    bit [31:0] value;
    env.regs.read(eu_stripe_table::REBUILD_STATE, value);
    eu_check::check(value[1:0] == 0, $sformatf(
                    "%s: REBUILD_STATE.ACC_BUSY reads %b", when, value[1:0]));
  endtask

  task setup();
    env.regs.set_retry_count(RETRIES);
    mark_counters();
  endtask

  task finish_rebuild(longint limit = 400000);
    finish(limit);
    check_accumulators_free("idle");
    $display("figures: %0d member jobs, %0d rebuilds corrected, %0d failed, %0d late member reads",
             env.board.member_jobs, env.board.rebuilds_corrected, env.board.rebuilds_failed,
             env.board.late_member_reads);
  endtask
endclass

// -----------------------------------------------------------------------------
// Odd stripe sizes, where K goes into both CRC fields
// -----------------------------------------------------------------------------
class eu_test_rebuild_odd extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_odd", env);
  endfunction

  task body();
    int    five[$];
    int    three[$];
    int    block = fresh_block();
    int    parity_block = fresh_block();
    eu_job data_parent;
    eu_job parity_parent;
    eu_job small_parent;

    setup();
    five  = '{2, 5, 9, 12, 17};
    three = '{20, 21, 22};
    set_group(3, five, 17);
    set_group(7, three, 20);

    // A data member and the parity member rebuilt from five, one from three.
    // The retention shift covers a whole block of a die, so the two parents of
    // group 3 use blocks of their own.
    write_stripe(five, 17, block, 10, 1);
    write_stripe(five, 17, parity_block, 11, 2);
    write_stripe(three, 20, block, 12, 0);
    make_failing(5, block);
    make_failing(17, parity_block);
    make_failing(22, block);
    eu_check::check(soft_rung_fails(5, block, 10, 1),
                    "die model: the soft rung of the failing die fails");
    eu_check::check(stripe_rebuilds(3, 5, block, 10, 1), "stored stripe of five rebuilds die 5");
    eu_check::check(stripe_rebuilds(3, 17, parity_block, 11, 2),
                    "stored stripe of five rebuilds die 17");
    eu_check::check(stripe_rebuilds(7, 22, block, 12, 0), "stored stripe of three rebuilds die 22");

    // One member decodes its first read, another succeeds at Retry 1
    env.media.add_plan(9, block, 10, 1, corrected_plan(20));
    begin
      eu_plan plans[$] = '{heavy_plan(), clean_plan()};
      foreach (plans[i]) env.media.add_plan(12, block, 10, 1, plans[i]);
    end

    data_parent   = stripe_request(3, 5, block, 10, 1);
    parity_parent = stripe_request(3, 17, parity_block, 11, 2);
    small_parent  = stripe_request(7, 22, block, 12, 0);
    env.drain(600000);

    expect_rebuild(data_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    expect_rebuild(parity_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    expect_rebuild(small_parent, eu_pkg::OUTCOME_CORRECTED, 2);
    print_members(data_parent);
    begin
      eu_job decoded = env.board.member_on(data_parent, 9);
      eu_job retried = env.board.member_on(data_parent, 12);
      eu_check::check(decoded != null && decoded.reads.size() == 1 && decoded.reads[0].bf_ran
                      && decoded.reads[0].guard_ok, "member on die 9 released by bit-flipping");
      eu_check::check(retried != null && retried.reads.size() == 2
                      && retried.reads[1].pool == int'(eu_pkg::POOL_REBUILD)
                      && retried.reads[1].verdict == eu_pkg::VERDICT_CLEAN,
                      "member on die 12 clean at Retry 1 from the rebuild pool");
    end
    check_counters(3, 3, 0, 10);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// Even stripe sizes, and stripes with no member to read
// -----------------------------------------------------------------------------
class eu_test_rebuild_even extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_even", env);
  endfunction

  task body();
    int    four[$];
    int    eight[$];
    int    alone[$];
    int    block = fresh_block();
    eu_job four_parent;
    eu_job eight_parent;
    eu_job outside;
    eu_job single;

    setup();
    four  = '{3, 6, 10, 14};
    die_list(24, 8, eight);
    alone = '{1};
    set_group(1, four, 3);
    set_group(2, eight, 31);
    set_group(4, alone, 1);

    write_stripe(four, 3, block, 30, 3);
    write_stripe(eight, 31, block, 31, 0);
    make_failing(10, block);
    make_failing(26, block);
    eu_check::check(soft_rung_fails(10, block, 30, 3),
                    "die model: the soft rung of the failing die fails");
    eu_check::check(stripe_rebuilds(1, 10, block, 30, 3), "stored stripe of four rebuilds die 10");
    eu_check::check(stripe_rebuilds(2, 26, block, 31, 0), "stored stripe of eight rebuilds die 26");

    four_parent  = stripe_request(1, 10, block, 30, 3);
    eight_parent = stripe_request(2, 26, block, 31, 0);
    env.drain(600000);
    expect_rebuild(four_parent, eu_pkg::OUTCOME_CORRECTED, 3);
    expect_rebuild(eight_parent, eu_pkg::OUTCOME_CORRECTED, 7);
    print_members(eight_parent);
    check_counters(2, 2, 0, 10);

    // A group without the failed die, and one with no other member
    env.program_random(12, block, 40, 1, 1'b1);
    env.program_random(1, block, 41, 1, 1'b1);
    make_failing(12, block);
    make_failing(1, block);
    outside = stripe_request(1, 12, block, 40, 1);
    single  = stripe_request(4, 1, block, 41, 1);
    env.drain(600000);
    expect_rebuild(outside, eu_pkg::OUTCOME_UNCORRECTABLE, 0);
    expect_rebuild(single, eu_pkg::OUTCOME_UNCORRECTABLE, 0);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A second member failing its own ladder
// -----------------------------------------------------------------------------
class eu_test_rebuild_second_fail extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_second_fail", env);
  endfunction

  task body();
    int    five[$];
    int    block = fresh_block();
    eu_job parent;
    eu_job failing;

    setup();
    five = '{1, 4, 7, 11, 13};
    set_group(5, five, 13);
    write_stripe(five, 13, block, 50, 2);
    make_failing(4, block);
    make_failing(7, block);
    eu_check::check(soft_rung_fails(7, block, 50, 2),
                    "die model: the soft rung of the failing member fails");

    parent = stripe_request(5, 4, block, 50, 2);
    env.drain(600000);
    expect_rebuild(parent, eu_pkg::OUTCOME_UNCORRECTABLE, -1);
    print_members(parent);
    failing = env.board.member_on(parent, 7);
    eu_check::check(failing != null, "the member on die 7 was read");
    if (failing != null) begin
      eu_read last = failing.reads[failing.reads.size()-1];
      eu_check::check(failing.reads.size() == cfg.retry_count + 2 && last.soft_rung, $sformatf(
                      "%s ran its ladder through the soft rung (%0d reads)", failing.name(),
                      failing.reads.size()));
      eu_check::check(last.sensings && last.pool == int'(eu_pkg::POOL_SOFT), $sformatf(
                      "%s soft read from the soft pool", failing.name()));
    end
    check_counters(1, 0, 1, parent.members.size());
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// Erased members, in odd and even stripes
// -----------------------------------------------------------------------------
class eu_test_rebuild_erased extends eu_test_rebuild_base;
  int erased_count;

  function new(string name, eu_env env, int erased_count);
    super.new(name, env);
    this.erased_count = erased_count;
  endfunction

  // A stripe with its lowest other members never written
  task erased_stripe(int group, int dies[$], int parity_die, int failed_die, int block, int page,
                     output eu_job parent);
    int others[$];
    set_group(group, dies, parity_die);
    write_stripe(dies, parity_die, block, page, 0);
    make_failing(failed_die, block);
    env.board.stripes.others(group, failed_die, others);
    for (int i = 0; i < erased_count; i++) env.media.erase(others[i], block, page, 0);
    parent = stripe_request(group, failed_die, block, page, 0);
  endtask

  task body();
    int    odd_dies[$];
    int    even_dies[$];
    int    block = fresh_block();
    eu_job odd_parent;
    eu_job even_parent;

    setup();
    die_list(8, 5, odd_dies);
    if (erased_count == 1) die_list(16, 4, even_dies);
    else die_list(16, 8, even_dies);
    erased_stripe(6, odd_dies, odd_dies[4], odd_dies[2], block, 60, odd_parent);
    erased_stripe(9, even_dies, even_dies[0], even_dies[even_dies.size()-1], block, 61,
                  even_parent);
    env.drain(600000);

    expect_rebuild(odd_parent, eu_pkg::OUTCOME_UNCORRECTABLE, -1);
    expect_rebuild(even_parent, eu_pkg::OUTCOME_UNCORRECTABLE, -1);
    foreach (odd_parent.members[i]) begin
      eu_job member = odd_parent.members[i];
      if (member.member_index < erased_count)
        eu_check::check(member.reads.size() == 1, $sformatf(
                        "%s erased after one read (%0d reads)", member.name(), member.reads.size()));
    end
    print_members(odd_parent);
    print_members(even_parent);
    check_counters(2, 0, 2, odd_parent.members.size() + even_parent.members.size(), 1'b0);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A parent deadline with members in flight, and the next rebuild on its
// accumulator
// -----------------------------------------------------------------------------
class eu_test_rebuild_deadline_reuse extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_deadline_reuse", env);
    watchdog = 500_000;
  endfunction

  task hold(int dies[$], bit value);
    foreach (dies[i]) env.chan.die_hold[dies[i]] = value;
  endtask

  // Accumulators go to rebuild requests in arrival order, and the time at
  // which eu_bf gives up on a Soft-rung hard plane depends on the data drawn
  // from the seed, so a parent requested later can reach eu_xor first. Each
  // parent is therefore requested once the one before has a member offered.
  task wait_accumulator(eu_job parent);
    longint start = eu_check::now();
    while (parent.members.size() == 0 && eu_check::now() - start < 100000) env.cycles(10);
    eu_check::check(parent.members.size() > 0, $sformatf("%s took an accumulator", parent.name()));
  endtask

  task body();
    int     first[$];
    int     held[$];
    int     blocker[$];
    int     blocker_held[$];
    int     block = fresh_block();
    longint released;
    eu_job  ended_parent;
    eu_job  next_parent;
    eu_job  blocking_parent;

    setup();
    first   = '{40 % cfg.num_dies, 2, 3, 4, 5};
    held    = '{4, 5};
    set_group(0, first, 5);
    write_stripe(first, 5, block, 70, 1);
    write_stripe(first, 5, block, 71, 1);
    make_failing(first[0], block);

    // On the large build a second rebuild keeps the other accumulator, its
    // members held at the channel
    if (!cfg.small_build) begin
      blocker      = '{50, 51, 52, 53, 54};
      blocker_held = '{51, 52, 53, 54};
      set_group(1, blocker, 54);
      write_stripe(blocker, 54, block, 72, 1);
      make_failing(50, block);
      hold(blocker_held, 1'b1);
      blocking_parent = stripe_request(1, 50, block, 72, 1);
      wait_accumulator(blocking_parent);
    end

    // Two members arrive, two wait at the channel past the deadline
    hold(held, 1'b1);
    ended_parent = stripe_request(0, first[0], block, 70, 1, env.board.now_us() + 120);
    wait_accumulator(ended_parent);
    next_parent = stripe_request(0, first[0], block, 71, 1);
    env.wait_done(ended_parent, 200000);
    expect_outcome(ended_parent, eu_pkg::OUTCOME_DEADLINE);
    eu_check::check(ended_parent.members.size() == 4, $sformatf(
                    "%s had %0d members requested at its deadline", ended_parent.name(),
                    ended_parent.members.size()));
    foreach (ended_parent.members[i]) begin
      eu_job member = ended_parent.members[i];
      bit    arrived = member.reads.size() > 0 && member.reads[0].all_delivered;
      eu_check::check(arrived == (member.member_index < 2), $sformatf(
                      "%s delivered %0b at the parent deadline", member.name(), arrived));
    end
    eu_check::check(!next_parent.done && next_parent.members.size() == 0, $sformatf(
                    "%s waits for an accumulator with no member read", next_parent.name()));

    env.cycles(2000);
    released = eu_check::now();
    hold(held, 1'b0);
    env.wait_done(next_parent, 300000);
    expect_rebuild(next_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    foreach (next_parent.members[i]) begin
      eu_job member = next_parent.members[i];
      eu_check::check(member.reads[0].offer_cycle > released, $sformatf(
                      "%s read at %0d, after the held members were released at %0d",
                      member.name(), member.reads[0].offer_cycle, released));
    end
    print_members(ended_parent);
    print_members(next_parent);

    if (blocking_parent != null) begin
      eu_check::check(!blocking_parent.done, $sformatf(
                      "%s held its accumulator through the reuse", blocking_parent.name()));
      hold(blocker_held, 1'b0);
      env.wait_done(blocking_parent, 200000);
      expect_rebuild(blocking_parent, eu_pkg::OUTCOME_CORRECTED, 4);
    end
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// Reset in the middle of a rebuild
// -----------------------------------------------------------------------------
class eu_test_rebuild_reset extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_reset", env);
  endfunction

  task body();
    int        dies[$];
    int        held[$];
    int        block = fresh_block();
    int        arrived;
    bit [31:0] value;
    longint    start;
    eu_job     parent;
    eu_job     after;

    setup();
    dies = '{6, 7, 8, 9, 10};
    held = '{9, 10};
    set_group(2, dies, 10);
    write_stripe(dies, 10, block, 80, 2);
    write_stripe(dies, 10, block, 81, 2);
    make_failing(6, block);
    foreach (held[i]) env.chan.die_hold[held[i]] = 1'b1;
    parent = stripe_request(2, 6, block, 80, 2);

    // Wait until the accumulator is taken and two members are in
    start = eu_check::now();
    do begin
      env.cycles(200);
      arrived = 0;
      foreach (parent.members[i]) begin
        eu_job member = parent.members[i];
        if (member.reads.size() > 0 && member.reads[0].all_delivered) arrived++;
      end
    end while (arrived < 2 && eu_check::now() - start < 200000);
    eu_check::check(arrived >= 2, $sformatf("%0d members of %s delivered before the reset",
                                            arrived, parent.name()));
    env.regs.read(eu_stripe_table::REBUILD_STATE, value);
    eu_check::check(value[1:0] != 0, $sformatf(
                    "REBUILD_STATE.ACC_BUSY reads %b mid-rebuild", value[1:0]));

    env.reset();
    foreach (held[i]) env.chan.die_hold[held[i]] = 1'b0;
    env.cycles(200);

    // Every pool, credit, entry and accumulator is back at its reset value
    env.regs.read(eu_regs_agent::FREE_SLOTS, value);
    eu_check::check(value[6:0] == cfg.pool_size[0] && value[14:8] == cfg.pool_size[1]
                    && value[22:16] == cfg.pool_size[2], $sformatf(
                    "after reset: FREE_SLOTS reads %0d, %0d, %0d", value[6:0], value[14:8],
                    value[22:16]));
    env.regs.read(eu_regs_agent::JOBS, value);
    eu_check::check(value[8:0] == 0 && value[24:16] == 0, $sformatf(
                    "after reset: JOBS reads %0d used, %0d recovering", value[8:0], value[24:16]));
    env.regs.read(eu_regs_agent::DIE_CREDITS_OUT, value);
    eu_check::check(value[8:0] == 0, $sformatf("after reset: DIE_CREDITS_OUT reads %0d",
                                               value[8:0]));
    env.regs.read(eu_regs_agent::SECTIONS_FREE, value);
    eu_check::check(value[2:0] == cfg.num_sections, $sformatf(
                    "after reset: SECTIONS_FREE reads %0d of %0d", value[2:0], cfg.num_sections));
    check_accumulators_free("after reset");
    env.regs.read(eu_stripe_table::STRIPE_BASE + eu_stripe_table::STRIPE_STRIDE * 2, value);
    eu_check::check(value == 0, $sformatf("after reset: STRIPE_G2_LO reads %h", value));

    // The same stripe rebuilds from scratch on the next page
    env.regs.set_retry_count(RETRIES);
    mark_counters();
    set_group(2, dies, 10);
    after = stripe_request(2, 6, block, 81, 2);
    env.drain(600000);
    expect_rebuild(after, eu_pkg::OUTCOME_CORRECTED, 4);
    check_counters(1, 1, 0, 4);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A member on a block at or over the break-even threshold
// -----------------------------------------------------------------------------
class eu_test_rebuild_member_sensings extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_member_sensings", env);
  endfunction

  task body();
    int                 five[$];
    int                 block = fresh_block();
    int                 sensed_die = 12;
    int                 best = 1;
    eu_pkg::eu_record_t record = '0;
    eu_job              parent;
    eu_job              member;

    setup();
    env.regs.set_break_even(3);
    five = '{2, 5, 9, 12, 17};
    set_group(3, five, 17);
    write_stripe(five, 17, block, 14, 1);
    make_failing(5, block);
    eu_check::check(soft_rung_fails(5, block, 14, 1),
                    "die model: the soft rung of the failing die fails");
    eu_check::check(stripe_rebuilds(3, 5, block, 14, 1), "stored stripe of five rebuilds die 5");

    // Only the member die's own record is over the threshold
    record.error_pages = eu_pkg::ERRCNT_W'(4);
    record.best_retry  = eu_pkg::RETRY_W'(best);
    fw_write_record(sensed_die, block, record);

    parent = stripe_request(3, 5, block, 14, 1);
    env.drain(600000);
    expect_rebuild(parent, eu_pkg::OUTCOME_CORRECTED, 4);
    print_members(parent);
    member = env.board.member_on(parent, sensed_die);
    eu_check::check(member != null, $sformatf("the member on die %0d was read", sensed_die));
    if (member != null && member.reads.size() > 0) begin
      eu_read first = member.reads[0];
      eu_check::check(first.sensings && first.pool == int'(eu_pkg::POOL_SOFT)
                      && first.offset == cfg.read_offset(member.ptype, best), $sformatf(
                      "%s first read sensings %0b pool %0d offset %0d, expected sensings from the soft pool at entry %0d",
                      member.name(), first.sensings, first.pool, first.offset, best));
    end
    foreach (parent.members[i]) begin
      eu_job other = parent.members[i];
      if (other.die == sensed_die || other.reads.size() == 0) continue;
      eu_check::check(!other.reads[0].sensings && other.reads[0].pool == int'(eu_pkg::POOL_REBUILD),
                      $sformatf("%s under the threshold reads hard from the rebuild pool",
                                other.name()));
    end
    check_counters(1, 1, 0, 4);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A member released by min-sum on its Soft rung
// -----------------------------------------------------------------------------
class eu_test_rebuild_member_ms extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_member_ms", env);
  endfunction

  task body();
    int     four[$];
    int     block = fresh_block();
    int     page = 16;
    int     cw = 2;
    int     soft_die = 10;
    eu_cw_t written;
    eu_plan decodable;
    eu_job  parent;
    eu_job  member;

    // Scripted pages, so the member's sensing planes follow its plan. The
    // parent fails every read, sensings included.
    setup();
    four = '{3, 6, 10, 14};
    set_group(1, four, 3);
    env.media.program_stripe(four, 3, block, page, cw, env.ptype_of_page(page), 1'b0);
    env.media.add_plan(6, block, page, cw, heavy_plan());
    eu_check::check(stripe_rebuilds(1, 6, block, page, cw), "stored stripe of four rebuilds die 6");

    // Every hard read of the member fails bit-flipping and its sensings decode
    copy_codeword(written, env.media.stored[env.media.key(soft_die, block, page, cw)].data);
    decodable = soft_case_on(written, 500, 200, cfg.llr_table(env.ptype_of_page(page), 0));
    for (int i = 0; i <= RETRIES; i++) env.media.add_plan(soft_die, block, page, cw, heavy_plan());
    env.media.add_plan(soft_die, block, page, cw, decodable);

    parent = stripe_request(1, 6, block, page, cw);
    env.drain(600000);
    expect_rebuild(parent, eu_pkg::OUTCOME_CORRECTED, 3);
    print_members(parent);
    member = env.board.member_on(parent, soft_die);
    eu_check::check(member != null, $sformatf("the member on die %0d was read", soft_die));
    if (member != null) begin
      eu_read last = member.reads[member.reads.size()-1];
      eu_check::check(member.reads.size() == RETRIES + 2 && last.soft_rung && last.sensings
                      && last.pool == int'(eu_pkg::POOL_SOFT), $sformatf(
                      "%s reached its Soft rung from the soft pool (%0d reads)", member.name(),
                      member.reads.size()));
      eu_check::check(last.ms_ran && last.ms_guard_ok && !last.guard_ok, $sformatf(
                      "%s released by min-sum in the model", member.name()));
    end
    check_counters(1, 1, 0, 3);
    finish_rebuild();
  endtask
endclass

// -----------------------------------------------------------------------------
// A stripe-group write while a rebuild of that group runs
// -----------------------------------------------------------------------------
// A rebuild samples its group when it takes an accumulator, so the write
// reaches only the rebuilds that start after it.
class eu_test_rebuild_group_write extends eu_test_rebuild_base;
  function new(eu_env env);
    super.new("rebuild_group_write", env);
    watchdog = 500_000;
  endfunction

  task write_group(int group, int dies[$], int parity_die);
    bit [63:0] mask = eu_stripe_table::mask_of(dies);
    int        base = eu_stripe_table::STRIPE_BASE + eu_stripe_table::STRIPE_STRIDE * group;
    bit [31:0] value;
    env.regs.write(base, mask[31:0]);
    env.regs.write(base + 4, mask[63:32]);
    env.regs.write(base + 8, 32'(parity_die));
    env.regs.read(base, value);
    eu_check::check(value == mask[31:0], $sformatf("STRIPE_G%0d_LO reads %h, written %h", group,
                                                   value, mask[31:0]));
  endtask

  task body();
    int     five[$];
    int     three[$];
    int     held[$];
    int     block = fresh_block();
    int     arrived;
    longint start;
    eu_job  first;
    eu_job  second;

    setup();
    five  = '{2, 5, 9, 12, 17};
    three = '{5, 20, 21};
    held  = '{12, 17};
    set_group(3, five, 17);
    write_stripe(five, 17, block, 20, 1);
    write_stripe(three, 21, block, 21, 1);
    make_failing(5, block);
    eu_check::check(stripe_rebuilds(3, 5, block, 20, 1), "stored stripe of five rebuilds die 5");

    // Two members in, two held at the channel, then the group changes
    foreach (held[i]) env.chan.die_hold[held[i]] = 1'b1;
    first = stripe_request(3, 5, block, 20, 1);
    start = eu_check::now();
    do begin
      env.cycles(200);
      arrived = 0;
      foreach (first.members[i]) begin
        eu_job member = first.members[i];
        if (member.reads.size() > 0 && member.reads[0].all_delivered) arrived++;
      end
    end while ((arrived < 2 || first.members.size() < 4) && eu_check::now() - start < 200000);
    eu_check::check(arrived == 2 && first.members.size() == 4, $sformatf(
                    "%s has %0d members requested, %0d delivered, before the group write",
                    first.name(), first.members.size(), arrived));
    write_group(3, three, 21);
    env.cycles(500);
    foreach (held[i]) env.chan.die_hold[held[i]] = 1'b0;
    env.wait_done(first, 300000);

    // The scoreboard keeps the sampled group until the rebuild has ended
    expect_rebuild(first, eu_pkg::OUTCOME_CORRECTED, 4);
    print_members(first);
    env.board.stripes.set(3, eu_stripe_table::mask_of(three), 21);

    // The next rebuild of the group reads the new members only, with K
    eu_check::check(stripe_rebuilds(3, 5, block, 21, 1), "stored stripe of three rebuilds die 5");
    second = stripe_request(3, 5, block, 21, 1);
    env.wait_done(second, 300000);
    expect_rebuild(second, eu_pkg::OUTCOME_CORRECTED, 2);
    foreach (second.members[i]) begin
      eu_check::check(second.members[i].die inside {20, 21}, $sformatf(
                      "%s is a member of the group as rewritten", second.members[i].name()));
    end
    check_counters(2, 2, 0, 6);
    finish_rebuild();
  endtask
endclass
