// =============================================================================
// eu_test_basic.svh : end-to-end reads, encoder and corner cases
// =============================================================================

// -----------------------------------------------------------------------------
// Smoke: pages written through the encoder, then read back clean
// -----------------------------------------------------------------------------
class eu_test_smoke extends eu_test;
  function new(eu_env env);
    super.new("smoke", env);
  endfunction

  task body();
    localparam int PAGES = 16;
    eu_host_t        host  [PAGES];
    eu_job           jobs  [    $];
    longint          start;
    bit       [31:0] value;
    int              count;

    // Identity, build and an unmapped address
    env.regs.read(eu_regs_agent::ID, value);
    eu_check::check(value == 32'h4555_4C44, $sformatf("ID reads %h", value));
    env.regs.read(eu_regs_agent::BUILD_JOBS, value);
    eu_check::check(value == {16'(cfg.num_dies), 16'(cfg.num_jobs)}, $sformatf(
                    "BUILD_JOBS reads %h", value));
    env.regs.read(eu_regs_agent::BUILD_SLOTS, value);
    eu_check::check(
        value == {8'd0, 8'(cfg.pool_size[2]), 8'(cfg.pool_size[1]), 8'(cfg.pool_size[0])},
        $sformatf("BUILD_SLOTS reads %h", value));
    env.regs.read(eu_regs_agent::HOST_LIMIT, value);
    eu_check::check(value == cfg.host_limit, $sformatf("HOST_LIMIT reads %0d", value));
    env.apb.write('h0050, 32'hffff_ffff, 1'b1);
    env.apb.read('h0050, value, 1'b1);
    eu_check::check(value == 0, $sformatf("unmapped address reads %h", value));
    env.apb.write(eu_regs_agent::ID, 32'h0);
    env.regs.read(eu_regs_agent::ID, value);
    eu_check::check(value == 32'h4555_4C44, "ID unchanged by a write");

    // Writes through the encoder
    for (int i = 0; i < PAGES; i++) begin
      eu_media::random_host(host[i]);
      env.enc.send(host[i], 100 + i);
    end
    start = eu_check::now();
    while (env.enc.captured.size() < PAGES && eu_check::now() - start < 20000) env.cycles(1);
    eu_check::check(env.enc.captured.size() == PAGES, $sformatf(
                    "%0d of %0d pages came out of the encoder", env.enc.captured.size(), PAGES));

    // Program the encoder output with low sigma so that reads are clean
    env.media.die_model.set_sigma(0.05, 0.08);
    env.media.die_model.read_noise = 0.01;
    for (int i = 0; i < PAGES; i++) begin
      int die = (i * 5) % cfg.num_dies;
      int block = fresh_block();
      eu_cw_t written;
      if (!env.enc.captured.exists(100 + i)) continue;
      copy_codeword(written, env.enc.captured[100+i].data);
      env.media.program_page(die, block, i, i % 4, env.ptype_of_page(i), written, 1'b1);
      jobs.push_back(env.request(die, block, i, i % 4));
    end

    finish();
    env.regs.stat(eu_regs_agent::STAT_ENC_DONE, count);
    eu_check::check(count == PAGES, $sformatf("STAT_ENC_DONE %0d", count));
    env.regs.stat(eu_regs_agent::STAT_ACCEPTED, count);
    eu_check::check(count == PAGES, $sformatf("STAT_ACCEPTED %0d", count));
    env.regs.stat(eu_regs_agent::STAT_CPL_CLEAN, count);
    eu_check::check(count == PAGES, $sformatf("STAT_CPL_CLEAN %0d", count));
    env.regs.stat(eu_regs_agent::STAT_PLANE_STORED, count);
    eu_check::check(count == PAGES, $sformatf("STAT_PLANE_STORED %0d", count));
    foreach (jobs[i]) expect_outcome(jobs[i], eu_pkg::OUTCOME_CLEAN, 0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Encoder: right and wrong input lengths under backpressure
// -----------------------------------------------------------------------------
class eu_test_encoder extends eu_test;
  function new(eu_env env);
    super.new("encoder", env);
  endfunction

  task body();
    int       lengths[$] = '{65, 65, 40, 66, 1, 80, 64, 65, 65, 2, 65};
    longint   start;
    eu_host_t host;

    foreach (lengths[i]) begin
      eu_media::random_host(host);
      env.enc.send(host, 500 + i, lengths[i]);
    end
    env.enc.in_flow.set(FLOW_BURSTY);
    env.enc.out_flow.set(FLOW_RANDOM, 60);
    start = eu_check::now();
    while (env.enc.captured.size() < lengths.size() && eu_check::now() - start < 40000)
      env.cycles(1);
    eu_check::check(env.enc.captured.size() == lengths.size(), $sformatf(
                    "%0d of %0d encoder writes returned", env.enc.captured.size(), lengths.size()));

    // Back to back at full rate
    env.enc.in_flow.set(FLOW_FULL);
    env.enc.out_flow.set(FLOW_FULL);
    for (int i = 0; i < 8; i++) begin
      eu_media::random_host(host);
      env.enc.send(host, 600 + i);
    end
    start = eu_check::now();
    while (!env.enc.idle() && eu_check::now() - start < 20000) env.cycles(1);
    eu_check::check(env.enc.idle(), "back-to-back encoder writes returned");
    $display("figures: encoder wrote %0d codewords, 8 back to back in %0d cycles",
             env.enc.done_count, eu_check::now() - start);
    finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Decoded reads within bit-flipping reach
// -----------------------------------------------------------------------------
class eu_test_decode extends eu_test;
  function new(eu_env env);
    super.new("decode", env);
  endfunction

  task body();
    int    weights[$] = '{1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 120};
    eu_job jobs[$];
    for (int i = 0; i < 44; i++) begin
      eu_plan plans[$];
      plans.push_back(eu_media::flip_plan(weights[i%weights.size()]));
      plans.push_back(clean_plan());
      jobs.push_back(scripted_read(i % cfg.num_dies, plans));
    end
    env.host.ready_flow.set(FLOW_RANDOM, 80);
    finish();
    foreach (jobs[i]) begin
      eu_check::check(
          jobs[i].done && jobs[i].outcome inside {eu_pkg::OUTCOME_CORRECTED, eu_pkg::OUTCOME_CLEAN},
          $sformatf("%s with %0d errors returned data", jobs[i].name(), weights[i%weights.size()]));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Error pattern equal to a valid codeword (zero syndrome, CRCs off by K)
// -----------------------------------------------------------------------------
class eu_test_zero_syndrome extends eu_test;
  function new(eu_env env);
    super.new("zero_syndrome", env);
  endfunction

  task body();
    eu_plan once[$];
    eu_plan always_bad[$];
    eu_plan pattern = new();
    eu_job recover;
    eu_job lost;

    pattern.has_flips = 1'b1;
    eu_media::random_codeword(pattern.flips);
    once.push_back(pattern);
    once.push_back(clean_plan());
    always_bad.push_back(pattern);

    recover = scripted_read(1, once);
    lost    = scripted_read(2, always_bad);
    finish();
    expect_outcome(recover, eu_pkg::OUTCOME_CLEAN, 1);
    expect_outcome(lost, eu_pkg::OUTCOME_UNCORRECTABLE, cfg.retry_count);
  endtask
endclass

// -----------------------------------------------------------------------------
// All-zero read
// -----------------------------------------------------------------------------
class eu_test_all_zero extends eu_test;
  function new(eu_env env);
    super.new("all_zero", env);
  endfunction

  task body();
    eu_plan once[$];
    eu_plan always_zero[$];
    eu_job recover;
    eu_job lost;
    once.push_back(zero_plan());
    once.push_back(clean_plan());
    always_zero.push_back(zero_plan());
    recover = scripted_read(3, once);
    lost    = scripted_read(4, always_zero);
    finish();
    expect_outcome(recover, eu_pkg::OUTCOME_CLEAN, 1);
    expect_outcome(lost, eu_pkg::OUTCOME_UNCORRECTABLE, cfg.retry_count);
  endtask
endclass

// -----------------------------------------------------------------------------
// Errors confined to parity columns
// -----------------------------------------------------------------------------
class eu_test_parity_errors extends eu_test;
  function new(eu_env env);
    super.new("parity_errors", env);
  endfunction

  task body();
    int    weights[$] = '{1, 2, 4, 8, 16, 30};
    eu_job jobs[$];
    foreach (weights[i]) begin
      eu_plan plans[$];
      plans.push_back(corrected_plan(weights[i], eu_pkg::P0_COL, eu_pkg::BASE_COLS - 1));
      plans.push_back(clean_plan());
      jobs.push_back(scripted_read(i, plans));
    end
    finish();
    foreach (jobs[i]) expect_outcome(jobs[i], eu_pkg::OUTCOME_CORRECTED, 0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Erased pages, at and over the erased threshold
// -----------------------------------------------------------------------------
class eu_test_erased extends eu_test;
  function new(eu_env env);
    super.new("erased", env);
  endfunction

  function eu_plan ones_with_zeros(int zeros);
    eu_plan plan = new();
    eu_cw_t holes;
    eu_media::random_flips(holes, zeros);
    plan.replace = 1'b1;
    foreach (plan.data[b]) plan.data[b] = ~holes[b];
    return plan;
  endfunction

  task body();
    eu_job never;
    eu_job at_limit;
    eu_job over_limit;
    eu_plan plans[$];
    int    block = fresh_block();

    // Never programmed, so the page reads as all ones
    never = env.request(5, block, 7, 1);

    plans.push_back(ones_with_zeros(cfg.erased_zeros));
    at_limit = scripted_read(6, plans);
    plans.delete();
    plans.push_back(ones_with_zeros(cfg.erased_zeros + 1));
    plans.push_back(clean_plan());
    over_limit = scripted_read(7, plans);

    finish();
    expect_outcome(never, eu_pkg::OUTCOME_ERASED, 0);
    expect_outcome(at_limit, eu_pkg::OUTCOME_ERASED, 0);
    eu_check::check(over_limit.done && over_limit.outcome != eu_pkg::OUTCOME_ERASED, $sformatf(
                    "%s with %0d zeros is not erased", over_limit.name(), cfg.erased_zeros + 1));
  endtask
endclass

// -----------------------------------------------------------------------------
// Protocol errors on the read stream
// -----------------------------------------------------------------------------
class eu_test_protocol extends eu_test;
  function new(eu_env env);
    super.new("protocol", env);
  endfunction

  task body();
    eu_job         jobs         [$];
    eu_job         held;
    eu_job         busy;
    eu_plan        plans        [$];
    eu_plan        hold = new();
    int            count;
    bit     [31:0] status;

    // Plane for a job that expects none, with the block idle
    env.chan.inject(7, eu_pkg::PLANE_HARD);
    env.chan.inject(200 % cfg.num_jobs, eu_pkg::PLANE_SOFT_LO);
    env.cycles(400);

    // Read-error flag, short and long planes, then a clean retry
    plans = '{eu_media::fault_plan(FAULT_READ_ERROR, 30), clean_plan()};
    jobs.push_back(scripted_read(8, plans));
    plans = '{eu_media::fault_plan(FAULT_READ_ERROR, 72), clean_plan()};
    jobs.push_back(scripted_read(9, plans));
    plans = '{eu_media::fault_plan(FAULT_READ_ERROR, 0), clean_plan()};
    jobs.push_back(scripted_read(10, plans));
    plans = '{eu_media::fault_plan(FAULT_SHORT, 40), clean_plan()};
    jobs.push_back(scripted_read(11, plans));
    plans = '{eu_media::fault_plan(FAULT_SHORT, 72), clean_plan()};
    jobs.push_back(scripted_read(12, plans));
    plans = '{eu_media::fault_plan(FAULT_LONG, 0, 7), clean_plan()};
    jobs.push_back(scripted_read(13, plans));
    plans = '{eu_media::fault_plan(FAULT_LONG, 0, 1), clean_plan()};
    jobs.push_back(scripted_read(14, plans));
    env.drain();
    foreach (jobs[i]) expect_outcome(jobs[i], eu_pkg::OUTCOME_CLEAN, 1);

    // Sensing plane for a job whose descriptor has none, ahead of its hard plane
    hold.hold_until = eu_check::now() + 3000;
    plans = '{hold};
    held = scripted_read(15, plans);
    wait_until_issued(held);
    if (held.reads.size() > 0) env.chan.inject(held.reads[0].job, eu_pkg::PLANE_SOFT_HI);

    // Plane for a job that is decoding and expects none; the stall rule is off so the
    // decode runs all 40 iterations and the job cannot end before the plane arrives
    env.drain();
    env.regs.set_bf_limits(40, 0);
    plans = '{heavy_plan(), clean_plan()};
    busy  = scripted_read(16, plans);
    while (!(busy.reads.size() > 0 && busy.reads[0].delivered) && !busy.done) env.cycles(1);
    if (busy.reads.size() > 0) env.chan.inject(busy.reads[0].job, eu_pkg::PLANE_HARD);

    finish();
    expect_outcome(held, eu_pkg::OUTCOME_CLEAN, 0);

    // Four stray planes and seven failed reads
    env.regs.stat(eu_regs_agent::STAT_PROTOCOL_ERROR, count);
    eu_check::check(count == 4, $sformatf("STAT_PROTOCOL_ERROR %0d, expected 4", count));
    env.regs.stat(eu_regs_agent::STAT_READ_FAIL, count);
    eu_check::check(count == 7, $sformatf("STAT_READ_FAIL %0d, expected 7", count));
    env.regs.irq_status(status);
    eu_check::check(
        status[eu_regs_agent::IRQ_PROTOCOL_ERROR] && status[eu_regs_agent::IRQ_READ_FAIL],
        $sformatf("IRQ_STATUS %h holds PROTOCOL_ERROR and READ_FAIL", status));
    expect_outcome(busy, eu_pkg::OUTCOME_CLEAN, 1);

    // The interrupt follows an enabled status bit until it is cleared
    eu_check::check(env.clock.irq === 1'b0, "irq low with every status bit disabled");
    env.regs.write(eu_regs_agent::IRQ_ENABLE, 32'h1 << eu_regs_agent::IRQ_PROTOCOL_ERROR);
    env.cycles(2);
    eu_check::check(env.clock.irq === 1'b1, "irq high with PROTOCOL_ERROR enabled and set");
    env.regs.write(eu_regs_agent::IRQ_STATUS, 32'h1 << eu_regs_agent::IRQ_PROTOCOL_ERROR);
    env.cycles(2);
    eu_check::check(env.clock.irq === 1'b0, "irq low after PROTOCOL_ERROR is cleared");
    env.regs.irq_status(status);
    eu_check::check(
        !status[eu_regs_agent::IRQ_PROTOCOL_ERROR] && status[eu_regs_agent::IRQ_READ_FAIL],
        $sformatf("IRQ_STATUS %h after clearing PROTOCOL_ERROR only", status));
  endtask
endclass
