// =============================================================================
// tb_patrol.sv : eu_patrol and eu_rec_arb against cursor models
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_patrol #(
    parameter int          NUM_CURSORS = 8,
    parameter int          NUM_DIES    = 64,
    parameter int unsigned SEED        = 1
);
  import eu_pkg::*;

  localparam longint WATCHDOG = 64'd3_000_000;
  localparam int PASS_CYCLES = 400_000;
  localparam int DRAIN_CYCLES = 2_000;
  localparam int PRINT_MAX = 20;

  typedef struct {
    int             cursor;
    int             die;
    patrol_result_e result;
    longint         due;
  } report_t;

  typedef struct {
    int die;
    int block;
    int count;
  } write_t;

  typedef struct {
    bit active;
    int entry;
    int page;
    int cw;
    bit marked;
    int count;
    bit inflight;
  } cursor_model_t;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  eu_patrol_cfg_t  cfg;
  eu_patrol_evt_t  evt;
  eu_patrol_stat_t stat;
  longint          cycle;
  int              passed;
  int              failed;
  int              printed;
  int unsigned     rng;

  eu_patrol_if patrol ();
  eu_rec_if fw_rec ();
  eu_rec_if patrol_rec ();
  eu_rec_if server ();

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  eu_patrol #(
      .NUM_CURSORS(NUM_CURSORS),
      .NUM_DIES   (NUM_DIES)
  ) u_patrol (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .seq  (patrol),
      .rec  (patrol_rec),
      .evt  (evt),
      .stat (stat)
  );

  eu_rec_arb u_rec_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (fw_rec),
      .second(patrol_rec),
      .server(server)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  function automatic int rand_below(int limit);
    return int'(next_rand() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_rand() % 100) < percent;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < PRINT_MAX) begin
        $display("FAIL cycle %0d: %s", cycle, what);
        printed++;
      end
    end
  endtask

  function automatic eu_record_t record_image(int die, int block);
    return eu_record_t'(32'h9e37_79b9 * 32'(die * 65536 + block + 1));
  endfunction

  `EU_UNIT_CLOCK(clk)

  `EU_UNIT_WATCHDOG(clk, cycle, WATCHDOG, passed, failed,
                    $sformatf("tb_patrol watchdog at cycle %0d", cycle))

  // ---------------------------------------------------------------------------
  // Scenario controls
  // ---------------------------------------------------------------------------
  int                           list_die         [PATROL_LIST];
  int                           list_block       [PATROL_LIST];
  int                           length;
  int                           pages;
  int                           err_pct;
  int                           lost_pct;
  int                           skip_pct;
  int                           bad_page_mod;
  int                           idle_pct;
  int                           ready_pct;
  int                           refuse_pct;
  int                           rec_ready_pct;
  int                           fw_pct;
  int                           delay_max;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  cursor_model_t                model            [MAX_CURSORS];
  int                           pool             [          $];
  int                           taken;
  bit                           stopped;
  bit                           pass_open;
  report_t                      reports          [          $];
  write_t                       writes_due       [          $];
  bit                           die_busy         [   MAX_DIES];
  logic          [MAX_DIES-1:0] idle_bits;
  int                           reads_seen;
  int                           writes_seen;
  int                           writes_handed;
  int                           evt_reads;
  int                           evt_writes;
  int                           evt_passes;
  int                           fires_after_stop;
  int                           refusals;
  bit                           refuse_bit;
  cursor_model_t                parked           [MAX_CURSORS];
  int                           parked_pool      [          $];
  int                           last_next;
  bit                           was_busy;

  longint                       answer_due;
  rec_op_e                      answer_op;
  eu_record_t                   answer_record;
  bit                           fw_waiting;
  eu_record_t                   fw_expect;
  int                           fw_answers;

  function automatic int pages_of(int value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic bit quiet();
    bit idle_cursors;
    idle_cursors = 1'b1;
    for (int c = 0; c < NUM_CURSORS; c++) begin
      idle_cursors &= !model[c].active;
    end
    return idle_cursors && (pool.size() == 0) && (stopped || (taken == length)) &&
        (writes_due.size() == writes_handed - writes_seen) && (reports.size() == 0);
  endfunction

  // Result of one read, from the block profile of the scenario
  function automatic patrol_result_e choose(int entry, int page);
    if (chance(skip_pct)) begin
      return PATROL_SKIP;
    end
    if (chance(lost_pct)) begin
      return PATROL_LOST;
    end
    if ((bad_page_mod != 0) && (((page + entry) % bad_page_mod) == 0)) begin
      return PATROL_ERRORS;
    end
    return chance(err_pct) ? PATROL_ERRORS : PATROL_CLEAN;
  endfunction

  // The model cursor takes the result of its read
  task automatic apply(int c, patrol_result_e result);
    cursor_model_t m;
    m          = model[c];
    m.inflight = 1'b0;
    case (result)
      PATROL_CLEAN, PATROL_ERRORS: begin
        m.marked |= (result == PATROL_ERRORS);
        if (m.cw == 3) begin
          if (m.marked && (m.count < 4095)) begin
            m.count++;
          end
          m.marked = 1'b0;
          m.cw     = 0;
          m.page++;
          if (m.page == pages_of(pages)) begin
            writes_due.push_back('{die: list_die[m.entry], block: list_block[m.entry],
                                 count: m.count});
            m.active = 1'b0;
          end
        end else begin
          m.cw++;
        end
        if (stopped) begin
          m.active = 1'b0;
        end
      end
      PATROL_LOST: begin
        if (stopped) begin
          m.active = 1'b0;
        end
      end
      default: m.active = 1'b0;
    endcase
    model[c] = m;
  endtask

  // ---------------------------------------------------------------------------
  // eu_seq side model
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        patrol.req_ready <= 1'b0;
        refuse_bit <= 1'b0;
        patrol.rpt_valid <= 1'b0;
        patrol.rpt_cursor <= '0;
        patrol.rpt_result <= PATROL_CLEAN;
        patrol.die_idle <= '0;
        idle_bits = '0;
      end else begin
        // Entries taken since the last cycle join the pool in list order
        check(!was_busy || (int'(stat.next) >= last_next), $sformatf(
              "stat.next went back from %0d to %0d", last_next, stat.next));
        last_next = int'(stat.next);
        was_busy  = stat.busy;
        while (stat.busy && pass_open && !stopped && (taken < int'(stat.next))) begin
          if (list_die[taken] < NUM_DIES) begin
            pool.push_back(taken);
          end
          taken++;
        end

        // Request in this cycle. A cursor left without a block by a stop can
        // still have its held request taken, from the state it had then.
        if (patrol.req_valid && patrol.req_ready) begin
          int c;
          int die;
          c   = int'(patrol.req_cursor);
          die = int'(patrol.req_die);
          if (stopped && !model[c].active) begin
            if (parked[c].active) begin
              model[c]  = parked[c];
              parked[c] = '{default: 0};
            end else begin
              pool = parked_pool;
            end
          end
          check(c < NUM_CURSORS, $sformatf("cursor %0d out of range", c));
          check(!model[c].inflight, $sformatf("cursor %0d has a read in flight", c));

          // A cursor without a block starts the next pool entry it holds
          if (!model[c].active) begin
            int found;
            found = -1;
            foreach (pool[i]) begin
              if ((found < 0) && (list_die[pool[i]] == die) &&
                  (list_block[pool[i]] == int'(patrol.req_block))) begin
                found = i;
              end
            end
            check(found >= 0, $sformatf(
                  "cursor %0d starts die %0d block %0d, not a taken entry", c, die, patrol.req_block
                  ));
            if (found >= 0) begin
              model[c] = '{
                  active: 1'b1,
                  entry: pool[found],
                  page: 0,
                  cw: 0,
                  marked: 1'b0,
                  count: 0,
                  inflight: 1'b0
              };
              pool.delete(found);
            end
          end
          check(
              (list_die[model[c].entry] == die) &&
                (list_block[model[c].entry] == int'(patrol.req_block)) &&
                (model[c].page == int'(patrol.req_page)) && (model[c].cw == int'(patrol.req_cw)),
              $sformatf(
              "cursor %0d read die %0d block %0d page %0d cw %0d, expected die %0d block %0d page %0d cw %0d",
              c,
              die,
              patrol.req_block,
              patrol.req_page,
              patrol.req_cw,
              list_die[model[c].entry],
              list_block[model[c].entry],
              model[c].page,
              model[c].cw
              ));
          if (patrol.req_refused) begin
            refusals++;
            if (stopped) begin
              model[c].active = 1'b0;
            end
          end else begin
            reads_seen++;
            if (stopped) begin
              fires_after_stop++;
            end
            check(!die_busy[die], $sformatf("second patrol read on die %0d", die));
            model[c].inflight = 1'b1;
            die_busy[die]     = 1'b1;
            reports.push_back('{cursor: c, die: die,
                              result: choose(model[c].entry, model[c].page),
                              due: cycle + 1 + longint'(rand_below(delay_max))});
          end
          if (stopped) begin
            pool.delete();
          end
        end

        // One result a cycle, the oldest that is due
        patrol.rpt_valid <= 1'b0;
        begin
          int due_idx;
          due_idx = -1;
          foreach (reports[i]) begin
            if ((due_idx < 0) && (reports[i].due <= cycle)) begin
              due_idx = i;
            end
          end
          if (due_idx >= 0) begin
            patrol.rpt_valid  <= 1'b1;
            patrol.rpt_cursor <= CURSOR_W'(reports[due_idx].cursor);
            patrol.rpt_result <= reports[due_idx].result;
            die_busy[reports[due_idx].die] = 1'b0;
            apply(reports[due_idx].cursor, reports[due_idx].result);
            reports.delete(due_idx);
          end
        end

        // Idle dies change a few at a time
        for (int d = 0; d < MAX_DIES; d++) begin
          if (chance(8)) begin
            idle_bits[d] = (d < NUM_DIES) && chance(idle_pct);
          end
        end
        patrol.die_idle <= idle_bits;
        patrol.req_ready <= chance(ready_pct);
        refuse_bit <= chance(refuse_pct);
      end
    end
  end

  // A request is refused at random, or when DIE_IDLE shows its die busy
  always_comb begin
    patrol.req_refused = refuse_bit || !patrol.die_idle[patrol.req_die];
  end

  // ---------------------------------------------------------------------------
  // Record port model and firmware client
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        server.req_ready  <= 1'b0;
        server.rsp_valid  <= 1'b0;
        server.rsp_id     <= '0;
        server.rsp_op     <= REC_LOOKUP;
        server.rsp_record <= '0;
        server.rsp_err    <= 1'b0;
        fw_rec.req_valid  <= 1'b0;
        fw_rec.req_op     <= REC_FW_READ;
        fw_rec.req_id     <= '0;
        fw_rec.req_die    <= '0;
        fw_rec.req_block  <= '0;
        fw_rec.req_record <= '0;
        answer_due = -1;
        fw_waiting = 1'b0;
      end else begin
        check(!patrol_rec.rsp_valid, "response routed to patrol");
        writes_handed += int'(patrol_rec.req_valid && patrol_rec.req_ready);

        // Operations taken by the server
        if (server.req_valid && server.req_ready) begin
          if (server.req_op == REC_SET_PATROL) begin
            int found;
            check(server.req_id[JOB_W-1], "patrol write without its route bit");
            check(
                server.req_record.detected && (server.req_record.best_retry == '0) &&
                  (server.req_record.llr_field == '0) && (server.req_record.reserved == '0),
                "patrol record fields");
            found = -1;
            foreach (writes_due[i]) begin
              if ((found < 0) && (writes_due[i].die == int'(server.req_die)) &&
                  (writes_due[i].block == int'(server.req_block))) begin
                found = i;
              end
            end
            check(found >= 0, $sformatf(
                  "unexpected patrol write die %0d block %0d", server.req_die, server.req_block));
            if (found >= 0) begin
              check(writes_due[found].count == int'(server.req_record.error_pages), $sformatf(
                    "die %0d block %0d error pages %0d, expected %0d",
                    server.req_die,
                    server.req_block,
                    server.req_record.error_pages,
                    writes_due[found].count
                    ));
              writes_due.delete(found);
            end
            writes_seen++;
          end else begin
            check(!server.req_id[JOB_W-1], "firmware operation with the route bit");
            if ((server.req_op == REC_FW_READ) || (server.req_op == REC_FLUSH)) begin
              answer_due = cycle + 3 + longint'(rand_below(40));
              answer_op = server.req_op;
              answer_record = (server.req_op == REC_FLUSH) ? '0 :
                  record_image(int'(server.req_die), int'(server.req_block));
            end
          end
        end
        server.req_ready <= chance(rec_ready_pct);

        // One firmware command at a time, as the register block issues them
        server.rsp_valid <= 1'b0;
        if ((answer_due >= 0) && (answer_due <= cycle)) begin
          server.rsp_valid  <= 1'b1;
          server.rsp_id     <= '0;
          server.rsp_op     <= answer_op;
          server.rsp_record <= answer_record;
          server.rsp_err    <= answer_record[0];
          answer_due = -1;
        end

        if (fw_rec.rsp_valid) begin
          check(
              fw_waiting && (fw_rec.rsp_op == fw_rec.req_op) && (fw_rec.rsp_id == '0) &&
                (fw_rec.rsp_record == fw_expect) && (fw_rec.rsp_err == fw_expect[0]),
              "firmware answer");
          fw_waiting = 1'b0;
          fw_answers++;
        end

        if (fw_rec.req_valid && fw_rec.req_ready) begin
          fw_waiting = (fw_rec.req_op == REC_FW_READ) || (fw_rec.req_op == REC_FLUSH);
          fw_expect = (fw_rec.req_op == REC_FLUSH) ? '0 :
              record_image(int'(fw_rec.req_die), int'(fw_rec.req_block));
          fw_rec.req_valid <= 1'b0;
        end else if (!fw_rec.req_valid && !fw_waiting && chance(fw_pct)) begin
          rec_op_e op;
          case (next_rand() % 4)
            0:       op = REC_FW_WRITE;
            1:       op = REC_RESET;
            2:       op = REC_FLUSH;
            default: op = REC_FW_READ;
          endcase
          fw_rec.req_valid  <= 1'b1;
          fw_rec.req_op     <= op;
          fw_rec.req_die    <= DIE_W'(next_rand());
          fw_rec.req_block  <= BLOCK_W'(next_rand());
          fw_rec.req_record <= eu_record_t'(next_rand());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        evt_reads += int'(evt.read);
        evt_writes += int'(evt.block_done);
        if (evt.pass_done) begin
          evt_passes++;
          check(quiet(), "pass ended while the model still has work");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic set_defaults();
    err_pct       = 10;
    lost_pct      = 5;
    skip_pct      = 1;
    bad_page_mod  = 5;
    idle_pct      = 70;
    ready_pct     = 60;
    refuse_pct    = 10;
    rec_ready_pct = 50;
    fw_pct        = 5;
    delay_max     = 20;
  endtask

  task automatic fill_list(int entries, int dies_used);
    int used[int];
    for (int i = 0; i < PATROL_LIST; i++) begin
      int key;
      do begin
        list_die[i]   = int'(next_rand() % dies_used);
        list_block[i] = int'(next_rand() % 65536);
        key           = list_die[i] * 65536 + list_block[i];
      end while (used.exists(
          key
      ));
      used[key] = 1;
      cfg.list[i].die   <= DIE_W'(list_die[i]);
      cfg.list[i].block <= BLOCK_W'(list_block[i]);
    end
    length = entries;
    cfg.length <= (LIST_IDX_W + 1)'(entries);
  endtask

  task automatic pulse_start();
    @(posedge clk);
    cfg.start <= 1'b1;
    pass_open = 1'b1;
    stopped   = 1'b0;
    taken     = 0;
    last_next = 0;
    @(posedge clk);
    cfg.start <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic pulse_stop();
    @(posedge clk);
    cfg.stop <= 1'b1;
    @(posedge clk);
    cfg.stop <= 1'b0;
    stopped     = 1'b1;
    parked_pool = pool;
    pool.delete();
    for (int c = 0; c < NUM_CURSORS; c++) begin
      parked[c] = '{default: 0};
      if (!model[c].inflight) begin
        parked[c]       = model[c];
        model[c].active = 1'b0;
      end
    end
  endtask

  // Waits for the end of the pass and checks the totals. A record write leaves
  // a cursor when the arbiter takes it, so a pass can end while its last
  // writes are still held there on their way to the server.
  task automatic finish_pass(string name, int passes_before, int start_reads, int start_writes);
    int waited;
    waited = 0;
    while (stat.busy && (waited < PASS_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    check(!stat.busy, $sformatf("%s: pass did not end within %0d cycles", name, PASS_CYCLES));
    repeat (4) @(posedge clk);
    check(quiet(), $sformatf(
          "%s: model not quiet at pass end (%0d writes owed, pool %0d)",
          name,
          writes_due.size(),
          pool.size()
          ));
    check(int'(stat.passes) == passes_before + 1, $sformatf(
          "%s: passes %0d, expected %0d", name, stat.passes, passes_before + 1));
    check(evt_passes == passes_before + 1, $sformatf("%s: %0d pass events", name, evt_passes));
    check(evt_reads == reads_seen, $sformatf(
          "%s: %0d read events for %0d reads", name, evt_reads, reads_seen));
    check(evt_writes == writes_handed, $sformatf(
          "%s: %0d write events for %0d writes", name, evt_writes, writes_handed));
    check(int'(stat.next) == length, $sformatf("%s: next %0d, length %0d", name, stat.next, length
          ));
    $display("%s: %0d reads, %0d writes, %0d cycles", name, reads_seen - start_reads,
             writes_seen - start_writes, waited);
    pass_open = 1'b0;
  endtask

  task automatic run_pass(string name, int entries, int dies_used, int page_count);
    int passes_before;
    int start_reads;
    int start_writes;
    passes_before = int'(stat.passes);
    start_reads   = reads_seen;
    start_writes  = writes_seen;
    fill_list(entries, dies_used);
    pages = page_count;
    cfg.pages <= (PAGE_W + 1)'(page_count);
    pulse_start();
    finish_pass(name, passes_before, start_reads, start_writes);
  endtask

  initial begin
    rng              = SEED;
    passed           = 0;
    failed           = 0;
    printed          = 0;
    cycle            = 0;
    reads_seen       = 0;
    writes_seen      = 0;
    writes_handed    = 0;
    evt_reads        = 0;
    evt_writes       = 0;
    evt_passes       = 0;
    fires_after_stop = 0;
    refusals         = 0;
    fw_answers       = 0;
    pass_open        = 1'b0;
    stopped          = 1'b0;
    taken            = 0;
    last_next        = 0;
    was_busy         = 1'b0;
    length           = 0;
    pages            = 1;
    for (int d = 0; d < MAX_DIES; d++) begin
      die_busy[d] = 1'b0;
    end
    for (int c = 0; c < MAX_CURSORS; c++) begin
      model[c] = '{
          active: 1'b0,
          entry: 0,
          page: 0,
          cw: 0,
          marked: 1'b0,
          count: 0,
          inflight: 1'b0
      };
    end
    set_defaults();
    cfg   = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(!stat.busy && (stat.passes == '0), "state after reset");

    // Mixed results over many dies
    run_pass("mixed", 24, NUM_DIES, 3);

    // Every entry on four dies, so cursors contend for them
    err_pct = 30;
    run_pass("four dies", PATROL_LIST, 4, 2);

    // One die, pages with every codeword in error
    err_pct      = 0;
    bad_page_mod = 2;
    run_pass("one die", 6, 1, 4);

    // A page count of zero reads one page
    set_defaults();
    run_pass("zero pages", 10, NUM_DIES, 0);

    // An empty list ends at once
    run_pass("empty list", 0, NUM_DIES, 1);

    // Entries on dies of the large build only
    run_pass("absent dies", 30, MAX_DIES, 2);

    // Busy dies and a slow sequencer
    idle_pct  = 25;
    ready_pct = 20;
    delay_max = 60;
    run_pass("slow", 16, 8, 2);

    // A start while a pass runs is ignored
    set_defaults();
    begin
      int passes_before;
      int start_reads;
      int start_writes;
      passes_before = int'(stat.passes);
      start_reads   = reads_seen;
      start_writes  = writes_seen;
      fill_list(20, NUM_DIES);
      pages = 2;
      cfg.pages <= 13'd2;
      pulse_start();
      repeat (300) @(posedge clk);
      check(stat.busy, "restart: pass ended early");
      cfg.start <= 1'b1;
      @(posedge clk);
      cfg.start <= 1'b0;
      finish_pass("restart", passes_before, start_reads, start_writes);
    end

    // A start with a stop in the same cycle begins a pass
    begin
      int passes_before;
      int start_reads;
      int start_writes;
      passes_before = int'(stat.passes);
      start_reads   = reads_seen;
      start_writes  = writes_seen;
      fill_list(8, NUM_DIES);
      pages = 1;
      cfg.pages <= 13'd1;
      @(posedge clk);
      cfg.start <= 1'b1;
      cfg.stop  <= 1'b1;
      pass_open = 1'b1;
      stopped   = 1'b0;
      taken     = 0;
      last_next = 0;
      @(posedge clk);
      cfg.start <= 1'b0;
      cfg.stop  <= 1'b0;
      repeat (2) @(posedge clk);
      finish_pass("start and stop", passes_before, start_reads, start_writes);
    end

    // A stop ends the pass after the reads in flight
    begin
      int passes_before;
      int start_reads;
      int start_writes;
      passes_before    = int'(stat.passes);
      start_reads      = reads_seen;
      start_writes     = writes_seen;
      fires_after_stop = 0;
      fill_list(PATROL_LIST, NUM_DIES);
      pages = 3;
      cfg.pages <= 13'd3;
      pulse_start();
      repeat (400) @(posedge clk);
      pulse_stop();
      check(int'(stat.next) < PATROL_LIST, "stop: every entry was taken before the stop");
      finish_pass("stop", passes_before, start_reads, start_writes);
      check(fires_after_stop <= 1, $sformatf("stop: %0d reads after the stop", fires_after_stop));
    end

    // Count held at 4,095 on a block of 4,096 pages in error
    err_pct      = 100;
    lost_pct     = 0;
    skip_pct     = 0;
    bad_page_mod = 0;
    idle_pct     = 100;
    ready_pct    = 100;
    delay_max    = 2;
    fw_pct       = 0;
    run_pass("saturate", 1, NUM_DIES, 4096);

    // Drain the firmware operations
    fw_pct = 0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(!fw_waiting, "firmware answer missing");
    check(!fw_rec.req_valid, "firmware operation still waiting");
    check(writes_due.size() == 0 && writes_seen == writes_handed, $sformatf(
          "%0d record writes owed, %0d handed to the arbiter and %0d seen by the server",
          writes_due.size(),
          writes_handed,
          writes_seen
          ));
    $display("firmware answers %0d, patrol refusals %0d", fw_answers, refusals);
    check(refusals > 0, "no patrol request refused");

    `EU_UNIT_SUMMARY("tb_patrol", passed, failed)
  end

endmodule
