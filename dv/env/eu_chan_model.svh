// =============================================================================
// eu_chan_model.svh : channel sequencer with die queues and credits
// =============================================================================

typedef class eu_scoreboard;
typedef class eu_patrol_model;

// A plane sent with no descriptor behind it
class eu_rogue;
  int job;
  int plane;
  int beats  = eu_pkg::CW_BEATS;
endclass

class eu_chan_model;
  virtual eu_tb_chan_if vif;
  eu_env_cfg            cfg;
  eu_media              media;
  eu_scoreboard         board;
  eu_patrol_model       patrol;
  eu_case_file          cases;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  eu_flow               desc_flow                             = new(FLOW_FULL);
  eu_flow               data_flow                             = new(FLOW_FULL);
  int                   latency_min                           = 8;
  int                   latency_max                           = 40;
  int                   hard_sense_cycles                     = 0;
  int                   soft_sense_cycles                     = 0;
  bit                   die_hold     [ eu_pkg::MAX_DIES];
  bit                   dirty_tail;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  int                   slot_credits [eu_pkg::NUM_POOLS];
  int                   die_busy     [ eu_pkg::MAX_DIES];
  longint               die_free     [ eu_pkg::MAX_DIES];
  eu_read               die_queue    [ eu_pkg::MAX_DIES] [$];
  int                   credit_return[                $];
  bit                   credit_patrol[                $];
  int                   host_busy    [ eu_pkg::MAX_DIES];
  int                   patrol_busy  [ eu_pkg::MAX_DIES];
  bit                   idle_seen    [ eu_pkg::MAX_DIES];
  eu_rogue              rogues       [                $];
  int                   next_die;
  longint               descriptors;
  longint               planes;

  // Current plane on the read stream
  eu_read               current;
  eu_rogue              rogue;
  int                   plane;
  eu_beat_t             beats        [                $];
  bit                   beat_error   [                $];
  int                   beat_index;
  bit                   presenting;
  bit                   resetting;

  // Descriptor stability
  bit                   desc_waiting;
  longint               offer_cycle;
  eu_pkg::eu_desc_t     desc_held;
  bit                   offer_idle_seen;
  int                   offer_patrol_busy;

  // Sensings of patrol reads not yet finished at the last host offer of each die
  longint               patrol_sensing[eu_pkg::MAX_DIES] [$];
  int                   patrol_weight [eu_pkg::MAX_DIES] [$];

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  longint               host_reads;
  longint               waited_reads;
  int                   worst_patrol_wait;
  longint               worst_patrol_cycles;

  function new(eu_env_cfg cfg, eu_media media);
    this.cfg   = cfg;
    this.media = media;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void flush();
    foreach (slot_credits[p]) slot_credits[p] = 0;
    /* verilator unroll_disable */
    for (int d = 0; d < eu_pkg::MAX_DIES; d++) begin
      die_busy[d]    = 0;
      die_free[d]    = 0;
      host_busy[d]   = 0;
      patrol_busy[d] = 0;
      idle_seen[d]   = 1;
      die_queue[d].delete();
      patrol_sensing[d].delete();
      patrol_weight[d].delete();
    end
    credit_return.delete();
    credit_patrol.delete();
    rogues.delete();
    beats.delete();
    beat_error.delete();
    current      = null;
    rogue        = null;
    presenting   = 0;
    desc_waiting = 0;
  endfunction

  function void drive_idle();
    vif.desc_ready       <= 1'b0;
    vif.die_credit_valid <= 1'b0;
    vif.die_credit_die   <= '0;
    vif.rd_tvalid        <= 1'b0;
    vif.rd_tdata         <= '0;
    vif.rd_tuser_job     <= '0;
    vif.rd_tuser_plane   <= '0;
    vif.rd_tuser_error   <= 1'b0;
    vif.rd_tlast         <= 1'b0;
  endfunction

  function bit idle();
    if (current != null || rogue != null || rogues.size() > 0 || credit_return.size() > 0) return 0;
    foreach (die_busy[d]) if (die_busy[d] != 0) return 0;
    return 1;
  endfunction

  function int queued();
    int total = 0;
    foreach (die_queue[d]) total += die_queue[d].size();
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (resetting) begin
        flush();
        drive_idle();
        continue;
      end
      take_credits();
      take_descriptor();
      return_credit();
      stream();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot credits
  // ---------------------------------------------------------------------------
  function void take_credits();
    for (int p = 0; p < eu_pkg::NUM_POOLS; p++) begin
      if (vif.slot_credit[p] === 1'b1) begin
        slot_credits[p]++;
        eu_check::check(
            slot_credits[p] <= cfg.pool_size[p], $sformatf(
            "pool %0d credits %0d within %0d slots", p, slot_credits[p], cfg.pool_size[p]));
      end
    end
    if ($isunknown(vif.slot_credit)) eu_check::fail("slot_credit known");
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  function void take_descriptor();
    eu_pkg::eu_desc_t now_desc;
    now_desc.job        = vif.desc_job;
    now_desc.die        = vif.desc_die;
    now_desc.block      = vif.desc_block;
    now_desc.page       = vif.desc_page;
    now_desc.cw         = vif.desc_cw;
    now_desc.offset     = vif.desc_offset;
    now_desc.sensings   = vif.desc_sensings;
    now_desc.soft_delta = vif.desc_soft_delta;
    now_desc.pool       = eu_pkg::pool_e'(vif.desc_pool);
    now_desc.patrol     = vif.desc_patrol;

    if (desc_waiting) begin
      eu_check::check(vif.desc_valid === 1'b1, "desc_valid held until desc_ready");
      eu_check::check(now_desc == desc_held, "descriptor held until desc_ready");
    end

    if (vif.desc_valid === 1'b1 && !desc_waiting) begin
      offer_cycle       = eu_check::now();
      offer_idle_seen   = idle_seen[now_desc.die];
      offer_patrol_busy = patrol_busy[now_desc.die];
    end
    if (vif.desc_valid === 1'b1 && vif.desc_ready === 1'b1) accept(now_desc);
    desc_waiting = vif.desc_valid === 1'b1 && vif.desc_ready !== 1'b1;
    desc_held    = now_desc;
    vif.desc_ready <= desc_flow.next();
  endfunction

  function void accept(eu_pkg::eu_desc_t desc);
    eu_read read = new();
    read.job          = desc.job;
    read.die          = desc.die;
    read.block        = desc.block;
    read.page         = desc.page;
    read.cw           = desc.cw;
    read.offset       = int'($signed(desc.offset));
    read.sensings     = desc.sensings;
    read.soft_delta   = int'($signed(desc.soft_delta));
    read.pool         = int'(desc.pool);
    read.patrol       = desc.patrol;
    read.accept_cycle = eu_check::now();
    read.offer_cycle  = offer_cycle;
    descriptors++;

    eu_check::check(read.die < cfg.num_dies, $sformatf("descriptor die %0d addressed", read.die));
    eu_check::check(read.pool < eu_pkg::NUM_POOLS, $sformatf("descriptor pool %0d", read.pool));
    eu_check::check(die_busy[read.die] < cfg.die_credits, $sformatf(
                    "die %0d descriptor within its %0d credits", read.die, cfg.die_credits));
    die_busy[read.die]++;

    if (read.patrol) begin
      patrol_busy[read.die]++;
      patrol.on_descriptor(read, offer_idle_seen, offer_patrol_busy);
      idle_seen[read.die] = 0;
    end else begin
      host_busy[read.die]++;
      patrol_wait(read);
      board.on_descriptor(read);
    end
    read.ready_cycle = sensing_done(read) + $urandom_range(latency_max, latency_min);
    if (read.patrol) begin
      patrol_sensing[read.die].push_back(die_free[read.die]);
      patrol_weight[read.die].push_back(read.sensings ? 3 : 1);
    end
    media.fill(read);
    if (cases != null) cases.descriptor(read);
    if (read.plan.hold_until > read.ready_cycle) read.ready_cycle = read.plan.hold_until;
    die_queue[read.die].push_back(read);
  endfunction

  // Patrol sensings ahead of a host, retry or member read in its die, counted
  // from the cycle the block first offered it
  function void patrol_wait(eu_read read);
    int     waited = 0;
    longint start = read.accept_cycle > die_free[read.die] ? read.accept_cycle : die_free[read.die];
    while (patrol_sensing[read.die].size() > 0 && patrol_sensing[read.die][0] <= read.offer_cycle)
    begin
      void'(patrol_sensing[read.die].pop_front());
      void'(patrol_weight[read.die].pop_front());
    end
    foreach (patrol_weight[read.die][i]) waited += patrol_weight[read.die][i];
    host_reads++;
    if (waited == 0) return;
    waited_reads++;
    if (waited > worst_patrol_wait) worst_patrol_wait = waited;
    if (start - read.offer_cycle > worst_patrol_cycles) worst_patrol_cycles = start - read.offer_cycle;
  endfunction

  // A die senses one descriptor at a time, all three sensings of a soft read
  // before any of its planes moves
  function longint sensing_done(eu_read read);
    longint start = read.accept_cycle > die_free[read.die] ? read.accept_cycle : die_free[read.die];
    die_free[read.die] = start + (read.sensings ? 3 * soft_sense_cycles : hard_sense_cycles);
    return die_free[read.die];
  endfunction

  // ---------------------------------------------------------------------------
  // Die credits
  // ---------------------------------------------------------------------------
  function void return_credit();
    if (credit_return.size() > 0) begin
      int die = credit_return.pop_front();
      if (credit_patrol.pop_front()) patrol_busy[die]--;
      else host_busy[die]--;
      die_busy[die]--;
      if (host_busy[die] == 0 && patrol_busy[die] == 0) idle_seen[die] = 1;
      vif.die_credit_valid <= 1'b1;
      vif.die_credit_die   <= die[eu_pkg::DIE_W-1:0];
    end else begin
      vif.die_credit_valid <= 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read stream
  // ---------------------------------------------------------------------------
  function void inject(int job, int plane, int beats = eu_pkg::CW_BEATS);
    eu_rogue r = new();
    r.job   = job;
    r.plane = plane;
    r.beats = beats;
    rogues.push_back(r);
  endfunction

  function void load_plane();
    eu_plan plan = current.plan;
    int     count = eu_pkg::CW_BEATS;
    beats.delete();
    beat_error.delete();
    for (int b = 0; b < eu_pkg::CW_BEATS; b++) begin
      eu_beat_t beat = plane == 0 ? current.hard[b] : plane == 1 ? current.high[b] : current.low[b];
      if (b == eu_pkg::LAST_BEAT && dirty_tail) beat[511:256] = {8{$urandom()}};
      beats.push_back(beat);
      beat_error.push_back(1'b0);
    end
    if (plane == plan.fault_plane) begin
      case (plan.fault)
        FAULT_READ_ERROR: beat_error[plan.fault_beat] = 1'b1;
        FAULT_SHORT: count = plan.fault_beat;
        FAULT_LONG: count = eu_pkg::CW_BEATS + plan.extra_beats;
        default: ;
      endcase
    end
    while (beats.size() > count) begin
      void'(beats.pop_back());
      void'(beat_error.pop_back());
    end
    while (beats.size() < count) begin
      beats.push_back({16{$urandom()}});
      beat_error.push_back(1'b0);
    end
    beat_index = 0;
    if (cases != null) cases.plane(current, plane, beats, beat_error);
  endfunction

  // A stray sensing plane waits while its job number has a read with sensings
  // outstanding, where the block would take it as that read's plane
  function bit expects_sensings(int job);
    /* verilator unroll_disable */
    for (int d = 0; d < eu_pkg::MAX_DIES; d++) begin
      foreach (die_queue[d][i]) if (die_queue[d][i].job == job && die_queue[d][i].sensings) return 1;
    end
    return 0;
  endfunction

  function void load_rogue();
    beats.delete();
    beat_error.delete();
    for (int b = 0; b < rogue.beats; b++) begin
      beats.push_back({16{$urandom()}});
      beat_error.push_back(1'b0);
    end
    beat_index = 0;
  endfunction

  // Next descriptor to transfer: round-robin over ready die heads with a credit
  function eu_read pick();
    longint now = eu_check::now();
    for (int i = 0; i < cfg.num_dies; i++) begin
      int die = (next_die + i) % cfg.num_dies;
      if (die_queue[die].size() == 0 || die_hold[die]) continue;
      if (die_queue[die][0].ready_cycle > now) continue;
      if (slot_credits[die_queue[die][0].pool] == 0) continue;
      next_die = (die + 1) % cfg.num_dies;
      slot_credits[die_queue[die][0].pool]--;
      return die_queue[die].pop_front();
    end
    return null;
  endfunction

  function void plane_done();
    planes++;
    if (rogue != null) begin
      rogue = null;
      return;
    end
    if (plane == 0) begin
      current.last_cycle = eu_check::now();
      current.delivered  = 1'b1;
    end
    if (plane == 0 && current.sensings) begin
      plane = 1;
      load_plane();
      return;
    end
    if (plane == 1) begin
      plane = 2;
      load_plane();
      return;
    end
    current.all_delivered = 1'b1;
    current.planes_cycle  = eu_check::now();
    if (current.patrol) patrol.on_delivered(current);
    else board.on_delivered(current);
    credit_return.push_back(current.die);
    credit_patrol.push_back(current.patrol);
    current = null;
  endfunction

  function void stream();
    if (presenting && vif.rd_tvalid === 1'b1 && vif.rd_tready === 1'b1) begin
      presenting = 0;
      beat_index++;
      if (beat_index == beats.size()) plane_done();
    end
    if (presenting) return;

    if (current == null && rogue == null) begin
      if (rogues.size() > 0 && !expects_sensings(rogues[0].job)) begin
        rogue = rogues.pop_front();
        load_rogue();
      end else begin
        current = pick();
        if (current != null) begin
          plane = 0;
          load_plane();
        end
      end
    end

    if ((current != null || rogue != null) && data_flow.next()) begin
      vif.rd_tvalid      <= 1'b1;
      vif.rd_tdata       <= beats[beat_index];
      vif.rd_tuser_job   <= rogue != null ? rogue.job[7:0] : current.job[7:0];
      vif.rd_tuser_plane <= rogue != null ? rogue.plane[1:0] : plane[1:0];
      vif.rd_tuser_error <= beat_error[beat_index];
      vif.rd_tlast       <= beat_index == beats.size() - 1;
      presenting = 1;
    end else begin
      vif.rd_tvalid <= 1'b0;
      vif.rd_tlast  <= 1'b0;
    end
  endfunction
endclass
