// =============================================================================
// eu_env.svh : top-level environment of port models and scoreboard
// =============================================================================

class eu_env;
  virtual eu_tb_clk_if clock;
  eu_env_cfg           cfg;
  eu_media             media;
  eu_scoreboard        board;
  eu_patrol_model      patrol;
  eu_apb_driver        apb;
  eu_regs_agent        regs;
  eu_req_driver        req;
  eu_chan_model        chan;
  eu_host_model        host;
  eu_dram_model        dram;
  eu_enc_agent         enc;

  int                  next_tag;

  function new(bit small_build, virtual eu_tb_clk_if clock, virtual eu_tb_apb_if apb_vif,
               virtual eu_tb_req_if req_vif, virtual eu_tb_chan_if chan_vif,
               virtual eu_tb_host_if host_vif, virtual eu_tb_axi_if axi_vif,
               virtual eu_tb_enc_if enc_vif);
    this.clock      = clock;
    eu_check::clock = clock;
    cfg             = new(small_build);
    media           = new(cfg);
    board           = new(cfg, media);
    patrol          = new(cfg, board);
    apb             = new();
    regs            = new(apb, cfg);
    req             = new();
    chan            = new(cfg, media);
    host            = new();
    dram            = new(cfg);
    enc             = new();
    apb.vif         = apb_vif;
    req.vif         = req_vif;
    chan.vif        = chan_vif;
    host.vif        = host_vif;
    dram.vif        = axi_vif;
    enc.vif         = enc_vif;
    req.board       = board;
    chan.board      = board;
    chan.patrol     = patrol;
    host.board      = board;
  endfunction

  // ---------------------------------------------------------------------------
  // Start and reset
  // ---------------------------------------------------------------------------
  task start();
    apb.drive_idle();
    fork
      req.run();
      chan.run();
      host.run();
      dram.run();
      enc.run();
    join_none
    reset();
  endtask

  function void set_resetting(bit value);
    req.resetting  = value;
    chan.resetting = value;
    host.resetting = value;
    dram.resetting = value;
    enc.resetting  = value;
  endfunction

  // Reset the block and every neighbour; live jobs are dropped
  task reset(int cycles = 8);
    longint known[$];
    set_resetting(1'b1);
    clock.rst_n <= 1'b0;
    repeat (cycles) @(posedge clock.clk);
    foreach (board.records[k]) known.push_back(k);
    board.flush();
    patrol.flush();
    cfg.reset_registers();

    // A block the bench knew reads back from DRAM after the reset, where a
    // write-back may have left its update
    foreach (known[i]) board.records[known[i]] = dram.record(int'(known[i] >> 16),
                                                             int'(known[i] & 'hFFFF));
    clock.rst_n <= 1'b1;
    @(posedge clock.clk);
    set_resetting(1'b0);
    board.reset_cycle = eu_check::now();
  endtask

  task cycles(int count);
    repeat (count) @(posedge clock.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Pages and jobs
  // ---------------------------------------------------------------------------
  static function int ptype_of_page(int page);
    return page % 3;
  endfunction

  // Program a random page through the model encoder
  function void program_random(int die, int block, int page, int cw, bit gaussian = 0);
    eu_cw_t data;
    eu_media::random_codeword(data);
    media.program_page(die, block, page, cw, ptype_of_page(page), data, gaussian);
  endfunction

  function eu_job make_job(int die, int block, int page, int cw, longint deadline = 0);
    eu_job job = new();
    do next_tag = (next_tag + 1) % 65536; while (board.live.exists(next_tag));
    job.tag      = next_tag;
    job.die      = die;
    job.block    = block;
    job.page     = page;
    job.cw       = cw;
    job.ptype    = ptype_of_page(page);
    job.deadline = deadline;
    return job;
  endfunction

  function eu_job request(int die, int block, int page, int cw, longint deadline = 0);
    eu_job job = make_job(die, block, page, cw, deadline);
    req.pending.push_back(job);
    return job;
  endfunction

  function int live_jobs();
    return board.live.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting
  // ---------------------------------------------------------------------------
  task wait_done(eu_job job, longint limit = 200000);
    longint start = eu_check::now();
    while (!job.done && eu_check::now() - start < limit) @(posedge clock.clk);
    eu_check::check(job.done, $sformatf("%s completed within %0d cycles", job.name(), limit));
  endtask

  // Every job of a list completed, within one limit for the whole list
  task wait_all(eu_job jobs[$], longint limit = 200000);
    longint start = eu_check::now();
    int     open;
    do begin
      open = 0;
      foreach (jobs[i]) if (!jobs[i].done) open++;
      if (open > 0) @(posedge clock.clk);
    end while (open > 0 && eu_check::now() - start < limit);
    eu_check::check(
        open == 0, $sformatf(
        "%0d of %0d jobs completed within %0d cycles", jobs.size() - open, jobs.size(), limit));
  endtask

  task wait_accepted(eu_job job, longint limit = 100000);
    longint start = eu_check::now();
    while (!job.accepted && eu_check::now() - start < limit) @(posedge clock.clk);
    eu_check::check(job.accepted, $sformatf("%s accepted within %0d cycles", job.name(), limit));
  endtask

  // Every request accepted and completed
  task drain(longint limit = 400000);
    longint start = eu_check::now();
    while ((!req.idle() || board.live.size() > 0) && eu_check::now() - start < limit)
      @(posedge clock.clk);
    eu_check::check(req.idle(), $sformatf("every request accepted (%0d waiting)", req.pending.size()
                    ));
    eu_check::check(board.live.size() == 0, $sformatf(
                    "every accepted job completed (%0d live)", board.live.size()));
    foreach (board.live[tag]) begin
      eu_job job = board.live[tag];
      $display("  live %s with %0d reads", job.name(), job.reads.size());
    end
  endtask

  // An ended job keeps its entry until its eu_ms decode stops at the end of the
  // iteration in progress, at most the first iteration and its zero test, and
  // the two codewords that eu_llr may already hold are each loaded in 73
  // cycles before they fail without a decode.
  localparam longint ENDED_DECODE_CYCLES = 604 + 2 * 73;

  // An entry is freed a few cycles after its last reference has gone
  localparam longint ENTRY_FREE_CYCLES = 32;

  // Idle state: credits home, no descriptor or completion in flight
  task check_idle(longint limit = 20000);
    longint        start = eu_check::now();
    longint        settled;
    longint        bound;
    bit            home;
    bit     [31:0] value;
    do begin
      @(posedge clock.clk);
      home = chan.idle() && host.idle() && dram.idle() && enc.idle() &&
             chan.vif.desc_valid !== 1'b1;
      for (int p = 0; p < eu_pkg::NUM_POOLS; p++) home &= chan.slot_credits[p] == cfg.pool_size[p];
    end while (!home && eu_check::now() - start < limit);

    // Job entries of ended decodes. The members of a parent ended by its
    // deadline are marked ended within one sweep pass after the parent.
    bound = ENDED_DECODE_CYCLES;
    foreach (board.completed_parents[i]) begin
      eu_job parent = board.completed_parents[i];
      if (parent.outcome == eu_pkg::OUTCOME_DEADLINE && parent.members.size() > 0)
        bound = ENDED_DECODE_CYCLES + 4 * cfg.num_jobs;
    end
    settled = eu_check::now() + ENTRY_FREE_CYCLES;
    if (board.completions > 0 && board.last_completion_cycle + bound > settled)
      settled = board.last_completion_cycle + bound;
    do regs.read(eu_regs_agent::JOBS, value);
    while (value[8:0] != 0 && eu_check::now() < settled);
    if (board.completions > 0)
      $display("figures: JOBS reads %0d used %0d cycles after the last completion (bound %0d)",
               value[8:0], eu_check::now() - board.last_completion_cycle, bound);
    for (int p = 0; p < eu_pkg::NUM_POOLS; p++) begin
      eu_check::check(chan.slot_credits[p] == cfg.pool_size[p], $sformatf(
                      "idle: pool %0d credits %0d equal its %0d slots",
                      p,
                      chan.slot_credits[p],
                      cfg.pool_size[p]
                      ));
    end
    eu_check::check(chan.idle(), $sformatf(
                    "idle: die credits home, %0d descriptors queued", chan.queued()));
    eu_check::check(chan.vif.desc_valid !== 1'b1, "idle: no descriptor offered");
    eu_check::check(host.idle(), "idle: no host completion open");
    eu_check::check(dram.idle(), "idle: no record memory transaction open");
    eu_check::check(enc.idle(), "idle: every encoder write returned");
    eu_check::check(board.live.size() == 0, "idle: no job live");

    // The block's own view of the idle state
    eu_check::check(value[8:0] == 0 && value[24:16] == 0, $sformatf(
                    "idle: JOBS reads %0d used, %0d recovering", value[8:0], value[24:16]));
    regs.read(eu_regs_agent::FREE_SLOTS, value);
    eu_check::check(
        value[6:0] == cfg.pool_size[0] && value[14:8] == cfg.pool_size[1]
                    && value[22:16] == cfg.pool_size[2],
        $sformatf("idle: FREE_SLOTS reads %0d, %0d, %0d", value[6:0], value[14:8], value[22:16]));
    regs.read(eu_regs_agent::DIE_CREDITS_OUT, value);
    eu_check::check(value[8:0] == 0, $sformatf("idle: DIE_CREDITS_OUT reads %0d", value[8:0]));
    regs.read(eu_regs_agent::SECTIONS_FREE, value);
    eu_check::check(value[2:0] == cfg.num_sections, $sformatf(
                    "idle: SECTIONS_FREE reads %0d of %0d", value[2:0], cfg.num_sections));
  endtask

  function void print_figures();
    $display("figures: %0d cycles simulated", eu_check::now());
    $display(
        "figures: %0d completions (clean %0d, corrected %0d, erased %0d, uncorrectable %0d, deadline %0d)",
        board.completions, board.count_by_outcome[0], board.count_by_outcome[1],
        board.count_by_outcome[2], board.count_by_outcome[3], board.count_by_outcome[4]);
    $display(
        "figures: %0d descriptors, %0d planes, %0d DRAM reads, %0d DRAM writes, %0d DRAM errors",
        chan.descriptors, chan.planes, dram.read_count, dram.write_count, dram.error_count);
    if (board.latency_samples > 0)
      $display(
          "figures: clean latency worst first beat %0d, worst last beat %0d over %0d codewords",
          board.worst_first,
          board.worst_last,
          board.latency_samples
      );
    if (board.decoded > 0)
      $display(
          "figures: %0d decoded, %0.2f iterations on average",
          board.decoded,
          real'(board.decoded_iterations) / board.decoded
      );
    if (patrol.reads > 0)
      $display("figures: %0d patrol reads, %0d not clean, at most %0d in flight, %0d passes",
               patrol.reads, patrol.errors_seen, patrol.worst_in_flight, patrol.passes);
    if (chan.waited_reads > 0)
      $display(
          "figures: %0d of %0d host reads waited behind patrol, at most %0d sensings and %0d cycles",
          chan.waited_reads, chan.host_reads, chan.worst_patrol_wait, chan.worst_patrol_cycles);
    if (board.soft_reads > 0)
      $display("figures: %0d min-sum model decodes, %0d completions by min-sum", board.soft_reads,
               board.soft_decoded);
    if (board.give_ups > 0 || board.open_give_ups > 0 || board.open_ruled_out > 0)
      $display("figures: %0d give-ups of a first read with sensings (%0d shown by the counts at the ports, %0d undecided), %0d undecided between a give-up and a failed eu_ms, %0d taken as eu_ms decodes with no give-up allowed",
               board.give_ups, board.give_ups_shown, board.give_ups_undecided,
               board.open_give_ups, board.open_ruled_out);
  endfunction
endclass
