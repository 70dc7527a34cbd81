// =============================================================================
// eu_test_reset_every_rung.svh : reset with a job in every rung
// =============================================================================

class eu_test_reset_every_rung extends eu_test_rebuild_base;
  // Dies of the jobs held at reset
  localparam int HARD_DIE   = 1;
  localparam int RETRY_DIE  = 2;
  localparam int MS_DIE     = 3;
  localparam int SOFT_DIE   = 4;
  localparam int FETCH_DIE  = 5;
  localparam int PARENT_DIE = 6;
  localparam int HOST_DIE   = 11;
  localparam int PATROL_DIE = 12;
  localparam int RECORD_DIE = 13;
  localparam int GROUP      = 2;
  localparam int REC_STATE  = 'h070C;

  // Write stream of a min-sum decode that runs all 20 iterations
  localparam longint MS_CYCLES_20 = 11154;

  localparam longint NEVER = 64'd1_000_000_000;

  eu_job  hard_job;
  eu_job  retry_job;
  eu_job  ms_job;
  eu_job  soft_job;
  eu_job  fetch_job;
  eu_job  parent;
  eu_job  host_job;
  eu_job  before_reset[$];
  eu_job  after_reset [$];
  int     fetch_block;
  int     record_block;
  int     patrol_block;
  int     held_members[$];
  longint bf_free;
  longint ms_start;

  function new(eu_env env);
    super.new("reset_every_rung", env);
    watchdog = 1_500_000;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs held in their rungs
  // ---------------------------------------------------------------------------
  function eu_plan read_error_plan();
    return eu_media::fault_plan(FAULT_READ_ERROR, 5);
  endfunction

  // Hard read to decode, Retry 1 failed, then the soft read of `sensed`
  function eu_job soft_rung_read(int die, eu_plan sensed);
    eu_plan plans[$] = '{heavy_plan(), read_error_plan(), sensed};
    return scripted_read(die, plans);
  endfunction

  task start_rungs();
    eu_pkg::eu_record_t record = '0;
    int                 dies   [$];
    int                 block = fresh_block();
    int                 parent_page = 80;
    eu_plan             plans  [$];

    env.regs.set_retry_count(1);
    env.host.ready_flow.set(FLOW_STOP);

    // Rebuild parent whose soft read loses its hard plane, with the last two
    // members held at their dies
    die_list(PARENT_DIE, 5, dies);
    set_group(GROUP, dies, dies[4]);
    env.media.program_stripe(dies, dies[4], block, parent_page, 1, env.ptype_of_page(parent_page),
                             1'b0);
    plans = '{heavy_plan(), read_error_plan(), read_error_plan()};
    foreach (plans[i]) env.media.add_plan(PARENT_DIE, block, parent_page, 1, plans[i]);
    held_members = '{dies[3], dies[4]};
    foreach (held_members[i]) env.chan.die_hold[held_members[i]] = 1'b1;
    parent = stripe_request(GROUP, PARENT_DIE, block, parent_page, 1);

    // Min-sum decode of all 20 iterations, and a soft read held for later
    ms_job   = soft_rung_read(MS_DIE, heavy_plan());
    soft_job = soft_rung_read(SOFT_DIE, heavy_plan());
    fork
      hold_soft_read();
    join_none

    // Retry 1 read kept at its die
    plans = '{read_error_plan(), clean_plan()};
    plans[1].hold_until = NEVER;
    retry_job = scripted_read(RETRY_DIE, plans);

    // Hard read and a clean read released later
    env.chan.die_hold[HARD_DIE] = 1'b1;
    env.chan.die_hold[HOST_DIE] = 1'b1;
    begin
      eu_plan hard_plans[$] = '{heavy_plan()};
      hard_job = scripted_read(HARD_DIE, hard_plans);
    end
    host_job = clean_read(HOST_DIE);

    // Record fetch left without its R beat
    fetch_block = fresh_block();
    env.program_random(FETCH_DIE, fetch_block, 3, 0);
    env.dram.hold_record_read(FETCH_DIE, fetch_block, NEVER);
    fetch_job = env.request(FETCH_DIE, fetch_block, 3, 0);

    // Dirty record for the write-back
    record_block       = fresh_block();
    record.best_retry  = 4'd1;
    record.error_pages = 12'd3;
    fw_write_record(RECORD_DIE, record_block, record);

    // Patrol read held at its die
    patrol_block = fresh_block();
    for (int cw = 0; cw < 4; cw++) env.program_random(PATROL_DIE, patrol_block, 0, cw);
    env.chan.die_hold[PATROL_DIE] = 1'b1;
    env.regs.set_patrol_pages(1);
    env.regs.set_patrol_entry(0, PATROL_DIE, patrol_block);
    begin
      int patrol_dies[$] = '{PATROL_DIE};
      int patrol_blocks[$] = '{patrol_block};
      env.patrol.begin_pass(patrol_dies, patrol_blocks);
    end
    env.regs.patrol_start(1);

    before_reset = '{parent, ms_job, soft_job, retry_job, hard_job, host_job, fetch_job};
  endtask

  function int members_delivered();
    int count = 0;
    foreach (parent.members[i]) begin
      eu_job member = parent.members[i];
      if (member.reads.size() > 0 && member.reads[0].all_delivered) count++;
    end
    return count;
  endfunction

  function bit members_held();
    foreach (held_members[i]) begin
      eu_job member = env.board.member_on(parent, held_members[i]);
      if (member == null || member.reads.size() == 0) return 0;
    end
    return 1;
  endfunction

  function bit fetch_open();
    longint word = cfg.record_addr(FETCH_DIE, fetch_block) >> 4;
    foreach (env.dram.reads[id]) begin
      foreach (env.dram.reads[id][i]) if (env.dram.reads[id][i].addr >> 4 == word) return 1;
    end
    return 0;
  endfunction

  function bit write_back_open();
    longint word = cfg.record_addr(RECORD_DIE, record_block) >> 4;
    foreach (env.dram.writes[id]) begin
      foreach (env.dram.writes[id][i]) if (env.dram.writes[id][i].addr >> 4 == word) return 1;
    end
    return 0;
  endfunction

  function bit patrol_held();
    return env.patrol.in_flight.exists(PATROL_DIE) &&
        !env.patrol.in_flight[PATROL_DIE].all_delivered;
  endfunction

  function bit rungs_ready();
    return members_delivered() >= 2 && members_held() && ms_job.reads.size() == 3 &&
        ms_job.reads[2].all_delivered && soft_job.reads.size() == 3 &&
        retry_job.reads.size() == 2 && patrol_held() && fetch_open();
  endfunction

  // The die of `soft_job` is held once its Retry 1 read is in, which is
  // at least the channel latency ahead of the soft read's first beat
  task hold_soft_read();
    longint start = eu_check::now();
    while (!(soft_job.reads.size() >= 2 && soft_job.reads[1].all_delivered) &&
           eu_check::now() - start < 400000)
      env.cycles(1);
    env.chan.die_hold[SOFT_DIE] = 1'b1;
  endtask

  task wait_rungs(longint limit = 400000);
    longint start = eu_check::now();
    while (!rungs_ready() && eu_check::now() - start < limit) env.cycles(1);
    eu_check::check(rungs_ready(), $sformatf(
                    "jobs in place within %0d cycles (members in %0d, ms reads %0d, soft reads %0d, retry reads %0d, patrol %0b, fetch %0b)",
                    limit, members_delivered(), ms_job.reads.size(), soft_job.reads.size(),
                    retry_job.reads.size(), patrol_held(), fetch_open()));
  endtask

  // Cycle by which eu_bf has finished every decode of the jobs in flight,
  // counted as if one decoder took them in turn
  function longint bf_done_by();
    eu_read reads[$] = '{parent.reads[0], ms_job.reads[0], ms_job.reads[2], soft_job.reads[0]};
    longint done = 0;
    for (int i = 1; i < reads.size(); i++) begin
      for (int j = i; j > 0 && reads[j].last_cycle < reads[j-1].last_cycle; j--) begin
        eu_read swap = reads[j];
        reads[j]   = reads[j-1];
        reads[j-1] = swap;
      end
    end
    foreach (reads[i]) begin
      env.board.evaluate(reads[i]);
      if (reads[i].last_cycle > done) done = reads[i].last_cycle;
      if (reads[i].bf_ran) done += 100 + 73 * (reads[i].iterations + 2);
    end
    return done;
  endfunction

  // ---------------------------------------------------------------------------
  // Last steps before the reset
  // ---------------------------------------------------------------------------
  task line_up();
    longint    start;
    bit [31:0] value;
    eu_read    soft_read;

    // Every decode but the Hard one has left eu_bf
    bf_free  = bf_done_by();
    ms_start = bf_free + 200;
    while (eu_check::now() < bf_free) env.cycles(1);

    // The Hard decode runs its 40 iterations with the stall rule off
    env.regs.set_bf_limits(40, 0);

    // Flush whose write-back gets no B response
    env.dram.hold_record_write(RECORD_DIE, record_block, NEVER);
    env.regs.write(eu_regs_agent::REC_CMD, 32'(eu_regs_agent::REC_OP_FLUSH));
    start = eu_check::now();
    while (!write_back_open() && eu_check::now() - start < 20000) env.cycles(1);
    eu_check::check(write_back_open(), "record write-back issued by the flush");

    env.chan.die_hold[HARD_DIE] = 1'b0;
    env.chan.die_hold[HOST_DIE] = 1'b0;
    start = eu_check::now();
    while (!(hard_job.reads.size() > 0 && hard_job.reads[0].all_delivered &&
             host_job.reads.size() > 0 && host_job.reads[0].all_delivered) &&
           eu_check::now() - start < 20000)
      env.cycles(1);
    eu_check::check(hard_job.reads[0].all_delivered && host_job.reads[0].all_delivered,
                    "Hard and clean reads delivered after their dies were released");

    // Block state while every job is held
    env.regs.read(eu_stripe_table::REBUILD_STATE, value);
    eu_check::check(value[1:0] != 0, $sformatf("REBUILD_STATE.ACC_BUSY reads %b before the reset",
                                               value[1:0]));
    env.regs.read(eu_regs_agent::FREE_SLOTS, value);
    eu_check::check(value[22:16] == cfg.pool_size[2], $sformatf(
                    "FREE_SLOTS.REBUILD reads %0d, so eu_xor has both member planes",
                    value[22:16]));
    env.regs.read(REC_STATE, value);
    eu_check::check(value[4:0] >= 1, $sformatf("REC_STATE.MSHRS reads %0d before the reset",
                                               value[4:0]));
    env.regs.read(eu_regs_agent::JOBS, value);
    $display("figures: before the reset JOBS reads %0d used, %0d recovering", value[8:0],
             value[24:16]);
    eu_check::check(value[24:16] >= 4, $sformatf("JOBS.RECOVERING reads %0d", value[24:16]));

    // Stop the read stream inside the first sensing plane of the soft read
    env.chan.die_hold[SOFT_DIE] = 1'b0;
    soft_read = soft_job.reads[2];
    start = eu_check::now();
    while (!(env.chan.current == soft_read && env.chan.plane == 1 && env.chan.beat_index >= 8) &&
           eu_check::now() - start < 20000)
      env.cycles(1);
    env.chan.data_flow.set(FLOW_STOP);
    env.cycles(4);
    while (eu_check::now() < hard_job.reads[0].last_cycle + 200) env.cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // State at the reset cycle
  // ---------------------------------------------------------------------------
  function void check_rungs();
    longint now = eu_check::now();
    eu_read hard = hard_job.reads[0];
    eu_read ms_read = ms_job.reads[2];
    eu_read soft_read = soft_job.reads[2];
    eu_read retry_read = retry_job.reads[1];
    longint hard_age = now - hard.last_cycle;
    longint ms_age = now - ms_start;

    foreach (before_reset[i])
      eu_check::check(!before_reset[i].done, $sformatf(
                      "%s still live at the reset", before_reset[i].name()));

    env.board.evaluate(hard);
    eu_check::check(hard.bf_ran && hard.iterations == 40 && hard_age >= 160 &&
                    hard_age < 73 * hard.iterations, $sformatf(
                    "Hard decode in eu_bf: plane in %0d cycles ago, %0d iterations",
                    hard_age, hard.iterations));

    eu_check::check(retry_read.index == 1 && !retry_read.delivered && retry_read.offset ==
                    cfg.read_offset(retry_job.ptype, 1), $sformatf(
                    "Retry 1 read at offset %0d outstanding at the channel", retry_read.offset));

    eu_check::check(env.chan.current == soft_read && soft_read.sensings && soft_read.delivered &&
                    !soft_read.all_delivered && env.chan.plane == 1, $sformatf(
                    "soft read stopped in plane %0d beat %0d", env.chan.plane,
                    env.chan.beat_index));

    eu_check::check(ms_read.ms_ran && !ms_read.ms_ok && ms_read.ms_iterations == 20 &&
                    ms_age > 0 && now - ms_read.planes_cycle < MS_CYCLES_20, $sformatf(
                    "eu_ms decode mid-iteration: started by cycle %0d, planes in at %0d, now %0d",
                    ms_start, ms_read.planes_cycle, now));

    eu_check::check(members_delivered() == 2 && members_held() && env.board.reached_rebuild(parent),
                    $sformatf("rebuild of %s with 2 members in and %0d held", parent.name(),
                              held_members.size()));

    eu_check::check(patrol_held(), "patrol sensing outstanding");
    eu_check::check(write_back_open(), "record write-back waiting for its B response");
    eu_check::check(fetch_open(), "record fetch waiting for its R beat");
    eu_check::check(env.host.vif.tvalid === 1'b1 && env.host.vif.tready !== 1'b1 &&
                    int'(env.host.vif.tid) == host_job.tag, $sformatf(
                    "completion of %s held by the host", host_job.name()));

    $display("figures: reset at cycle %0d, Hard decode %0d cycles in, min-sum %0d cycles in", now,
             hard_age, ms_age);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic after the reset
  // ---------------------------------------------------------------------------
  task upfront_read(int die);
    eu_pkg::eu_record_t record = '0;
    int                 block = fresh_block();
    int                 page = $urandom_range(255);
    eu_plan             plan;
    record.error_pages = eu_pkg::ERRCNT_W'(cfg.break_even + $urandom_range(3));
    record.best_retry  = eu_pkg::RETRY_W'($urandom_range(cfg.retry_count));
    record.llr_field   = eu_pkg::LLR_FIELD_W'($urandom_range(1));
    fw_write_record(die, block, record);
    env.program_random(die, block, page, 0);
    case ($urandom_range(2))
      0: plan = clean_plan();
      1: plan = eu_media::flip_plan($urandom_range(80, 1));
      default: plan = eu_media::soft_plan($urandom_range(600, 200), 150);
    endcase
    env.media.add_plan(die, block, page, 0, plan);
    after_reset.push_back(env.request(die, block, page, 0));
  endtask

  task random_read();
    int     die = $urandom_range(cfg.num_dies - 1);
    int     pick = $urandom_range(99);
    eu_plan plans[$];
    if (pick < 25) begin
      after_reset.push_back(clean_read(die));
      return;
    end
    if (pick < 35) begin
      upfront_read(die);
      return;
    end
    if (pick < 40) begin
      after_reset.push_back(env.request(die, fresh_block(), $urandom_range(255),
                                        $urandom_range(3)));
      return;
    end
    if (pick < 55) begin
      plans = '{eu_media::flip_plan($urandom_range(120, 1)), clean_plan()};
    end else if (pick < 70) begin
      repeat ($urandom_range(cfg.retry_count, 1)) plans.push_back(heavy_plan());
      plans.push_back($urandom_range(1) ? clean_plan() : eu_media::flip_plan(20));
    end else if (pick < 85) begin
      repeat (cfg.retry_count + 1) plans.push_back(eu_media::flip_plan($urandom_range(1500, 300)));
      plans.push_back(eu_media::soft_plan($urandom_range(600, 200), 150));
    end else begin
      eu_fault_e faults[3] = '{FAULT_READ_ERROR, FAULT_SHORT, FAULT_LONG};
      plans = '{
          eu_media::fault_plan(faults[$urandom_range(2)], $urandom_range(72, 1),
                               $urandom_range(9, 1)),
          clean_plan()
      };
    end
    after_reset.push_back(scripted_read(die, plans));
  endtask

  // Parent with every read of its ladder failed; its members are clean
  function eu_job rebuild_read(int group, int first_die, int count);
    int     dies [$];
    int     block = fresh_block();
    int     page = $urandom_range(255);
    eu_plan plans[$];
    eu_job  job;
    die_list(first_die, count, dies);
    env.media.program_stripe(dies, dies[0], block, page, 0, env.ptype_of_page(page), 1'b0);
    plans.push_back(heavy_plan());
    repeat (cfg.retry_count) plans.push_back(read_error_plan());
    plans.push_back($urandom_range(1) ? read_error_plan() : heavy_plan());
    foreach (plans[i]) env.media.add_plan(dies[1], block, page, 0, plans[i]);
    job = stripe_request(group, dies[1], block, page, 0);
    after_reset.push_back(job);
    return job;
  endfunction

  task traffic(int count);
    int     dies[$];
    int     patrol_dies[$];
    int     patrol_blocks[$];
    eu_job  rebuilds[$];

    env.regs.set_retry_count(2);
    env.regs.set_break_even(6);
    die_list(14, 5, dies);
    set_group(3, dies, dies[0]);
    die_list(20, 4, dies);
    set_group(4, dies, dies[0]);

    // Patrol pass over two blocks, one page of one with errors
    patrol_dies = '{26, 27};
    foreach (patrol_dies[i]) begin
      int block = fresh_block();
      patrol_blocks.push_back(block);
      for (int cw = 0; cw < 4; cw++) env.program_random(patrol_dies[i], block, 0, cw);
      env.regs.set_patrol_entry(i, patrol_dies[i], block);
    end
    for (int cw = 0; cw < 4; cw++)
      env.media.add_plan(27, patrol_blocks[1], 0, cw, eu_media::flip_plan(30));
    env.regs.set_patrol_pages(1);
    env.patrol.begin_pass(patrol_dies, patrol_blocks);
    env.regs.patrol_start(2);

    rebuilds.push_back(rebuild_read(3, 14, 5));
    for (int i = 0; i < count; i++) begin
      random_read();
      if (i == count / 2) rebuilds.push_back(rebuild_read(4, 20, 4));
      if ($urandom_range(99) < 30) env.cycles($urandom_range(200));
      while (env.req.pending.size() > 12) env.cycles(1);
      if (i % 12 == 0) begin
        env.chan.data_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
        env.host.ready_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
        env.chan.desc_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
        env.dram.r_flow.set(eu_flow_e'($urandom_range(3)), $urandom_range(90, 40));
      end
    end
    env.chan.data_flow.set(FLOW_FULL);
    env.host.ready_flow.set(FLOW_FULL);
    env.chan.desc_flow.set(FLOW_FULL);
    env.dram.r_flow.set(FLOW_FULL);
    env.drain(3000000);
    foreach (rebuilds[i]) expect_rebuild(rebuilds[i], eu_pkg::OUTCOME_CORRECTED, -1);
  endtask

  task check_patrol();
    bit busy = 1;
    int next;
    int passes;
    longint start = eu_check::now();
    while (busy && eu_check::now() - start < 400000) begin
      env.cycles(200);
      env.regs.patrol_status(busy, next, passes);
    end
    eu_check::check(!busy && env.patrol.pass_done(), "patrol pass after the reset ended");
    eu_check::check(passes == 1, $sformatf("PATROL_STATUS.PASSES reads %0d, one pass since reset",
                                           passes));
    foreach (env.patrol.entries[i]) begin
      eu_patrol_entry     entry = env.patrol.entries[i];
      eu_pkg::eu_record_t expected = env.patrol.expected_record(entry);
      eu_pkg::eu_record_t seen;
      record_of(entry.die, entry.block, seen);
      eu_check::check(seen == expected, $sformatf("%s record %h, expected %h", entry.name(), seen,
                                                  expected));
    end
    env.patrol.end_pass();
  endtask

  // Lookups of 16 new blocks with their R beats held, so that each free MSHR
  // opens one fetch on an ID of its own. Returns the IDs with a fetch open.
  task fetch_probe(ref eu_job probes[$], output int open);
    longint start;
    longint until_cycle = eu_check::now() + 6000;
    for (int i = 0; i < 16; i++) begin
      int die = (2 * i) % cfg.num_dies;
      int block = fresh_block();
      env.program_random(die, block, 0, 0);
      env.dram.hold_record_read(die, block, until_cycle);
      probes.push_back(env.request(die, block, 0, 0));
    end
    start = eu_check::now();
    do begin
      env.cycles(1);
      open = 0;
      foreach (env.dram.reads[id]) if (env.dram.reads[id].size() > 0) open++;
    end while (open < 16 && eu_check::now() - start < 4000);
    env.wait_all(probes, 40000);
  endtask

  // REC_STATE.BUSY is left out after the reset, while the cache may still be
  // clearing its sets, and checked once the traffic has drained
  task check_restored(string when, bit idle);
    bit [31:0] value;
    env.regs.read(REC_STATE, value);
    eu_check::check(value[4:0] == 0 && !value[9] && !(idle && value[8]), $sformatf(
                    "%s: REC_STATE reads %h, no miss or flush open", when, value));
    check_accumulators_free(when);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task body();
    longint completions;
    int     count = cfg.small_build ? 40 : 60;
    int     open;
    eu_job  probes[$];

    fetch_probe(probes, open);
    eu_check::check(open == 16, $sformatf("%0d record fetches open at once after power-up", open));

    start_rungs();
    wait_rungs();
    line_up();
    check_rungs();
    env.reset();
    completions = env.host.completions;

    // Port models back to normal
    foreach (env.chan.die_hold[d]) env.chan.die_hold[d] = 1'b0;
    env.chan.data_flow.set(FLOW_FULL);
    env.host.ready_flow.set(FLOW_FULL);
    env.dram.read_hold.delete();
    env.dram.write_hold.delete();

    env.cycles(300);
    check_restored("after the reset", 1'b0);
    eu_check::check(env.chan.slot_credits[0] == cfg.pool_size[0] &&
                    env.chan.slot_credits[1] == cfg.pool_size[1] &&
                    env.chan.slot_credits[2] == cfg.pool_size[2], $sformatf(
                    "after the reset: slot credits %0d, %0d, %0d granted again",
                    env.chan.slot_credits[0], env.chan.slot_credits[1],
                    env.chan.slot_credits[2]));

    traffic(count);
    check_patrol();
    probes.delete();
    fetch_probe(probes, open);
    eu_check::check(open == 16, $sformatf("%0d record fetches open at once after the reset", open));
    foreach (probes[i]) after_reset.push_back(probes[i]);
    finish(400000);
    check_restored("idle", 1'b1);

    foreach (before_reset[i])
      eu_check::check(!before_reset[i].done, $sformatf(
                      "%s from before the reset never completed", before_reset[i].name()));
    foreach (after_reset[i])
      eu_check::check(after_reset[i].done, $sformatf("%s completed", after_reset[i].name()));
    eu_check::check(env.host.completions - completions == after_reset.size(), $sformatf(
                    "%0d completions after the reset for %0d requests",
                    env.host.completions - completions, after_reset.size()));
    $display("figures: %0d jobs after the reset, %0d completions", after_reset.size(),
             env.host.completions - completions);
  endtask
endclass
