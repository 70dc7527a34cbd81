// =============================================================================
// tb_llr.sv : eu_llr and eu_bulk_share against a slot store model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"
`include "dv/unit/lib/eu_unit_store.svh"

module tb_llr #(
    parameter int unsigned SEED   = 1,
    parameter int          NUM_MS = 2
);
  import eu_pkg::*;

  localparam longint WATCHDOG = 64'd2_000_000;
  localparam int SOFT_FIRST = 48;
  localparam int SOFT_SLOTS = 8;
  localparam int PLANES = 3;
  localparam int CODEWORDS = 60;
  localparam int LOADS = 40;
  localparam int TABLE_CHOICES = 4;
  localparam int BURST_CODEWORDS = 4;
  localparam int PRINT_MAX = 20;

  typedef logic [LLR_CODES-1:0][LLR_W-1:0] table_t;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic           clk;
  logic           rst_n;
  eu_llr_tables_t tables;
  longint         cycle;
  int             passed;
  int             failed;
  int             printed;
  int             started;
  int             finished;
  int             releases;
  int             loads_done;

  eu_ms_dispatch_if dispatch ();
  eu_slot_rd_if client[2] ();
  eu_slot_rd_if store ();
  eu_llr_if link[NUM_MS] ();

  // Slot store contents, planes 0 to 2 of every slot
  logic [BEAT_W-1:0] planes     [MAX_SLOTS][PLANES][CW_BEATS];

  // Store model controls
  int                gnt_pct;
  int                ready_pct;
  int                decode_max;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  eu_llr #(
      .NUM_MS(NUM_MS)
  ) u_llr (
      .clk     (clk),
      .rst_n   (rst_n),
      .tables  (tables),
      .dispatch(dispatch),
      .bulk_rd (client[1]),
      .llr     (link)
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
  // Clock and checks
  // ---------------------------------------------------------------------------
  `EU_UNIT_CLOCK(clk)

  `EU_UNIT_WATCHDOG(clk, cycle, WATCHDOG, passed, failed, $sformatf(
                    "tb_llr watchdog at cycle %0d: %0d started, %0d finished, %0d released, %0d loads",
                    cycle, started, finished, releases, loads_done))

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

  // ---------------------------------------------------------------------------
  // Slot store model
  // ---------------------------------------------------------------------------
  // Each read taken is tagged with its plane when eu_llr reads it, or -1 for
  // a plane load, so the LLR beat cycles follow from the store returns alone.
  // The ring holds more tags than the store keeps reads open.
  localparam int READ_TAGS = 8;

  int store_reader[READ_TAGS];
  int reads_taken;

  // verilator lint_off BLKSEQ
  `EU_UNIT_STORE(clk, rst_n, store, gnt_pct, planes[store.slot][store.plane][store.beat], begin
                 store_reader[reads_taken%READ_TAGS] = (int'(store.slot) >= SOFT_FIRST) ?
                     int'(store.plane) : -1;
                 reads_taken++;
                 end)
  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Plane-load reader on the other share port
  // ---------------------------------------------------------------------------
  int                load_slot;
  int                load_beat;
  int                load_return;
  bit                loading;
  logic [BEAT_W-1:0] load_expect [$];

  assign client[0].req   = loading && (load_beat < CW_BEATS);
  assign client[0].slot  = SLOT_W'(load_slot);
  assign client[0].plane = PLANE_HARD;
  assign client[0].beat  = BEAT_IDX_W'(load_beat);
  assign client[0].last  = (load_beat == LAST_BEAT);
  assign client[0].rel   = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (client[0].req && client[0].gnt) begin
        load_expect.push_back(planes[load_slot][PLANE_HARD][load_beat]);
        load_beat <= load_beat + 1;
      end
      if (client[0].rvalid) begin
        check(load_expect.size() > 0 && client[0].rdata == load_expect.pop_front(), $sformatf(
              "plane load of slot %0d returns its own beats", load_slot));
        load_return <= load_return + 1;
      end
      if (loading && load_return == CW_BEATS) begin
        loading    <= 1'b0;
        loads_done <= loads_done + 1;
      end else if (!loading && loads_done < LOADS && $urandom_range(99) < 10) begin
        loading     <= 1'b1;
        load_slot   <= $urandom_range(SOFT_FIRST - 1);
        load_beat   <= 0;
        load_return <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft codewords: dispatch, expected LLRs and slot release
  // ---------------------------------------------------------------------------
  // The monitors keep their state in blocking writes at the rising edge, so a
  // beat and the release before it are seen in the order they happened.
  // verilator lint_off BLKSEQ
  typedef struct {
    int     job;
    int     slot;
    int     sel;
    table_t used;
  } cw_t;

  cw_t    sent          [         $];
  cw_t    streaming     [    NUM_MS];
  bit     in_stream     [    NUM_MS];
  int     next_beat     [    NUM_MS];
  bit     slot_busy     [SOFT_SLOTS];
  bit     slot_released [SOFT_SLOTS];
  longint last_end;
  longint idle_since    [    NUM_MS];
  longint stream_first  [    NUM_MS];
  longint stream_cycles [         $];
  bit     table_written;

  // Entry of -16 is used as -15
  function automatic logic [LLR_W-1:0] expected_llr(table_t used, logic [SLOT_W-1:0] slot, int beat,
                                                    int lane);
    logic [2:0] code;
    if (beat == LAST_BEAT && lane >= BEAT_W / 2) begin
      return '0;
    end
    code = {planes[slot][2][beat][lane], planes[slot][1][beat][lane], planes[slot][0][beat][lane]};
    return (used[code] == 5'h10) ? 5'h11 : used[code];
  endfunction

  function automatic table_t random_table();
    table_t result;
    for (int code = 0; code < LLR_CODES; code++) begin
      result[code] = ($urandom_range(5) == 0) ? 5'h10 : 5'($urandom);
    end
    return result;
  endfunction

  logic [NUM_MS-1:0] link_idle;
  for (genvar m = 0; m < NUM_MS; m++) begin : g_idle
    assign link_idle[m] = link[m].idle;
  end

  // Decoder models on the LLR links
  for (genvar m = 0; m < NUM_MS; m++) begin : g_ms
    int   busy_left;
    bit   idle_q;
    logic ready_roll;

    assign link[m].idle  = idle_q;
    assign link[m].ready = ready_roll;

    always @(posedge clk) ready_roll <= ($urandom_range(99) < ready_pct);

    always @(posedge clk) begin
      if (!rst_n) begin
        idle_q    <= 1'b1;
        busy_left <= 0;
        in_stream[m]  = 1'b0;
        next_beat[m]  = 0;
        idle_since[m] = 0;
      end else begin
        if (link[m].valid && link[m].ready) begin
          if (!in_stream[m]) begin
            check(idle_q, $sformatf("codeword sent to decoder %0d only while it is idle", m));
            for (int lower = 0; lower < m; lower++) begin
              check(!(link_idle[lower] && idle_since[lower] <= last_end), $sformatf(
                    "decoder %0d took a codeword while decoder %0d was idle", m, lower));
            end
            check(sent.size() > 0, "a first beat follows a dispatch");
            if (sent.size() > 0) begin
              streaming[m]      = sent.pop_front();
              streaming[m].used = tables[streaming[m].sel];
            end
            check(int'(link[m].job) == streaming[m].job, $sformatf(
                  "decoder %0d gets job %0d in arrival order", m, streaming[m].job));
            in_stream[m]    = 1'b1;
            next_beat[m]    = 0;
            stream_first[m] = cycle;
            idle_q <= 1'b0;
            started++;
          end
          begin
            bit ok;
            ok = (int'(link[m].beat) == next_beat[m]) && (int'(link[m].job) == streaming[m].job) &&
                (link[m].last == (next_beat[m] == LAST_BEAT));
            for (int lane = 0; lane < BEAT_W; lane++) begin
              ok &= link[m].llr[lane] ==
                  expected_llr(streaming[m].used, SLOT_W'(streaming[m].slot), next_beat[m], lane);
            end
            check(ok, $sformatf(
                  "job %0d beat %0d on decoder %0d: index, last and 512 LLRs",
                  streaming[m].job,
                  next_beat[m],
                  m
                  ));
          end
          if (next_beat[m] == LAST_BEAT) begin
            check(slot_released[streaming[m].slot-SOFT_FIRST], $sformatf(
                  "slot %0d released before the last LLR beat of job %0d",
                  streaming[m].slot,
                  streaming[m].job
                  ));
            slot_released[streaming[m].slot-SOFT_FIRST] = 1'b0;
            slot_busy[streaming[m].slot-SOFT_FIRST]     = 1'b0;
            in_stream[m]                                = 1'b0;
            last_end                                    = cycle;
            stream_cycles.push_back(cycle - stream_first[m]);
            busy_left <= 1 + $urandom_range(decode_max);
            finished++;
          end
          next_beat[m]++;
        end
        if (!idle_q && !in_stream[m] && busy_left > 0) begin
          busy_left <= busy_left - 1;
          if (busy_left == 1) begin
            idle_q <= 1'b1;
            idle_since[m] = cycle + 1;
          end
        end
      end
    end
  end

  // Table of the streaming job, and one other, written at beat 30
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < LLR_TABLES; t++) begin
        tables[t] <= random_table();
      end
    end else begin
      for (int m = 0; m < NUM_MS; m++) begin
        if (in_stream[m] && next_beat[m] == 30 && $urandom_range(1) == 0) begin
          tables[streaming[m].sel] <= random_table();
          tables[$urandom_range(LLR_TABLES-1)] <= random_table();
          table_written = 1'b1;
        end
      end
    end
  end

  // Reads of eu_llr: beat b of planes 0, 1 and 2 in turn, release on the last
  int llr_beat;
  int llr_plane;
  int llr_slot;
  bit llr_reading;

  always @(posedge clk) begin
    if (rst_n && client[1].req && client[1].gnt) begin
      if (!llr_reading) begin
        llr_reading = 1'b1;
        llr_beat    = 0;
        llr_plane   = 0;
        llr_slot    = int'(client[1].slot);
      end
      check(
          int'(client[1].beat) == llr_beat && int'(client[1].plane) == llr_plane &&
                int'(client[1].slot) == llr_slot,
          $sformatf(
          "eu_llr reads beat %0d plane %0d of slot %0d in order", llr_beat, llr_plane, llr_slot));
      check(
          client[1].rel == (llr_beat == LAST_BEAT && llr_plane == 2) &&
                client[1].last == client[1].rel,
          "slot released with the last read only");
      if (client[1].rel) begin
        check(slot_busy[llr_slot-SOFT_FIRST] && !slot_released[llr_slot-SOFT_FIRST], $sformatf(
              "slot %0d released once", llr_slot));
        slot_released[llr_slot-SOFT_FIRST] = 1'b1;
        releases++;
        llr_reading = 1'b0;
      end
      if (llr_plane == 2) begin
        llr_plane = 0;
        llr_beat++;
      end else begin
        llr_plane++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LLR beat cycles
  // ---------------------------------------------------------------------------
  // A store return reaches eu_llr through the register of the share. The
  // offered state of this model is compared with the link valids in every
  // cycle where either shows a beat.
  localparam longint SHARE_LAG = 1;
  localparam longint LINK_LAG = 2;

  logic   [NUM_MS-1:0] link_valid;
  logic   [NUM_MS-1:0] link_take;
  longint              beat_due_at  [$];
  bit                  beat_offered;
  longint              beat_offered_at;
  longint              beat_taken_at;
  int                  beats_timed;
  int                  reads_returned;

  for (genvar m = 0; m < NUM_MS; m++) begin : g_take
    assign link_valid[m] = link[m].valid;
    assign link_take[m]  = link[m].valid && link[m].ready;
  end

  always @(posedge clk) begin
    int reader;
    if (!rst_n) begin
      beat_due_at.delete();
      beat_offered   = 1'b0;
      beat_taken_at  = 0;
      beats_timed    = 0;
      reads_returned = 0;
    end else begin
      if (!beat_offered && beat_due_at.size() > 0 && cycle >= beat_due_at[0] &&
          cycle > beat_taken_at) begin
        beat_offered    = 1'b1;
        beat_offered_at = cycle;
        void'(beat_due_at.pop_front());
      end

      if (beat_offered || link_valid != '0) begin
        check($onehot0(link_valid) && ((link_valid != '0) == beat_offered),
              beat_offered ? $sformatf(
              "LLR beat %0d on the link from its due cycle %0d until taken",
              beats_timed % CW_BEATS,
              beat_offered_at
              ) : $sformatf(
              "LLR beat on the link at cycle %0d before one is due", cycle));
      end

      if (beat_offered && link_take != '0) begin
        beat_offered  = 1'b0;
        beat_taken_at = cycle;
        beats_timed++;
      end

      if (store.rvalid) begin
        check(reads_returned < reads_taken, "store return follows a read taken");
        reader = store_reader[reads_returned%READ_TAGS];
        reads_returned++;
        if (reader == PLANES - 1) begin
          beat_due_at.push_back(cycle + SHARE_LAG + LINK_LAG);
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------
  task automatic send(input int job);
    int  slot;
    cw_t entry;
    slot = -1;
    while (slot < 0) begin
      for (int k = 0; k < SOFT_SLOTS; k++) begin
        if (!slot_busy[k] && slot < 0 && $urandom_range(1) == 0) begin
          slot = SOFT_FIRST + k;
        end
      end
      if (slot < 0) begin
        @(posedge clk);
      end
    end
    slot_busy[slot-SOFT_FIRST] = 1'b1;
    for (int p = 0; p < PLANES; p++) begin
      for (int b = 0; b < CW_BEATS; b++) begin
        for (int w = 0; w < BEAT_W / 32; w++) begin
          planes[slot][p][b][32*w+:32] = $urandom;
        end
      end
    end
    entry.job  = job;
    entry.slot = slot;
    entry.sel  = 16 * $urandom_range(NUM_PTYPES - 1) + $urandom_range(TABLE_CHOICES - 1);
    // Ready is sampled at the falling edge, where every input has settled
    @(negedge clk);
    dispatch.valid   = 1'b1;
    dispatch.job     = JOB_W'(job);
    dispatch.slot    = SLOT_W'(slot);
    dispatch.llr_sel = LLR_SEL_W'(entry.sel);
    while (!dispatch.ready) begin
      @(negedge clk);
    end
    sent.push_back(entry);
    @(posedge clk);
    dispatch.valid <= 1'b0;
  endtask

  task automatic wait_done(input int count);
    while (finished < count || releases < count) begin
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    passed           = 0;
    failed           = 0;
    printed          = 0;
    cycle            = 0;
    started          = 0;
    finished         = 0;
    releases         = 0;
    last_end         = 0;
    table_written    = 1'b0;
    loads_done       = LOADS;
    reads_taken      = 0;
    loading          = 1'b0;
    llr_reading      = 1'b0;
    gnt_pct          = 100;
    ready_pct        = 100;
    decode_max       = 20;
    dispatch.valid   = 1'b0;
    dispatch.job     = '0;
    dispatch.slot    = '0;
    dispatch.llr_sel = '0;
    for (int k = 0; k < SOFT_SLOTS; k++) begin
      slot_busy[k]     = 1'b0;
      slot_released[k] = 1'b0;
    end
    for (int s = 0; s < MAX_SLOTS; s++) begin
      for (int p = 0; p < PLANES; p++) begin
        for (int b = 0; b < CW_BEATS; b++) begin
          for (int w = 0; w < BEAT_W / 32; w++) begin
            planes[s][p][b][32*w+:32] = $urandom;
          end
        end
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Full grant and ready rate: one LLR beat every three cycles
    for (int j = 0; j < BURST_CODEWORDS; j++) begin
      send(j);
    end
    wait_done(BURST_CODEWORDS);
    foreach (stream_cycles[i]) begin
      check(stream_cycles[i] <= 3 * LAST_BEAT + 2, $sformatf(
            "stream %0d took %0d cycles from first to last beat, at most %0d",
            i,
            stream_cycles[i],
            3 * LAST_BEAT + 2
            ));
    end

    // Random grant gaps, back-pressure and plane loads on the shared port
    gnt_pct    = 60;
    ready_pct  = 70;
    decode_max = 400;
    loads_done = 0;
    for (int j = BURST_CODEWORDS; j < CODEWORDS; j++) begin
      send(j % MAX_JOBS);
      repeat ($urandom_range(300)) @(posedge clk);
    end
    wait_done(CODEWORDS);
    while (loads_done < LOADS) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    check(started == CODEWORDS && finished == CODEWORDS, $sformatf(
          "%0d of %0d codewords streamed", finished, CODEWORDS));
    check(releases == CODEWORDS, $sformatf("%0d of %0d slots released", releases, CODEWORDS));
    check(table_written, "a table was written during a stream");
    check(sent.size() == 0, "no dispatch left over");
    check(beats_timed == CODEWORDS * CW_BEATS && beat_due_at.size() == 0 && !beat_offered,
          $sformatf("%0d of %0d LLR beats offered at their cycle", beats_timed,
                    CODEWORDS * CW_BEATS));

    `EU_UNIT_SUMMARY("tb_llr", passed, failed)
  end

endmodule
