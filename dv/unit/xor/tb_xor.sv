// =============================================================================
// tb_xor.sv : eu_xor against sequencer, eu_out and slot store models
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"
`include "dv/unit/lib/eu_unit_store.svh"

module tb_xor #(
    parameter int NUM_ACC  = 2,
    parameter int NUM_JOBS = 256
);
  import eu_pkg::*;

  localparam longint WATCHDOG = 64'd3_000_000;
  localparam int PRINT_MAX = 30;
  localparam int REBUILD_FIRST = 56;
  localparam int REBUILD_SLOTS = 8;
  localparam int LOAD_SLOTS = 48;
  localparam int GROUP_PAIR = 14;
  localparam int GROUP_SINGLE = 15;
  localparam int MEMBER_JOB_FIRST = 128;

  typedef enum int {
    MODE_NORMAL,
    MODE_FAIL,
    MODE_END,
    MODE_END_AT_REQ,
    MODE_BAD
  } mode_e;

  // ---------------------------------------------------------------------------
  // Bench records
  // ---------------------------------------------------------------------------
  // Class members are reported by the linter as never driven
  // verilator lint_off UNUSEDSIGNAL
  class rebuild_c;
    int                      job;
    int                      die;
    int                      group;
    logic   [   BLOCK_W-1:0] block;
    logic   [    PAGE_W-1:0] page;
    logic   [     CWI_W-1:0] cw;
    logic   [   PTYPE_W-1:0] ptype;
    logic   [DEADLINE_W-1:0] deadline;
    mode_e                   mode;
    int                      dies         [         $];
    int                      next;
    int                      fail_at      [         $];
    int                      end_at;
    longint                  end_time;
    bit                      ended;
    bit                      failure_sent;
    bit                      abort_seen;
    bit                      final_seen;
    bit                      stream_seen;
    logic   [    BEAT_W-1:0] expect_data  [HOST_BEATS];
  endclass

  class member_c;
    int                          parent;
    int                          acc;
    int                          die;
    int                          job;
    member_result_e              result;
    longint                      report_time;
    bit                          after_section;
    bit                          reported;
    bit                          section_queued;
    bit                          section_done;
    bit                          slot_done;
    int                          slot;
    logic           [BEAT_W-1:0] data           [HOST_BEATS];
  endclass
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic           clk;
  logic           rst_n;
  eu_stripe_cfg_t stripes;
  eu_xor_evt_t    evt;
  eu_xor_stat_t   stat;
  longint         cycle;
  int             passed;
  int             failed;
  int             printed;
  int unsigned    seed;
  bit             trace;

  eu_rebuild_if rebuild ();
  eu_member_if member ();
  eu_member_beat_if member_beat ();
  eu_slot_rd_if client[2] ();
  eu_slot_rd_if store ();
  eu_dec_res_if res ();

  // Bench models keep their state in blocking writes at the rising edge, and
  // several of them update the shared records
  // verilator lint_off BLKSEQ
  // verilator lint_off MULTIDRIVENPROC
  rebuild_c                active              [int];
  rebuild_c                req_queue           [        $];
  rebuild_c                offered;
  member_c                 live                [        $];
  member_c                 sections            [        $];
  member_c                 sending;
  int                      send_beat;
  member_c                 slot_owner          [MAX_SLOTS];
  logic     [  BEAT_W-1:0] planes              [MAX_SLOTS] [CW_BEATS];
  logic     [MAX_JOBS-1:0] ended_vec;
  bit                      job_used            [ MAX_JOBS];
  int                      next_member_job;

  int                      requests_sent;
  int                      finals_seen;
  int                      streams_seen;
  int                      members_seen;
  int                      count_started;
  int                      count_rebuilt;
  int                      count_failed;
  int                      count_member;
  int                      expect_streamed;
  int                      expect_fail_events;
  int                      head_drops_possible;
  int                      strays_left;
  int                      strays_sent;

  // Handshake controls, in percent
  int                      req_ready_pct;
  int                      evt_ready_pct;
  int                      res_ready_pct;
  int                      gnt_pct;
  int                      beat_gap_pct;
  int                      delay_max;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  eu_xor #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_ACC (NUM_ACC)
  ) u_xor (
      .clk        (clk),
      .rst_n      (rst_n),
      .stripes    (stripes),
      .rebuild    (rebuild),
      .member     (member),
      .member_beat(member_beat),
      .bulk_rd    (client[1]),
      .res        (res),
      .evt        (evt),
      .stat       (stat)
  );

  eu_bulk_share #(
      .N(2)
  ) u_share (
      .clk   (clk),
      .rst_n (rst_n),
      .client(client),
      .store (store)
  );

  // ---------------------------------------------------------------------------
  // Clock, watchdog and checks
  // ---------------------------------------------------------------------------
  `EU_UNIT_CLOCK(clk)

  `EU_UNIT_WATCHDOG(clk, cycle, WATCHDOG, passed, failed, $sformatf(
                    "tb_xor watchdog at cycle %0d: %0d requests, %0d finals, %0d in queue, %0d live",
                    cycle, requests_sent, finals_seen, req_queue.size(), live.size()))

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < PRINT_MAX) begin
        printed++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  function automatic int roll(int max);
    return $urandom_range(max);
  endfunction

  function automatic longint delay(int max);
    return longint'($urandom_range(max));
  endfunction

  // ---------------------------------------------------------------------------
  // Expected rebuilt codeword: XOR of the members, K into both CRC fields
  // when the member count is even
  // ---------------------------------------------------------------------------
  function automatic logic [BEAT_W-1:0] expected_beat(rebuild_c r, int beat);
    logic [BEAT_W-1:0] value;
    value = r.expect_data[beat];
    if (beat == META_BEAT && (r.dies.size() % 2) == 0) begin
      value[CRC_A_LSB+:CRC_W] = value[CRC_A_LSB+:CRC_W] ^ eu_code_pkg::CRC_K;
      value[CRC_B_LSB+:CRC_W] = value[CRC_B_LSB+:CRC_W] ^ eu_code_pkg::CRC_K;
    end
    return value;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      value[32*w+:32] = $urandom();
    end
    return value;
  endfunction

  // A member is finished once reported, its section delivered and its slot read
  function automatic bit member_finished(member_c m);
    if (!m.reported) begin
      return 1'b0;
    end
    if (m.result == MEMBER_RELEASED && !m.section_done) begin
      return 1'b0;
    end
    if (m.result == MEMBER_CLEAN && !m.slot_done) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int live_members(int parent);
    int n;
    n = 0;
    foreach (live[i]) begin
      if (live[i].parent == parent) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic void prune_live();
    member_c keep[$];
    foreach (live[i]) begin
      if (!member_finished(live[i])) begin
        keep.push_back(live[i]);
      end
    end
    live = keep;
  endfunction

  // Members not yet reported and with no section under way are ended, as the
  // sequencer does for an ended or aborted parent
  function automatic void end_members(int parent);
    foreach (live[i]) begin
      if (live[i].parent == parent && !live[i].reported && !live[i].section_queued) begin
        live[i].result        = MEMBER_FAILED;
        live[i].after_section = 1'b0;
        live[i].report_time   = cycle + 1 + delay(60);
      end
    end
  endfunction

  function automatic void retire(rebuild_c r);
    if (r.final_seen && (r.mode != MODE_NORMAL || r.stream_seen)) begin
      ended_vec[r.job] = 1'b0;
      job_used[r.job]  = 1'b0;
      active.delete(r.job);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stripe groups: sizes 2 to 32, group 14 a pair and group 15 a single die
  // ---------------------------------------------------------------------------
  function automatic logic [MAX_DIES-1:0] random_group(int size);
    logic [MAX_DIES-1:0] mask;
    mask = '0;
    while ($countones(
        mask
    ) < size) begin
      mask[roll(MAX_DIES-1)] = 1'b1;
    end
    return mask;
  endfunction

  task automatic set_groups();
    int sizes[GROUP_PAIR] = '{2, 3, 4, 5, 8, 9, 16, 17, 31, 32, 6, 7, 12, 13};
    for (int g = 0; g < GROUP_PAIR; g++) begin
      stripes[g].members = random_group(sizes[g]);
      stripes[g].parity  = DIE_W'(roll(MAX_DIES - 1));
    end
    stripes[GROUP_PAIR].members   = random_group(2);
    stripes[GROUP_PAIR].parity    = '0;
    stripes[GROUP_SINGLE].members = random_group(1);
    stripes[GROUP_SINGLE].parity  = '0;
  endtask

  function automatic int member_die(int group, int pick);
    int n;
    n = 0;
    for (int d = 0; d < MAX_DIES; d++) begin
      if (stripes[group].members[d]) begin
        if (n == pick) begin
          return d;
        end
        n++;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Rebuild requests
  // ---------------------------------------------------------------------------
  function automatic int free_job();
    int job;
    do begin
      job = roll(NUM_JOBS - 1);
    end while (job_used[job]);
    job_used[job] = 1'b1;
    return job;
  endfunction

  task automatic queue_rebuild(mode_e mode);
    rebuild_c r;
    int size;
    r          = new();
    r.job      = free_job();
    r.mode     = mode;
    r.block    = BLOCK_W'($urandom());
    r.page     = PAGE_W'($urandom());
    r.cw       = CWI_W'($urandom());
    r.ptype    = PTYPE_W'($urandom());
    r.deadline = $urandom();
    r.end_time = -1;
    for (int b = 0; b < HOST_BEATS; b++) begin
      r.expect_data[b] = '0;
    end

    if (mode == MODE_BAD) begin
      if (roll(1) == 0) begin
        r.group = GROUP_SINGLE;
        r.die   = member_die(GROUP_SINGLE, 0);
      end else begin
        r.group = roll(GROUP_SINGLE);
        do begin
          r.die = roll(MAX_DIES - 1);
        end while (stripes[r.group].members[r.die]);
      end
    end else begin
      r.group = roll(GROUP_PAIR);
      size    = $countones(stripes[r.group].members);
      r.die   = member_die(r.group, roll(size - 1));
      for (int d = 0; d < MAX_DIES; d++) begin
        if (stripes[r.group].members[d] && d != r.die) begin
          r.dies.push_back(d);
        end
      end
      if (mode == MODE_FAIL) begin
        r.fail_at.push_back(roll(r.dies.size() - 1));
        if (roll(2) == 0) begin
          r.fail_at.push_back(roll(r.dies.size() - 1));
        end
      end
      r.end_at = roll((r.dies.size() < 6) ? r.dies.size() - 1 : 5);
    end

    if (mode == MODE_NORMAL) begin
      expect_streamed++;
    end else begin
      expect_fail_events++;
    end
    if (mode == MODE_END_AT_REQ) begin
      head_drops_possible++;
    end
    active[r.job] = r;
    req_queue.push_back(r);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rebuild.req_valid <= 1'b0;
      offered = null;
    end else begin
      if (offered != null && rebuild.req_valid && rebuild.req_ready) begin
        requests_sent++;
        if (offered.mode == MODE_END_AT_REQ) begin
          offered.end_time = cycle + delay(3);
        end
        offered = null;
      end
      if (offered == null && req_queue.size() > 0 && roll(3) != 0) begin
        offered = req_queue.pop_front();
      end
      rebuild.req_valid <= (offered != null);
      if (offered != null) begin
        rebuild.req_job      <= JOB_W'(offered.job);
        rebuild.req_die      <= DIE_W'(offered.die);
        rebuild.req_block    <= offered.block;
        rebuild.req_page     <= offered.page;
        rebuild.req_cw       <= offered.cw;
        rebuild.req_ptype    <= offered.ptype;
        rebuild.req_group    <= GROUP_W'(offered.group);
        rebuild.req_deadline <= offered.deadline;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parent deadlines
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ended_vec = '0;
    end else begin
      foreach (active[j]) begin
        if (!active[j].ended && active[j].end_time >= 0 && active[j].end_time <= cycle) begin
          active[j].ended = 1'b1;
          ended_vec[j]    = 1'b1;
          end_members(j);
        end
      end
    end
    rebuild.ended <= ended_vec;
  end

  // ---------------------------------------------------------------------------
  // Sequencer model: member requests, results after random delays
  // ---------------------------------------------------------------------------
  task automatic take_member();
    rebuild_c r;
    member_c m;
    int parent;
    bit failing;
    parent = int'(member.req_parent);
    members_seen++;
    if (!active.exists(parent)) begin
      check(1'b0, $sformatf("member request for job %0d, which has no rebuild", parent));
      return;
    end
    r = active[parent];
    check(r.mode != MODE_BAD, $sformatf("no member request for job %0d of a bad group", parent));
    check(r.next < r.dies.size(), $sformatf(
          "job %0d gets at most %0d member requests", parent, r.dies.size()));
    if (r.next < r.dies.size()) begin
      check(int'(member.req_die) == r.dies[r.next], $sformatf(
            "member %0d of job %0d is die %0d, got %0d",
            r.next,
            parent,
            r.dies[r.next],
            member.req_die
            ));
    end
    check(
        member.req_block == r.block && member.req_page == r.page && member.req_cw == r.cw &&
          member.req_ptype == r.ptype && member.req_deadline == r.deadline,
        $sformatf("member request of job %0d carries the parent's address and deadline", parent));
    check(int'(member.req_acc) < NUM_ACC, $sformatf(
          "member request accumulator %0d exists", member.req_acc));

    m               = new();
    m.parent        = parent;
    m.acc           = int'(member.req_acc);
    m.die           = int'(member.req_die);
    m.job           = next_member_job;
    m.slot          = -1;
    next_member_job = (next_member_job == MAX_JOBS - 1) ? MEMBER_JOB_FIRST : next_member_job + 1;
    for (int b = 0; b < HOST_BEATS; b++) begin
      m.data[b] = random_beat();
    end
    m.data[META_BEAT][BEAT_W-1:Z] = '0;

    failing = 1'b0;
    foreach (r.fail_at[i]) begin
      if (r.fail_at[i] == r.next) begin
        failing = 1'b1;
      end
    end

    if (r.ended || r.failure_sent) begin
      m.result      = MEMBER_FAILED;
      m.report_time = cycle + 1 + delay(60);
    end else if (r.mode == MODE_FAIL && failing) begin
      m.result      = MEMBER_FAILED;
      m.report_time = cycle + 5 + delay(delay_max);
    end else begin
      m.result        = (roll(1) == 0) ? MEMBER_CLEAN : MEMBER_RELEASED;
      m.report_time   = cycle + 5 + delay(delay_max);
      m.after_section = (m.result == MEMBER_RELEASED && roll(1) == 0);
    end

    // The ending parent still has this member in flight
    if (r.mode == MODE_END && r.next == r.end_at) begin
      r.end_time      = cycle + delay(20);
      m.after_section = 1'b0;
      if (m.report_time < r.end_time + 5) begin
        m.report_time = r.end_time + 5 + delay(30);
      end
    end

    if (m.after_section) begin
      m.section_queued = 1'b1;
      sections.push_back(m);
    end

    if (r.mode == MODE_NORMAL) begin
      for (int b = 0; b < HOST_BEATS; b++) begin
        r.expect_data[b] = r.expect_data[b] ^ m.data[b];
      end
    end
    r.next++;
    live.push_back(m);
  endtask

  function automatic int free_slot();
    for (int s = REBUILD_FIRST; s < REBUILD_FIRST + REBUILD_SLOTS; s++) begin
      if (slot_owner[s] == null) begin
        return s;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    member_c due;
    int slot;
    logic [BEAT_W-Z-1:0] parity_column;
    if (!rst_n) begin
      member.req_ready <= 1'b0;
      member.rpt_valid <= 1'b0;
    end else begin
      if (member.req_valid && member.req_ready) begin
        if (trace) begin
          $display("cycle %0d: member die %0d for job %0d on accumulator %0d", cycle,
                   member.req_die, member.req_parent, member.req_acc);
        end
        take_member();
      end
      member.req_ready <= (roll(99) < req_ready_pct);

      // One report a cycle
      due  = null;
      slot = -1;
      foreach (live[i]) begin
        if (due == null && !live[i].reported && !live[i].after_section &&
            live[i].report_time <= cycle) begin
          if (live[i].result != MEMBER_CLEAN) begin
            due = live[i];
          end else begin
            slot = free_slot();
            if (slot >= 0) begin
              due = live[i];
            end
          end
        end
      end
      member.rpt_valid <= (due != null);
      if (due != null && trace) begin
        $display("cycle %0d: report %s for die %0d of job %0d", cycle, due.result.name(), due.die,
                 due.parent);
      end
      if (due != null) begin
        due.reported = 1'b1;
        if (due.result == MEMBER_CLEAN) begin
          due.slot         = slot;
          slot_owner[slot] = due;
          for (int b = 0; b < HOST_BEATS; b++) begin
            planes[slot][b] = due.data[b];
          end
          // Column 129 sits above column 128 in the slot
          parity_column = (BEAT_W - Z)'(random_beat());
          planes[slot][META_BEAT][BEAT_W-1:Z] = parity_column;
        end
        if (due.result == MEMBER_RELEASED && !due.section_queued) begin
          due.section_queued = 1'b1;
          sections.push_back(due);
        end
        if (due.result == MEMBER_FAILED && active.exists(due.parent)) begin
          active[due.parent].failure_sent = 1'b1;
        end
        member.rpt_job    <= JOB_W'(due.job);
        member.rpt_parent <= JOB_W'(due.parent);
        member.rpt_acc    <= ACC_W'(due.acc);
        member.rpt_result <= due.result;
        member.rpt_slot   <= SLOT_W'((due.slot >= 0) ? due.slot : roll(MAX_SLOTS - 1));
      end
      prune_live();
    end
  end

  function automatic bit running_rebuild(int parent);
    if (!active.exists(parent) || active[parent].mode != MODE_NORMAL) return 1'b0;
    return live_members(parent) > 1 || active[parent].next < active[parent].dies.size();
  endfunction

  // A section of a job that owns no accumulator, or of the owner on an
  // accumulator that the build lacks, sent right after a section of a running
  // rebuild. Its beats must never reach the rebuilt codeword.
  function automatic member_c stray_section(member_c after);
    member_c stray;
    stray        = new();
    stray.parent = after.parent;
    stray.acc    = NUM_ACC;
    stray.job    = next_member_job;
    stray.slot   = -1;
    if (strays_left % 2 == 0 || NUM_ACC >= (1 << ACC_W)) begin
      stray.acc = after.acc;
      stray.parent = roll(NUM_JOBS - 1);
      while (active.exists(stray.parent)) stray.parent = (stray.parent + 1) % NUM_JOBS;
    end
    for (int b = 0; b < HOST_BEATS; b++) begin
      stray.data[b] = random_beat();
    end
    return stray;
  endfunction

  // ---------------------------------------------------------------------------
  // eu_out model: released sections on member_beat, one after another
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      member_beat.valid <= 1'b0;
      sending   = null;
      send_beat = 0;
    end else begin
      if (member_beat.valid && member_beat.ready) begin
        if (send_beat == HOST_BEATS - 1) begin
          if (strays_left > 0 && running_rebuild(sending.parent)) begin
            sections.push_front(stray_section(sending));
            strays_left--;
            strays_sent++;
          end
          sending.section_done = 1'b1;
          if (sending.after_section) begin
            sending.after_section = 1'b0;
            sending.report_time   = cycle + delay(30);
          end
          sending = null;
        end else begin
          send_beat++;
        end
      end
      if (!(member_beat.valid && !member_beat.ready)) begin
        if (sending == null && sections.size() > 0) begin
          sending   = sections.pop_front();
          send_beat = 0;
        end
        if (sending != null && roll(99) >= beat_gap_pct) begin
          member_beat.valid  <= 1'b1;
          member_beat.job    <= JOB_W'(sending.job);
          member_beat.parent <= JOB_W'(sending.parent);
          member_beat.acc    <= ACC_W'(sending.acc);
          member_beat.data   <= sending.data[send_beat];
          member_beat.last   <= (send_beat == HOST_BEATS - 1);
        end else begin
          member_beat.valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot store model
  // ---------------------------------------------------------------------------
  task automatic store_release();
    if (store.rel) begin
      check(store.last, "a slot is released only with the last read");
      if (slot_owner[store.slot] != null) begin
        slot_owner[store.slot].slot_done = 1'b1;
        slot_owner[store.slot] = null;
      end else begin
        check(1'b0, $sformatf("slot %0d released while not held", store.slot));
      end
    end
  endtask

  `EU_UNIT_STORE(clk, rst_n, store, gnt_pct, planes[store.slot][store.beat], store_release();)

  // Plane loads of normal slots on the other share port
  int                load_slot;
  int                load_beat;
  bit                loading;
  logic [BEAT_W-1:0] load_expect[$];

  assign client[0].req   = loading && (load_beat < CW_BEATS);
  assign client[0].slot  = SLOT_W'(load_slot);
  assign client[0].plane = PLANE_HARD;
  assign client[0].beat  = BEAT_IDX_W'(load_beat);
  assign client[0].last  = (load_beat == LAST_BEAT);
  assign client[0].rel   = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      load_expect.delete();
    end else begin
      if (client[0].req && client[0].gnt) begin
        load_expect.push_back(planes[load_slot][load_beat]);
        load_beat <= load_beat + 1;
      end
      if (client[0].rvalid) begin
        check(load_expect.size() > 0 && client[0].rdata == load_expect.pop_front(), $sformatf(
              "plane load of slot %0d returns its own beats", load_slot));
      end
      if (loading && load_beat == CW_BEATS && load_expect.size() == 0) begin
        loading <= 1'b0;
      end else if (!loading && roll(99) < 2) begin
        loading   <= 1'b1;
        load_slot <= roll(LOAD_SLOTS - 1);
        load_beat <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read return timing
  // ---------------------------------------------------------------------------
  // The share passes a store beat to its client through one register. The
  // registered member_beat.ready falls only to hold a slot beat that came back
  // beside a member beat, so a fall must follow a cycle with a beat returned at
  // the eu_xor port and a member beat taken.
  bit                store_valid_before;
  logic [BEAT_W-1:0] store_data_before;
  bit                member_ready_before;
  bit                returned_beside;
  int                share_returns;
  int                beats_beside;
  int                ready_falls;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_valid_before  = 1'b0;
      member_ready_before = 1'b0;
      returned_beside     = 1'b0;
    end else begin
      if (store_valid_before || client[0].rvalid || client[1].rvalid) begin
        check(store_valid_before && (client[0].rvalid != client[1].rvalid) &&
                (client[0].rvalid ? client[0].rdata : client[1].rdata) == store_data_before,
              "a store beat reaches one share client a cycle later with its data");
        share_returns++;
      end

      if (member_ready_before && !member_beat.ready) begin
        check(returned_beside,
              "member_beat.ready falls only after a slot beat returned beside a member beat");
        ready_falls++;
      end

      store_valid_before  = store.rvalid;
      store_data_before   = store.rdata;
      returned_beside     = client[1].rvalid && member_beat.valid && member_beat.ready;
      beats_beside += int'(returned_beside);
      member_ready_before = member_beat.ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild events
  // ---------------------------------------------------------------------------
  function automatic rebuild_evt_e expected_final(mode_e mode);
    case (mode)
      MODE_NORMAL: return REBUILD_STREAMED;
      MODE_END, MODE_END_AT_REQ: return REBUILD_DROPPED;
      default: return REBUILD_FAILED;
    endcase
  endfunction

  always @(posedge clk) begin
    rebuild_c r;
    int job;
    if (!rst_n) begin
      rebuild.evt_ready <= 1'b0;
    end else begin
      if (rebuild.evt_valid && rebuild.evt_ready) begin
        job = int'(rebuild.evt_job);
        if (trace) begin
          $display("cycle %0d: event %s for job %0d", cycle, rebuild.evt_kind.name(), job);
        end
        if (!active.exists(job)) begin
          check(1'b0, $sformatf(
                "event %s for job %0d, which has no rebuild", rebuild.evt_kind.name(), job));
        end else begin
          r = active[job];
          if (rebuild.evt_kind == REBUILD_ABORT) begin
            check(r.failure_sent && !r.abort_seen && !r.final_seen, $sformatf(
                  "abort of job %0d once, after a failed member and before the end", job));
            r.abort_seen = 1'b1;
            end_members(job);
          end else begin
            finals_seen++;
            check(!r.final_seen, $sformatf("one end event for job %0d", job));
            check(rebuild.evt_kind == expected_final(r.mode), $sformatf(
                  "job %0d (mode %s) ends with %s, got %s",
                  job,
                  r.mode.name(),
                  expected_final(
                      r.mode
                  ).name(),
                  rebuild.evt_kind.name()
                  ));
            check(r.mode != MODE_FAIL || r.abort_seen, $sformatf(
                  "job %0d sent its abort before failing", job));
            check(live_members(job) == 0, $sformatf(
                  "job %0d ends with %0d of its members still in flight", job, live_members(job)));
            if (r.mode == MODE_NORMAL) begin
              check(r.next == r.dies.size(), $sformatf(
                    "job %0d requested %0d of its %0d members", job, r.next, r.dies.size()));
            end
            r.final_seen = 1'b1;
            retire(r);
          end
        end
      end
      rebuild.evt_ready <= (roll(99) < evt_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Result stream against the bench XOR
  // ---------------------------------------------------------------------------
  rebuild_c streaming;
  int       stream_beat;
  int       beat_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      res.ready <= 1'b0;
      streaming = null;
    end else begin
      if (res.valid && res.ready) begin
        if (res.hdr) begin
          check(streaming == null, "a header only between results");
          if (active.exists(int'(res.job))) begin
            streaming = active[int'(res.job)];
            check(streaming.mode == MODE_NORMAL && !streaming.stream_seen, $sformatf(
                  "result for job %0d (mode %s) expected once", res.job, streaming.mode.name()));
            check(streaming.next == streaming.dies.size(), $sformatf(
                  "result for job %0d only after all %0d members", res.job, streaming.dies.size()));
          end else begin
            check(1'b0, $sformatf("result for job %0d, which has no rebuild", res.job));
          end
          stream_beat = 0;
          beat_errors = 0;
        end else if (streaming != null) begin
          if (res.data != expected_beat(streaming, stream_beat)) begin
            beat_errors++;
            if (beat_errors == 1) begin
              check(
                  1'b0, $sformatf(
                  "job %0d rebuilt beat %0d differs from the member XOR", streaming.job, stream_beat
                  ));
            end
          end
          check(res.last == (stream_beat == HOST_BEATS - 1), $sformatf(
                "job %0d result last on beat 64 only (beat %0d)", streaming.job, stream_beat));
          stream_beat++;
          if (res.last) begin
            check(beat_errors == 0 && stream_beat == HOST_BEATS, $sformatf(
                  "job %0d rebuilt codeword of %0d members (%0d beats) matches",
                  streaming.job,
                  streaming.dies.size(),
                  stream_beat
                  ));
            streams_seen++;
            streaming.stream_seen = 1'b1;
            retire(streaming);
            streaming = null;
          end
        end
      end
      res.ready <= (roll(99) < res_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Event pulses and status
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      count_started += int'(evt.started);
      count_rebuilt += int'(evt.rebuilt);
      count_failed += int'(evt.failed);
      count_member += int'(evt.member);
      if (int'(stat.acc_busy) > NUM_ACC) begin
        check(1'b0, $sformatf("%0d accumulators busy of %0d", stat.acc_busy, NUM_ACC));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic reset_bench();
    rst_n = 1'b0;
    req_queue.delete();
    active.delete();
    live.delete();
    sections.delete();
    for (int s = 0; s < MAX_SLOTS; s++) begin
      slot_owner[s] = null;
    end
    for (int j = 0; j < MAX_JOBS; j++) begin
      job_used[j] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(input string phase);
    longint start;
    start = cycle;
    while ((active.size() > 0 || live.size() > 0) && cycle - start < WATCHDOG / 4) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(active.size() == 0, $sformatf("%s: %0d rebuilds left open", phase, active.size()));
    check(live.size() == 0, $sformatf("%s: %0d members left open", phase, live.size()));
    check(stat.acc_busy == '0, $sformatf("%s: accumulators returned", phase));
  endtask

  task automatic clear_counts();
    requests_sent       = 0;
    finals_seen         = 0;
    streams_seen        = 0;
    members_seen        = 0;
    count_started       = 0;
    count_rebuilt       = 0;
    count_failed        = 0;
    count_member        = 0;
    expect_streamed     = 0;
    expect_fail_events  = 0;
    head_drops_possible = 0;
  endtask

  task automatic check_counts(input string phase, input int rebuilds);
    $display("%s: %0d rebuilds, %0d streamed, %0d failed or dropped, %0d members, cycle %0d",
             phase, rebuilds, streams_seen, count_failed, members_seen, cycle);
    check(requests_sent == rebuilds && finals_seen == rebuilds, $sformatf(
          "%s: %0d requests and %0d end events for %0d rebuilds",
          phase,
          requests_sent,
          finals_seen,
          rebuilds
          ));
    check(streams_seen == expect_streamed && count_rebuilt == expect_streamed, $sformatf(
          "%s: %0d streams and %0d rebuilt pulses, %0d expected",
          phase,
          streams_seen,
          count_rebuilt,
          expect_streamed
          ));
    check(count_failed == expect_fail_events, $sformatf(
          "%s: %0d failed pulses, %0d expected", phase, count_failed, expect_fail_events));
    check(count_member == members_seen, $sformatf(
          "%s: %0d member pulses for %0d member requests", phase, count_member, members_seen));
    check(count_started <= rebuilds && count_started >= rebuilds - head_drops_possible, $sformatf(
          "%s: %0d started pulses for %0d rebuilds, %0d may drop at the head",
          phase,
          count_started,
          rebuilds,
          head_drops_possible
          ));
  endtask

  function automatic mode_e random_mode();
    int pick;
    pick = roll(99);
    if (pick < 45) return MODE_NORMAL;
    if (pick < 65) return MODE_FAIL;
    if (pick < 80) return MODE_END;
    if (pick < 88) return MODE_END_AT_REQ;
    return MODE_BAD;
  endfunction

  initial begin
    int rebuilds;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    trace           = $test$plusargs("TRACE");
    cycle           = 0;
    passed          = 0;
    failed          = 0;
    printed         = 0;
    next_member_job = MEMBER_JOB_FIRST;
    strays_left     = 0;
    strays_sent     = 0;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      for (int b = 0; b < CW_BEATS; b++) begin
        planes[s][b] = random_beat();
      end
    end
    set_groups();
    req_ready_pct = 100;
    evt_ready_pct = 100;
    res_ready_pct = 100;
    gnt_pct       = 100;
    beat_gap_pct  = 0;
    delay_max     = 40;
    clear_counts();
    reset_bench();

    // Every mode once, ready handshakes
    queue_rebuild(MODE_NORMAL);
    queue_rebuild(MODE_FAIL);
    queue_rebuild(MODE_END);
    queue_rebuild(MODE_END_AT_REQ);
    queue_rebuild(MODE_BAD);
    wait_idle("one of each");
    check_counts("one of each", 5);

    // Bursts of queued rebuilds with random handshakes
    req_ready_pct = 70;
    evt_ready_pct = 60;
    res_ready_pct = 70;
    gnt_pct       = 60;
    beat_gap_pct  = 20;
    delay_max     = 200;
    clear_counts();
    rebuilds = 0;
    for (int burst = 0; burst < 12; burst++) begin
      for (int k = 0; k < 6; k++) begin
        queue_rebuild(random_mode());
        rebuilds++;
      end
      repeat (roll(3000)) @(posedge clk);
    end
    wait_idle("random bursts");
    check_counts("random bursts", rebuilds);

    // Back-to-back rebuilds of ending parents and full ones on few accumulators
    clear_counts();
    rebuilds = 0;
    for (int k = 0; k < 16; k++) begin
      queue_rebuild((k % 2 == 0) ? MODE_END : MODE_NORMAL);
      rebuilds++;
    end
    wait_idle("ended then full");
    check_counts("ended then full", rebuilds);

    // Sections of other parents in the middle of running rebuilds
    clear_counts();
    rebuilds    = 0;
    strays_left = 6;
    strays_sent = 0;
    while (strays_left > 0 && rebuilds < 40) begin
      queue_rebuild(MODE_NORMAL);
      rebuilds++;
      wait_idle("stray sections");
    end
    strays_left = 0;
    check_counts("stray sections", rebuilds);
    check(strays_sent == 6, $sformatf(
          "%0d stray sections sent in %0d rebuilds", strays_sent, rebuilds));

    // Reset with rebuilds under way, then a clean run
    for (int k = 0; k < 4; k++) begin
      queue_rebuild(MODE_NORMAL);
    end
    repeat (600) @(posedge clk);
    clear_counts();
    reset_bench();
    check(stat.acc_busy == '0 && !rebuild.evt_valid && !member.req_valid && !res.valid,
          "reset returns every accumulator and output to idle");
    rebuilds = 0;
    for (int k = 0; k < 6; k++) begin
      queue_rebuild(random_mode());
      rebuilds++;
    end
    wait_idle("after reset");
    check_counts("after reset", rebuilds);

    $display("read returns: %0d share beats, %0d slot beats beside a member beat, %0d ready falls",
             share_returns, beats_beside, ready_falls);
    check(share_returns > 0, "share beats checked");
    check(ready_falls > 0, "member_beat.ready fell beside a returned slot beat");

    $display("tb_xor NUM_ACC=%0d NUM_JOBS=%0d seed %0d, %0d cycles", NUM_ACC, NUM_JOBS, seed,
             cycle);
    `EU_UNIT_SUMMARY("tb_xor", passed, failed)
  end
  // verilator lint_on MULTIDRIVENPROC
  // verilator lint_on BLKSEQ

endmodule
