// =============================================================================
// eu_test_records.svh : record updates racing a miss to the same block
// =============================================================================

class eu_test_record_race extends eu_test;
  function new(eu_env env);
    super.new("record_race", env);
  endfunction

  // Wait until the DRAM has taken the held record read
  task wait_miss_taken(int die, int block);
    longint word = cfg.record_addr(die, block) >> 4;
    longint start = eu_check::now();
    while (env.dram.read_hold.exists(word) && eu_check::now() - start < 5000) env.cycles(1);
    eu_check::check(!env.dram.read_hold.exists(word), $sformatf(
                    "record miss of die %0d block %0d reached DRAM", die, block));
  endtask

  task body();
    int                 die = 30;
    int                 block = fresh_block();
    eu_job              job;
    eu_job              follower;
    eu_pkg::eu_record_t written;
    eu_pkg::eu_record_t seen;

    // Firmware write merged into a miss in flight
    env.program_random(die, block, 2, 0);
    env.program_random(die, block, 3, 1);
    env.dram.hold_record_read(die, block, eu_check::now() + 3000);
    job = env.request(die, block, 2, 0);
    wait_miss_taken(die, block);
    written             = '0;
    written.best_retry  = 4'd5;
    written.error_pages = 12'd3;
    written.detected    = 1'b1;
    fw_write_record(die, block, written);
    fw_read_record(die, block, seen);
    eu_check::check(seen == written, $sformatf(
                    "firmware read after write returned %h, wrote %h", seen, written));
    follower = env.request(die, block, 3, 1);
    env.drain();
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 0);
    expect_outcome(follower, eu_pkg::OUTCOME_CLEAN, 0);

    // The clean reads at offset 0 move best retry to 0 and keep the patrol fields
    record_of(die, block, seen);
    eu_check::check(seen.best_retry == 0 && seen.error_pages == 3 && seen.detected, $sformatf(
                    "record %h after the race, expected best retry 0, 3 error pages, detected", seen
                    ));

    // Firmware reset merged into a miss, then a retry success updates the fresh record
    block = fresh_block();
    env.program_random(die, block, 4, 2);
    env.media.add_plan(die, block, 4, 2, heavy_plan());
    env.media.add_plan(die, block, 4, 2, clean_plan());
    written = '0;
    written.best_retry = 4'd7;
    written.error_pages = 12'd9;
    env.dram.set_record(die, block, written);
    env.dram.hold_record_read(die, block, eu_check::now() + 3000);
    job = env.request(die, block, 4, 2);
    wait_miss_taken(die, block);
    fw_reset_record(die, block);
    env.drain();
    expect_outcome(job, eu_pkg::OUTCOME_CLEAN, 1);
    record_of(die, block, seen);
    eu_check::check(seen.best_retry == 1 && seen.error_pages == 0 && !seen.detected, $sformatf(
                    "record %h after reset and retry, expected best retry 1 only", seen));
    finish();
  endtask
endclass
