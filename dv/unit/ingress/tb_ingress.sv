// =============================================================================
// tb_ingress.sv : eu_ingress and eu_precheck smoke testbench
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_ingress;
  import eu_pkg::*;

  localparam int NUM_JOBS = 64;
  localparam int NORMAL_SLOTS = 10;
  localparam int SOFT_SLOTS = 2;
  localparam int REBUILD_SLOTS = 4;
  localparam int ERASED_ZEROS = 1000;
  localparam int SLOT_BANKS = 4;
  localparam int BUSY_TAIL = 6;
  localparam int READ_WAIT = 16;
  localparam int POOL_SIZE[NUM_POOLS] = '{NORMAL_SLOTS, SOFT_SLOTS, REBUILD_SLOTS};

  typedef logic [BEAT_W-1:0] plane_t[CW_BEATS];
  typedef logic [Z-1:0] syn_t[BASE_ROWS];

  // Inputs change at the falling edge and every sample is taken 1 ns before
  // the rising edge, so the bench and the devices never race.
  localparam time HALF_PERIOD = 5ns;
  localparam time SAMPLE = 4ns;

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;

  `EU_UNIT_CLOCK(clk, HALF_PERIOD)

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                             rd_tvalid;
  logic                             rd_tready;
  logic             [   BEAT_W-1:0] rd_tdata;
  eu_rd_user_t                      rd_tuser;
  logic                             rd_tlast;
  logic             [NUM_POOLS-1:0] slot_credit;
  eu_ingress_evt_t                  evt;
  eu_ingress_stat_t                 stat;
  eu_pre_cfg_t                      pre_cfg;

  eu_ctx_if ctx_link ();
  eu_beat_if beat_link ();
  eu_arrival_if arrival_link ();
  eu_verdict_if verdict_link ();
  eu_slot_rd_if clean_link ();
  eu_slot_rd_if bulk_link ();
  eu_slot_rel_if seq_link ();
  eu_slot_rel_if out_link ();

  assign pre_cfg.erased_zeros = ZCOUNT_W'(ERASED_ZEROS);
  assign out_link.valid       = 1'b0;
  assign out_link.slot        = '0;

  eu_ingress #(
      .NUM_JOBS     (NUM_JOBS),
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_tvalid  (rd_tvalid),
      .rd_tready  (rd_tready),
      .rd_tdata   (rd_tdata),
      .rd_tuser   (rd_tuser),
      .rd_tlast   (rd_tlast),
      .slot_credit(slot_credit),
      .ctx        (ctx_link),
      .beat       (beat_link),
      .arrival    (arrival_link),
      .clean_rd   (clean_link),
      .bulk_rd    (bulk_link),
      .seq_rel    (seq_link),
      .out_rel    (out_link),
      .evt        (evt),
      .stat       (stat)
  );

  eu_precheck u_precheck (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (pre_cfg),
      .beat   (beat_link),
      .verdict(verdict_link)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: syndrome, CRC, zero count, encoder
  // ---------------------------------------------------------------------------
  function automatic logic column_bit(input plane_t cw, input int col, input int k);
    return cw[col/2][(col%2)*Z+k];
  endfunction

  function automatic void syndrome_of(input plane_t cw, output syn_t syn);
    for (int r = 0; r < BASE_ROWS; r++) begin
      syn[r] = '0;
      for (int c = 0; c < BASE_COLS; c++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          for (int m = 0; m < Z; m++) begin
            syn[r][m] ^= column_bit(cw, c, (m + int'(eu_code_pkg::BASE_SHIFT[r][c])) % Z);
          end
        end
      end
    end
  endfunction

  function automatic int weight_of(input syn_t syn);
    int w;
    w = 0;
    for (int r = 0; r < BASE_ROWS; r++) w += $countones(syn[r]);
    return w;
  endfunction

  function automatic logic [15:0] crc_step(input logic [15:0] crc, input logic d);
    logic f;
    f = crc[15] ^ d;
    return {crc[14:0], 1'b0} ^ (f ? CRC_POLY : 16'h0);
  endfunction

  function automatic logic [15:0] crc_of(input plane_t cw, input int half);
    logic [15:0] crc;
    crc = CRC_INIT;
    for (int b = half * CRC_A_BEATS; b < (half + 1) * CRC_A_BEATS; b++) begin
      for (int i = 0; i < BEAT_W; i++) crc = crc_step(crc, cw[b][i]);
    end
    for (int i = 0; i < META_HALF_W; i++) crc = crc_step(crc, cw[META_BEAT][half*META_HALF_W+i]);
    return crc;
  endfunction

  function automatic int zeros_of(input plane_t cw);
    int z;
    z = 0;
    for (int b = 0; b < CW_BEATS; b++) begin
      z += (b == LAST_BEAT) ? (Z - $countones(cw[b][Z-1:0])) : (BEAT_W - $countones(cw[b]));
    end
    return z;
  endfunction

  function automatic logic [Z-1:0] circ(input logic [Z-1:0] x, input int s);
    logic [Z-1:0] y;
    for (int m = 0; m < Z; m++) y[m] = x[(m+s)%Z];
    return y;
  endfunction

  function automatic void put_column(inout plane_t cw, input int col, input logic [Z-1:0] v);
    cw[col/2][(col%2)*Z+:Z] = v;
  endfunction

  // Random user data and metadata, both CRCs, then the dual-diagonal parity
  function automatic void encode(inout plane_t cw);
    syn_t lambda;
    logic [Z-1:0] parity[BASE_COLS];
    for (int b = META_BEAT; b < CW_BEATS; b++) begin
      if (b == META_BEAT) cw[b][BEAT_W-1:META_W] = '0;
      else cw[b] = '0;
    end
    cw[META_BEAT][CRC_A_LSB+:CRC_W] = crc_of(cw, 0);
    cw[META_BEAT][CRC_B_LSB+:CRC_W] = crc_of(cw, 1);
    syndrome_of(cw, lambda);
    parity[129] = '0;
    for (int r = 0; r < BASE_ROWS; r++) parity[129] ^= lambda[r];
    parity[130] = lambda[0] ^ circ(parity[129], 1);
    for (int i = 1; i < 15; i++) begin
      parity[130+i] = lambda[i] ^ parity[129+i] ^ ((i == 7) ? parity[129] : '0);
    end
    for (int c = 129; c < BASE_COLS; c++) put_column(cw, c, parity[c]);
  endfunction

  function automatic void random_plane(output plane_t cw);
    for (int b = 0; b < CW_BEATS; b++) begin
      for (int w = 0; w < BEAT_W / 32; w++) cw[b][w*32+:32] = $urandom;
    end
    cw[LAST_BEAT][BEAT_W-1:Z] = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors: credits, verdicts, arrivals and events
  // ---------------------------------------------------------------------------
  int granted[NUM_POOLS];
  int spent[NUM_POOLS];
  int last_accept;
  int protocol_errors;
  int late_planes;

  typedef struct {
    int                at;
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] slot;
    verdict_e          verdict;
    int                weight;
  } verdict_rec_t;

  typedef struct {
    logic [JOB_W-1:0] job;
    arrival_e kind;
  } arrival_rec_t;

  verdict_rec_t verdicts[$];
  arrival_rec_t arrivals[$];

  function automatic int credits(input pool_e pool);
    return granted[pool] - spent[pool];
  endfunction

  initial begin
    cycle           = 0;
    last_accept     = 0;
    protocol_errors = 0;
    late_planes     = 0;
    for (int p = 0; p < NUM_POOLS; p++) granted[p] = 0;
    forever begin
      @(negedge clk);
      #(SAMPLE);
      cycle++;
      if (rst_n) begin
        for (int p = 0; p < NUM_POOLS; p++) granted[p] += int'(slot_credit[p]);
        if (rd_tvalid && rd_tready && rd_tlast) last_accept = cycle;
        if (verdict_link.valid) begin
          verdicts.push_back('{cycle, verdict_link.job, verdict_link.slot, verdict_link.verdict,
                             int'(verdict_link.weight)});
        end
        if (arrival_link.valid) arrivals.push_back('{arrival_link.job, arrival_link.kind});
        protocol_errors += int'(evt.protocol_error);
        late_planes += int'(evt.late_plane);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, checked in request order
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] clean_due [$];
  logic [BEAT_W-1:0] bulk_due  [$];
  int                clean_bad;
  int                bulk_bad;
  int                clean_seen;
  int                bulk_seen;

  initial begin
    clean_bad  = 0;
    bulk_bad   = 0;
    clean_seen = 0;
    bulk_seen  = 0;
    forever begin
      @(negedge clk);
      #(SAMPLE);
      if (rst_n && clean_link.rvalid) begin
        clean_seen++;
        if (clean_due.size() == 0) clean_bad++;
        else if (clean_link.rdata != clean_due.pop_front()) clean_bad++;
      end
      if (rst_n && bulk_link.rvalid) begin
        bulk_seen++;
        if (bulk_due.size() == 0) bulk_bad++;
        else if (bulk_link.rdata != bulk_due.pop_front()) bulk_bad++;
      end
    end
  end

  // Every read taken is answered within READ_WAIT cycles
  task automatic wait_reads();
    int waited;
    waited = 0;
    while ((clean_due.size() != 0 || bulk_due.size() != 0) && waited < READ_WAIT) begin
      @(negedge clk);
      waited++;
    end
    #(SAMPLE);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send_ctx(input int job, input pool_e pool, input bit sensings, input bit ended);
    @(negedge clk);
    ctx_link.valid        = 1'b1;
    ctx_link.ended        = ended;
    ctx_link.job          = JOB_W'(job);
    ctx_link.info          = '0;
    ctx_link.info.pool     = pool;
    ctx_link.info.sensings = sensings;
    @(negedge clk);
    ctx_link.valid = 1'b0;
  endtask

  task automatic spend_credit(input pool_e pool);
    while (credits(pool) == 0) @(posedge clk);
    spent[pool]++;
  endtask

  // Beats up to length, TLAST on the last, read error on beat error_at
  task automatic send_plane(input int job, input plane_e plane, input plane_t cw, input int length,
                            input int error_at, input bit gaps, input bit stay = 1'b0);
    bit ready;
    for (int b = 0; b < length; b++) begin
      @(negedge clk);
      while (gaps && ($urandom % 3 == 0)) begin
        rd_tvalid = 1'b0;
        @(negedge clk);
      end
      rd_tvalid           = 1'b1;
      rd_tdata            = (b < CW_BEATS) ? cw[b] : '0;
      rd_tuser.job        = JOB_W'(job);
      rd_tuser.plane      = plane;
      rd_tuser.read_error = (b == error_at);
      rd_tlast            = (b == length - 1);
      #(SAMPLE);
      ready = rd_tready;
      while (!ready) begin
        @(negedge clk);
        #(SAMPLE);
        ready = rd_tready;
      end
    end
    if (!stay) begin
      @(negedge clk);
      rd_tvalid = 1'b0;
      rd_tlast  = 1'b0;
    end
  endtask

  // Reads count beats through one port from beat first on, rel with the last
  task automatic read_slot(input bit bulk, input int slot, input plane_e plane, input int count,
                           input plane_t cw, input string what, input int first = 0);
    int errors;
    int got;
    int beat;
    bit granted_now;
    // Reads still open from before are counted in the starting point
    errors = bulk ? bulk_bad : clean_bad;
    got    = bulk ? bulk_seen + bulk_due.size() : clean_seen + clean_due.size();
    for (int b = 0; b < count; b++) begin
      beat = (first + b) % count;
      @(negedge clk);
      if (bulk) begin
        bulk_link.req   = 1'b1;
        bulk_link.slot  = SLOT_W'(slot);
        bulk_link.plane = plane;
        bulk_link.beat  = BEAT_IDX_W'(beat);
        bulk_link.last  = (b == count - 1);
        bulk_link.rel   = (b == count - 1) && (plane == PLANE_HARD);
      end else begin
        clean_link.req   = 1'b1;
        clean_link.slot  = SLOT_W'(slot);
        clean_link.plane = plane;
        clean_link.beat  = BEAT_IDX_W'(beat);
        clean_link.last  = (b == count - 1);
        clean_link.rel   = (b == count - 1);
      end
      #(SAMPLE);
      granted_now = bulk ? bulk_link.gnt : clean_link.gnt;
      while (!granted_now) begin
        @(negedge clk);
        #(SAMPLE);
        granted_now = bulk ? bulk_link.gnt : clean_link.gnt;
      end
      if (bulk) bulk_due.push_back(cw[beat]);
      else clean_due.push_back(cw[beat]);
    end
    @(negedge clk);
    clean_link.req = 1'b0;
    bulk_link.req  = 1'b0;
    wait_reads();
    errors = (bulk ? bulk_bad : clean_bad) - errors;
    got    = (bulk ? bulk_seen : clean_seen) - got;
    check(errors == 0 && got == count, $sformatf(
          "%s: %0d of %0d beats read back", what, got - errors, count));
  endtask

  // Full-rate plane while the bulk port reads the bank of the last beat in
  // another slot. The reads start with beat 71 and go on for BUSY_TAIL cycles
  // after the last beat is accepted, so that beat still waits in its bank
  // queue when the plane is read back at once, last beat first.
  task automatic send_plane_busy(input int job, input int slot, input plane_e plane,
                                 input plane_t cw, input int busy_slot, input plane_t busy_cw,
                                 input string what);
    int sent;
    int after;
    int busy_beat;
    int errors;
    int reads;
    sent      = 0;
    after     = 0;
    busy_beat = LAST_BEAT % SLOT_BANKS;
    errors    = bulk_bad;
    reads     = 0;
    while (after < BUSY_TAIL) begin
      @(negedge clk);
      rd_tvalid           = (sent < CW_BEATS);
      rd_tdata            = cw[sent%CW_BEATS];
      rd_tuser.job        = JOB_W'(job);
      rd_tuser.plane      = plane;
      rd_tuser.read_error = 1'b0;
      rd_tlast            = (sent == LAST_BEAT);
      bulk_link.req       = (sent >= LAST_BEAT - 1);
      bulk_link.slot      = SLOT_W'(busy_slot);
      bulk_link.plane     = plane;
      bulk_link.beat      = BEAT_IDX_W'(busy_beat);
      bulk_link.last      = (after == BUSY_TAIL - 1);
      bulk_link.rel       = 1'b0;
      #(SAMPLE);
      if (bulk_link.req && bulk_link.gnt) begin
        bulk_due.push_back(busy_cw[busy_beat]);
        reads++;
        busy_beat = (busy_beat + SLOT_BANKS) % (CW_BEATS + SLOT_BANKS - 1);
      end
      if (sent == CW_BEATS) after++;
      else if (rd_tready) sent++;
    end
    read_slot(1'b1, slot, plane, CW_BEATS, cw, what, LAST_BEAT);
    errors = bulk_bad - errors;
    check(
        errors == 0 && reads > BUSY_TAIL, $sformatf(
        "%s: %0d of %0d reads of slot %0d during the plane", what, reads - errors, reads, busy_slot
        ));
  endtask

  task automatic release_slot(input int slot);
    @(negedge clk);
    seq_link.valid = 1'b1;
    seq_link.slot  = SLOT_W'(slot);
    @(negedge clk);
    seq_link.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------
  task automatic expect_verdict(input int job, input plane_t cw, input string what,
                                output int slot);
    syn_t         syn;
    int           weight;
    logic         crc_ok;
    int           zeros;
    verdict_e     kind;
    verdict_rec_t v;
    syndrome_of(cw, syn);
    weight = weight_of(syn);
    crc_ok = (crc_of(cw, 0) == cw[META_BEAT][CRC_A_LSB+:CRC_W]) &&
        (crc_of(cw, 1) == cw[META_BEAT][CRC_B_LSB+:CRC_W]);
    zeros = zeros_of(cw);
    kind   = (zeros <= ERASED_ZEROS) ? VERDICT_ERASED :
             (weight == 0 && crc_ok) ? VERDICT_CLEAN : VERDICT_DECODE;
    wait_cycles(10);
    slot = -1;
    if (verdicts.size() != 1) begin
      check(1'b0, $sformatf("%s: %0d verdicts", what, verdicts.size()));
      verdicts.delete();
      return;
    end
    v    = verdicts.pop_front();
    slot = int'(v.slot);
    check(
        v.job == JOB_W'(job) && v.verdict == kind && v.weight == weight,
        $sformatf(
        "%s: verdict %s weight %0d, model %s weight %0d (crc %0b zeros %0d)",
        what,
        v.verdict.name(),
        v.weight,
        kind.name(),
        weight,
        crc_ok,
        zeros
        ));
    check(v.at - last_accept <= ((weight == 0) ? 4 : 8), $sformatf(
          "%s: verdict %0d cycles after the last beat", what, v.at - last_accept));
  endtask

  task automatic expect_arrival(input int job, input arrival_e kind, input string what);
    wait_cycles(4);
    if (arrivals.size() != 1) begin
      check(1'b0, $sformatf("%s: %0d arrival results", what, arrivals.size()));
      arrivals.delete();
      return;
    end
    begin
      arrival_rec_t a;
      a = arrivals.pop_front();
      check(a.job == JOB_W'(job) && a.kind == kind, $sformatf(
            "%s: arrival %s for job %0d", what, a.kind.name(), a.job));
    end
  endtask

  task automatic expect_quiet(input string what);
    wait_cycles(10);
    check(verdicts.size() == 0 && arrivals.size() == 0, $sformatf(
          "%s: %0d verdicts and %0d arrivals", what, verdicts.size(), arrivals.size()));
    verdicts.delete();
    arrivals.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  plane_t cw_a;
  plane_t cw_b;
  plane_t cw_hi;
  plane_t cw_lo;
  plane_t cw_held[3];
  plane_t cw_busy[3];
  int     slot_a;
  int     slot_b;

  initial begin
    rst_n          = 1'b0;
    rd_tvalid      = 1'b0;
    rd_tdata       = '0;
    rd_tuser       = '0;
    rd_tlast       = 1'b0;
    ctx_link.valid = 1'b0;
    ctx_link.ended = 1'b0;
    ctx_link.job   = '0;
    ctx_link.info   = '0;
    clean_link.req = 1'b0;
    bulk_link.req  = 1'b0;
    seq_link.valid = 1'b0;
    seq_link.slot  = '0;
    for (int p = 0; p < NUM_POOLS; p++) spent[p] = 0;
    wait_cycles(5);
    rst_n = 1'b1;

    // Reset credits
    wait_cycles(40);
    for (int p = 0; p < NUM_POOLS; p++) begin
      check(granted[p] == POOL_SIZE[p], $sformatf("pool %0d: %0d reset credits", p, granted[p]));
    end

    // Clean codeword, clean-port read with release
    random_plane(cw_a);
    encode(cw_a);
    send_ctx(1, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(1, PLANE_HARD, cw_a, CW_BEATS, -1, 1'b1);
    expect_verdict(1, cw_a, "clean", slot_a);
    check(arrivals.size() == 0, "clean: no arrival result");
    read_slot(1'b0, slot_a, PLANE_HARD, HOST_BEATS, cw_a, "clean read");
    wait_cycles(6);
    check(credits(POOL_NORMAL) == NORMAL_SLOTS, "clean: credit returned after release");

    // Codeword with errors, bulk read of the whole plane
    random_plane(cw_b);
    send_ctx(2, POOL_REBUILD, 1'b0, 1'b0);
    spend_credit(POOL_REBUILD);
    send_plane(2, PLANE_HARD, cw_b, CW_BEATS, -1, 1'b1);
    expect_verdict(2, cw_b, "decode", slot_b);
    check(slot_b >= NORMAL_SLOTS + SOFT_SLOTS, "decode: slot from the rebuild pool");
    read_slot(1'b1, slot_b, PLANE_HARD, CW_BEATS, cw_b, "bulk read");
    wait_cycles(6);
    check(credits(POOL_REBUILD) == REBUILD_SLOTS, "decode: credit returned after release");

    // Zero codeword: zero syndrome, both CRCs off by K
    for (int b = 0; b < CW_BEATS; b++) cw_b[b] = '0;
    send_ctx(3, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(3, PLANE_HARD, cw_b, CW_BEATS, -1, 1'b0);
    expect_verdict(3, cw_b, "all zero", slot_b);
    release_slot(slot_b);

    // Erased page
    for (int b = 0; b < CW_BEATS; b++) cw_b[b] = '1;
    cw_b[LAST_BEAT][BEAT_W-1:Z] = '0;
    send_ctx(4, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(4, PLANE_HARD, cw_b, CW_BEATS, -1, 1'b1);
    expect_verdict(4, cw_b, "erased", slot_b);
    release_slot(slot_b);

    // Short plane, read error, long plane
    send_ctx(5, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(5, PLANE_HARD, cw_a, 40, -1, 1'b1);
    expect_arrival(5, ARRIVAL_READ_FAIL, "short plane");
    expect_quiet("short plane");
    send_ctx(5, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(5, PLANE_HARD, cw_a, CW_BEATS, 17, 1'b1);
    expect_arrival(5, ARRIVAL_READ_FAIL, "read error");
    expect_quiet("read error");
    send_ctx(5, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    send_plane(5, PLANE_HARD, cw_a, CW_BEATS + 3, -1, 1'b0);
    expect_arrival(5, ARRIVAL_READ_FAIL, "long plane");
    expect_quiet("long plane");

    // Plane for a job that expects none
    send_plane(6, PLANE_HARD, cw_a, CW_BEATS, -1, 1'b0);
    expect_quiet("protocol error");
    check(protocol_errors == 1, $sformatf("protocol error counted %0d times", protocol_errors));

    // Plane of an ended job
    send_ctx(7, POOL_NORMAL, 1'b0, 1'b0);
    send_ctx(7, POOL_NORMAL, 1'b0, 1'b1);
    spend_credit(POOL_NORMAL);
    send_plane(7, PLANE_HARD, cw_a, CW_BEATS, -1, 1'b1);
    expect_arrival(7, ARRIVAL_DRAINED, "ended job");
    expect_quiet("ended job");
    check(late_planes == 1, $sformatf("late plane counted %0d times", late_planes));

    // Soft read: hard plane, both sensings, bulk reads of all three
    random_plane(cw_b);
    random_plane(cw_hi);
    random_plane(cw_lo);
    send_ctx(8, POOL_SOFT, 1'b1, 1'b0);
    spend_credit(POOL_SOFT);
    send_plane(8, PLANE_HARD, cw_b, CW_BEATS, -1, 1'b1);
    expect_verdict(8, cw_b, "soft hard plane", slot_b);
    check(slot_b >= NORMAL_SLOTS && slot_b < NORMAL_SLOTS + SOFT_SLOTS,
          "soft: slot from the soft pool");
    send_plane(8, PLANE_SOFT_HI, cw_hi, CW_BEATS, -1, 1'b1);
    send_plane(8, PLANE_SOFT_LO, cw_lo, CW_BEATS, -1, 1'b0);
    expect_arrival(8, ARRIVAL_SOFT_DONE, "sensing pair");
    read_slot(1'b1, slot_b, PLANE_SOFT_HI, CW_BEATS, cw_hi, "soft hi read");
    read_slot(1'b1, slot_b, PLANE_SOFT_LO, CW_BEATS, cw_lo, "soft lo read");
    read_slot(1'b1, slot_b, PLANE_HARD, CW_BEATS, cw_b, "soft hard read");
    wait_cycles(6);
    check(credits(POOL_SOFT) == SOFT_SLOTS, "soft: credit returned after release");

    // Soft planes read back at once while the bulk port keeps their banks busy
    for (int p = 0; p < 3; p++) begin
      random_plane(cw_held[p]);
      random_plane(cw_busy[p]);
    end
    send_ctx(11, POOL_SOFT, 1'b1, 1'b0);
    spend_credit(POOL_SOFT);
    send_plane(11, PLANE_HARD, cw_held[PLANE_HARD], CW_BEATS, -1, 1'b0);
    expect_verdict(11, cw_held[PLANE_HARD], "held soft hard plane", slot_a);
    send_plane(11, PLANE_SOFT_HI, cw_held[PLANE_SOFT_HI], CW_BEATS, -1, 1'b0);
    send_plane(11, PLANE_SOFT_LO, cw_held[PLANE_SOFT_LO], CW_BEATS, -1, 1'b0);
    expect_arrival(11, ARRIVAL_SOFT_DONE, "held sensing pair");
    send_ctx(12, POOL_SOFT, 1'b1, 1'b0);
    spend_credit(POOL_SOFT);
    send_plane(12, PLANE_HARD, cw_busy[PLANE_HARD], CW_BEATS, -1, 1'b0);
    expect_verdict(12, cw_busy[PLANE_HARD], "busy soft hard plane", slot_b);
    send_plane_busy(12, slot_b, PLANE_SOFT_HI, cw_busy[PLANE_SOFT_HI], slot_a,
                    cw_held[PLANE_SOFT_HI], "busy soft hi");
    send_plane_busy(12, slot_b, PLANE_SOFT_LO, cw_busy[PLANE_SOFT_LO], slot_a,
                    cw_held[PLANE_SOFT_LO], "busy soft lo");
    expect_arrival(12, ARRIVAL_SOFT_DONE, "busy sensing pair");
    read_slot(1'b1, slot_a, PLANE_HARD, CW_BEATS, cw_held[PLANE_HARD], "held soft hard read");
    read_slot(1'b1, slot_b, PLANE_HARD, CW_BEATS, cw_busy[PLANE_HARD], "busy soft hard read");
    wait_cycles(6);
    check(credits(POOL_SOFT) == SOFT_SLOTS, "busy soft: credits returned after release");

    // Back-to-back clean planes
    random_plane(cw_b);
    encode(cw_b);
    send_ctx(9, POOL_NORMAL, 1'b0, 1'b0);
    send_ctx(10, POOL_NORMAL, 1'b0, 1'b0);
    spend_credit(POOL_NORMAL);
    spend_credit(POOL_NORMAL);
    send_plane(9, PLANE_HARD, cw_a, CW_BEATS, -1, 1'b0, 1'b1);
    send_plane(10, PLANE_HARD, cw_b, CW_BEATS, -1, 1'b0);
    wait_cycles(10);
    check(verdicts.size() == 2, $sformatf("back to back: %0d verdicts", verdicts.size()));
    if (verdicts.size() == 2) begin
      check(
          verdicts[0].job == JOB_W'(9) && verdicts[0].verdict == VERDICT_CLEAN &&
            verdicts[1].job == JOB_W'(10) && verdicts[1].verdict == VERDICT_CLEAN &&
            verdicts[1].at - verdicts[0].at == CW_BEATS,
          "back to back: two clean verdicts in plane order");
      release_slot(int'(verdicts[0].slot));
      release_slot(int'(verdicts[1].slot));
    end
    verdicts.delete();

    // Every slot free again
    wait_cycles(10);
    for (int p = 0; p < NUM_POOLS; p++) begin
      check(credits(pool_e'(p)) == POOL_SIZE[p], $sformatf(
            "pool %0d: %0d credits at the end", p, credits(pool_e'(p))));
    end
    check(
        int'(stat.free_normal) == NORMAL_SLOTS && int'(stat.free_soft) == SOFT_SLOTS &&
          int'(stat.free_rebuild) == REBUILD_SLOTS,
        "free slot levels at the end");

    `EU_UNIT_SUMMARY("tb_ingress", passed, failed)
  end

  initial begin
    #5ms;
    $fatal(1, "tb_ingress timed out");
  end

endmodule
