// =============================================================================
// tb_rec.sv : eu_rec against a record model and AXI memory
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_rec #(
    parameter int ENTRIES = 2048,
    parameter int MSHRS   = 16
);
  import eu_pkg::*;

  localparam longint WATCHDOG = 64'd3_000_000;
  localparam longint PROGRESS_LIMIT = 64'd20_000;
  localparam int PRINT_MAX = 50;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int SETS = ENTRIES / 4;
  localparam int INDEX_W = $clog2(SETS);
  localparam longint ERR_SLACK = 8;
  localparam longint EVT_LATENCY = 8;
  localparam longint THRASH_ROUNDS = 20;
  localparam int SEQ = 0;
  localparam int FW = 1;
  localparam logic [31:0] OFFSET_MASK = 32'h0000_000F;
  localparam logic [31:0] PATROL_MASK = 32'h001F_FF00;
  localparam logic [31:0] FULL_MASK = 32'hFFFF_FFFF;
  localparam int ADDR_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + 13;
  localparam int DATA_PAYLOAD_W = AXI_DATA_W + AXI_DATA_W / 8 + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Bench records
  // ---------------------------------------------------------------------------
  // Class members are reported by the linter as never driven
  // verilator lint_off UNUSEDSIGNAL
  typedef class row_c;

  // An operation that expects a response
  class expect_c;
    rec_op_e    op;
    int         port;
    int         id;
    int         row;
    eu_record_t value;
    bit         err_clear_ok;
    bit         err_set_ok;
    longint     cycle;
    longint     writes_open  [$];
    bit         busy_seen;
    bit         answered;
    longint     answer_cycle;
    row_c       dirty_rows   [$];
    longint     first_write;
  endclass

  class op_c;
    rec_op_e        op;
    logic    [31:0] mask;
    logic    [31:0] data;
    longint         cycle;
    expect_c        response;
  endclass

  // Reference state of one table row; ops and versions count from its last fill
  class row_c;
    int                row;
    int                group;
    int                die;
    int                block;
    longint            word;
    int                lane;
    eu_record_t        value;
    op_c               log              [$];
    eu_record_t        versions         [$];
    longint            version_cycle    [$];
    bit                resident;
    bit                fetched;
    bit                dirty;
    bit                reading;
    bit                writing;
    bit                error_fill;
    bit                written_back;
    longint            aw_numbers       [$];
    longint            error_fill_cycle;
    logic       [31:0] error_mask;
  endclass

  class axi_c;
    int           id;
    longint       word;
    row_c         row;
    longint       start;
    longint       ready_cycle;
    logic   [1:0] resp;
    int           ops_at_address;
    int           depart;
    bit           decided;
    longint       number;
  endclass

  class wdata_c;
    logic   [  AXI_DATA_W-1:0] data;
    logic   [AXI_DATA_W/8-1:0] strb;
    longint                    cycle;
  endclass

  // Operation handed over at a port and not yet taken from its slice
  class pend_c;
    row_c                   row;
    rec_op_e                op;
    logic       [JOB_W-1:0] id;
    eu_record_t             record;
    longint                 cycle;
  endclass
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  eu_rec_cfg_t  cfg;
  eu_rec_evt_t  evt;
  eu_rec_stat_t stat;

  eu_tb_axi_if axi (.clk(clk));

  eu_rec_if seq_if ();
  eu_rec_if fw_if ();

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  eu_rec #(
      .ENTRIES(ENTRIES),
      .MSHRS  (MSHRS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .seq_port     (seq_if),
      .fw_port      (fw_if),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .evt          (evt),
      .stat         (stat)
  );

  // Operations the cache takes from its port slices
  always @(posedge clk) begin
    if (!rst_n) begin
      inner_takes <= '{0, 0};
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (dut.u_accept.in_valid[p] && dut.u_accept.in_ready[p]) begin
          inner_takes[p] <= inner_takes[p] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  longint                           cycle;
  longint                           last_progress;
  int                               passed;
  int                               failed;
  int                               printed;
  int unsigned                      seed;
  bit                               in_reset;

  // Knobs set by the test sequence
  bit                               issue_on;
  int                               issue_pct                 [      2];
  int                               lookup_pct;
  int                               offset_pct;
  int                               read_pct;
  int                               write_pct;
  int                               reset_pct;
  int                               flush_pct;
  int                               open_limit;
  int                               ar_ready_pct;
  int                               aw_ready_pct;
  int                               w_ready_pct;
  int                               r_pct;
  int                               b_pct;
  int                               read_lat_min;
  int                               read_lat_max;
  int                               write_lat_min;
  int                               write_lat_max;
  int                               read_err_pct;
  int                               write_err_pct;
  int                               hot_only;
  bit                               pair_errors;

  // Table rows of the current configuration
  row_c                             pool                      [      $];
  row_c                             hot                       [      $];
  row_c                             row_of_word               [longint];
  logic        [    AXI_DATA_W-1:0] mem                       [longint];
  logic        [    AXI_DATA_W-1:0] shadow                    [longint];

  // Open requests by port and id
  expect_c                          open                      [      2] [int];
  int                               flushes_open;
  int                               flush_idle_cycles;

  // Request drivers
  bit                               drv_valid                 [      2];
  rec_op_e                          drv_op                    [      2];
  logic        [         JOB_W-1:0] drv_id                    [      2];
  logic        [         DIE_W-1:0] drv_die                   [      2];
  logic        [       BLOCK_W-1:0] drv_block                 [      2];
  eu_record_t                       drv_record                [      2];
  row_c                             drv_row                   [      2];
  bit                               forced                    [      2];
  rec_op_e                          forced_op                 [      2];
  int                               forced_id                 [      2];
  row_c                             forced_row                [      2];

  // AXI memory
  axi_c                             reads                     [NUM_IDS];
  axi_c                             writes                    [NUM_IDS];
  axi_c                             aw_wait                   [      $];
  wdata_c                           w_wait                    [      $];
  axi_c                             r_current;
  axi_c                             b_current;
  longint                           write_number;
  bit                               writes_open               [longint];

  // Address channel stability
  bit                               ar_pending;
  logic        [ADDR_PAYLOAD_W-1:0] ar_payload;
  bit                               aw_pending;
  logic        [ADDR_PAYLOAD_W-1:0] aw_payload;
  bit                               w_pending;
  logic        [DATA_PAYLOAD_W-1:0] w_payload;

  // Expected record error events
  bit                               error_write               [      $];
  int                               error_row                 [      $];
  longint                           error_cycle               [      $];

  // Counts since reset
  longint                           ops_counted;
  longint                           hits_seen;
  longint                           misses_seen;
  longint                           writebacks_seen;
  longint                           ar_count;
  longint                           aw_count;

  // Counts over the whole run
  longint                           total_ops;
  longint                           both_taken;
  longint                           order_checks;
  pend_c                            pend                      [      2] [$];
  longint                           inner_takes               [      2];
  bit                               taken_last                [      2];
  longint                           total_lookups;
  longint                           total_merges;
  longint                           total_joins;
  longint                           total_fetches;
  longint                           total_writebacks;
  longint                           total_flush_writebacks;
  longint                           total_flushes;
  longint                           total_read_errors;
  longint                           total_write_errors;
  longint                           total_resets;
  longint                           total_hits;
  longint                           total_misses;
  longint                           total_refetch_errors;
  longint                           total_joined_write_errors;
  longint                           total_error_lookups;
  longint                           total_double_errors;
  longint                           total_flush_rows;
  longint                           total_thrash_rounds;
  // ---------------------------------------------------------------------------
  // Clock, watchdogs and checks
  // ---------------------------------------------------------------------------
  `EU_UNIT_CLOCK(clk)

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < PRINT_MAX) begin
        printed++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic void stop_failed(input string why);
    $display("FAIL cycle %0d: %s", cycle, why);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_rec stopped");
  endfunction

  function automatic bit roll(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit anything_open();
    if (open[SEQ].num() > 0 || open[FW].num() > 0) return 1;
    if (drv_valid[SEQ] || drv_valid[FW] || forced[SEQ] || forced[FW]) return 1;
    if (pend[SEQ].size() > 0 || pend[FW].size() > 0) return 1;
    return !axi_idle();
  endfunction

  function automatic bit axi_idle();
    if (r_current != null || b_current != null || aw_wait.size() > 0 || w_wait.size() > 0) return 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (reads[i] != null || writes[i] != null) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) stop_failed("cycle watchdog");
    if (rst_n && anything_open() && cycle - last_progress > PROGRESS_LIMIT) begin
      stop_failed($sformatf(
                  "no progress for %0d cycles: %0d and %0d open, AXI idle %0d",
                  PROGRESS_LIMIT,
                  open[SEQ].num(),
                  open[FW].num(),
                  axi_idle()
                  ));
    end
  end

  // ---------------------------------------------------------------------------
  // Record helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] op_mask(rec_op_e op);
    case (op)
      REC_SET_OFFSET: return OFFSET_MASK;
      REC_SET_PATROL: return PATROL_MASK;
      REC_RESET, REC_FW_WRITE: return FULL_MASK;
      default: return '0;
    endcase
  endfunction

  function automatic bit responds(rec_op_e op);
    return op == REC_LOOKUP || op == REC_FW_READ || op == REC_FLUSH;
  endfunction

  function automatic eu_record_t apply(eu_record_t value, op_c op);
    return (value & ~op.mask) | (op.data & op.mask);
  endfunction

  function automatic eu_record_t mem_record(row_c r);
    logic [AXI_DATA_W-1:0] data;
    data = mem[r.word];
    return data[32*r.lane+:32];
  endfunction

  function automatic void add_version(row_c r);
    r.versions.push_back(r.value);
    r.version_cycle.push_back(cycle);
  endfunction

  // Replay the ops from index first onto a new base value; a read error also
  // decides the error flag of every lookup replayed
  function automatic eu_record_t replay(row_c r, int first, eu_record_t base, bit read_error);
    eu_record_t value = base;
    logic [31:0] replaced = '0;
    for (int k = first; k < r.log.size(); k++) begin
      op_c op = r.log[k];
      if (op.response != null) begin
        op.response.value = value;
        if (read_error) begin
          op.response.err_clear_ok = &replaced;
          op.response.err_set_ok   = !(&replaced);
        end
      end
      value    = apply(value, op);
      replaced = replaced | op.mask;
    end
    r.error_mask = replaced;
    return value;
  endfunction

  function automatic int row_die(int row);
    return row >> cfg.block_bits;
  endfunction

  function automatic int row_block(int row);
    return row & ((1 << cfg.block_bits) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Table rows: groups that fold to one set, each in its own 16-byte word
  // ---------------------------------------------------------------------------
  function automatic longint row_word(int row);
    return (longint'(cfg.table_base) + longint'(row) * 4) >> 4;
  endfunction

  function automatic bit add_row(int row);
    row_c   r;
    longint word = row_word(row);
    if (row_of_word.exists(word)) return 0;
    r       = new();
    r.row   = row;
    r.die   = row_die(row);
    r.block = row_block(row);
    r.word  = word;
    r.lane  = int'(((longint'(cfg.table_base) + longint'(row) * 4) >> 2) & 3);
    r.group = -1;
    if (!mem.exists(word)) begin
      mem[word] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    if (!shadow.exists(word)) shadow[word] = mem[word];
    r.value = mem_record(r);
    row_of_word[word] = r;
    pool.push_back(r);
    return 1;
  endfunction

  function automatic void build_pool(int groups, int group_size, int singles);
    int row_w = DIE_W + int'(cfg.block_bits);
    int high_w = row_w - INDEX_W;
    int fold_w = high_w < INDEX_W ? high_w : INDEX_W;
    int base = 0;
    pool.delete();
    hot.delete();
    row_of_word.delete();

    // Pairs of neighbouring sets, the second pair at the first or last sets
    for (int g = 0; g < groups; g++) begin
      int added = 0;
      if (g % 2 == 1) base = base ^ 1;
      else if (g == 2) base = roll(50) ? 0 : SETS - 2;
      else base = int'($urandom_range((1 << row_w) - 1));
      for (int tries = 0; tries < 64 && added < group_size; tries++) begin
        int x = fold_w > 0 ? int'($urandom_range((1 << fold_w) - 1)) : 0;
        int row = base ^ (x << INDEX_W) ^ x;
        if (add_row(row)) begin
          pool[pool.size()-1].group = g;
          added++;
        end
      end
    end
    for (int s = 0; s < singles; s++) begin
      void'(add_row(int'($urandom_range((1 << row_w) - 1))));
    end
  endfunction

  function automatic void new_config();
    logic [AXI_ADDR_W-1:0] base;
    int                    choice = int'($urandom_range(9));
    base = {8'($urandom()), 32'($urandom())};
    base[AXI_ADDR_W-1:AXI_ADDR_W-2] = 2'b00;
    base[1:0] = 2'b00;
    if (choice == 0) base = '0;
    cfg.table_base = base;
    case (choice % 5)
      0, 1: cfg.block_bits = 5'd12;
      2: cfg.block_bits = 5'd16;
      3: cfg.block_bits = 5'd9;
      default: cfg.block_bits = 5'd6;
    endcase
  endfunction

  // A row surely sits in a way that differs from the DRAM when a lookup was
  // answered after its writes and no fill or write-back came since, because a
  // write that missed would have made that lookup wait for a new fill
  function automatic bit dirty_in_way(row_c r);
    op_c last;
    if (!r.resident || r.reading || r.writing || r.log.size() == 0) return 0;
    if (r.value == mem_record(r)) return 0;
    last = r.log[r.log.size()-1];
    return last.response != null && last.response.answered;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation taking effect as the cache takes it from its port slice
  // ---------------------------------------------------------------------------
  function automatic void arrive(int port, pend_c e);
    row_c    r = e.row;
    op_c     op = new();
    expect_c response = null;
    last_progress = cycle;
    total_ops++;
    if (e.op == REC_FLUSH) begin
      response       = new();
      response.op    = REC_FLUSH;
      response.port  = port;
      response.id    = int'(e.id);
      response.cycle = cycle;
      foreach (writes_open[number]) response.writes_open.push_back(number);
      response.first_write = write_number;
      foreach (pool[i]) if (dirty_in_way(pool[i])) response.dirty_rows.push_back(pool[i]);
      open[port][int'(e.id)] = response;
      flushes_open++;
      total_flushes++;
      return;
    end
    ops_counted++;
    op.op    = e.op;
    op.mask  = op_mask(e.op);
    op.data  = e.op == REC_RESET ? '0 : e.record;
    op.cycle = cycle;
    if (r.reading) total_merges++;
    if (r.writing) total_joins++;
    if (responds(e.op)) begin
      response              = new();
      response.op           = e.op;
      response.port         = port;
      response.id           = int'(e.id);
      response.row          = r.row;
      response.value        = r.value;
      response.err_clear_ok = 1;
      response.err_set_ok   = 0;
      response.cycle        = cycle;
      if (r.error_fill && cycle <= r.error_fill_cycle + ERR_SLACK) begin
        response.err_set_ok = !(&r.error_mask);
      end
      open[port][int'(e.id)] = response;
      total_lookups++;
    end
    op.response = response;
    if (r.error_fill && cycle <= r.error_fill_cycle + ERR_SLACK) begin
      r.error_mask = r.error_mask | op.mask;
    end
    r.log.push_back(op);
    r.value = apply(r.value, op);
    if (op.mask != '0) r.dirty = 1;
    add_version(r);
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  function automatic void respond(int port, logic [JOB_W-1:0] id, rec_op_e op, eu_record_t record,
                                  logic err);
    expect_c e;
    string   name = port == SEQ ? "seq" : "fw";
    last_progress = cycle;
    if (!open[port].exists(int'(id))) begin
      check(0, $sformatf("%s response id %0d op %s with no open request", name, id, op.name()));
      return;
    end
    e              = open[port][int'(id)];
    e.answered     = 1;
    e.answer_cycle = cycle;
    open[port].delete(int'(id));
    check(op == e.op, $sformatf(
          "%s response id %0d op %s, request op %s", name, id, op.name(), e.op.name()));
    if (e.op == REC_FLUSH) begin
      int late = 0;
      foreach (e.writes_open[i]) if (writes_open.exists(e.writes_open[i])) late++;
      check(late == 0, $sformatf(
            "flush id %0d answered with %0d write-backs of its start still unacknowledged", id, late
            ));
      check(e.busy_seen, $sformatf("flush id %0d answered without stat.flush_busy", id));
      foreach (e.dirty_rows[i]) begin
        row_c r = e.dirty_rows[i];
        bit   done = 0;
        foreach (r.aw_numbers[k]) begin
          if (r.aw_numbers[k] >= e.first_write && !writes_open.exists(r.aw_numbers[k])) done = 1;
        end
        check(done, $sformatf(
              "flush id %0d answered before row %0h, dirty at its request, was written back",
              id,
              r.row
              ));
        total_flush_rows++;
      end
      flushes_open--;
      return;
    end
    check(pool_row(e.row).fetched, $sformatf(
          "%s id %0d answered for row %0h with no DRAM read since reset", name, id, e.row));
    check(record == e.value, $sformatf(
          "%s %s id %0d row %0h (arrived cycle %0d): record %h, expected %h",
          name,
          e.op.name(),
          id,
          e.row,
          e.cycle,
          record,
          e.value
          ));
    if (err) total_error_lookups++;
    check((err && e.err_set_ok) || (!err && e.err_clear_ok), $sformatf(
          "%s %s id %0d row %0h: rsp_err %0d, expected clear %0d set %0d",
          name,
          e.op.name(),
          id,
          e.row,
          err,
          e.err_clear_ok,
          e.err_set_ok
          ));
  endfunction

  function automatic row_c pool_row(int row);
    foreach (pool[i]) if (pool[i].row == row) return pool[i];
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI memory: address, data and response channels
  // ---------------------------------------------------------------------------
  // Burst shape, alignment, id and row ownership common to AR and AW
  function automatic row_c check_address(string kind, int id, logic [AXI_ADDR_W-1:0] addr,
                                         logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    longint word = longint'(addr) >> 4;
    row_c   r;
    last_progress = cycle;
    check(len == 0 && size == 3'd4 && burst == 2'b01, $sformatf(
          "%s burst single 16-byte INCR (len %0d size %0d burst %0d)", kind, len, size, burst));
    check(addr[3:0] == 0, $sformatf("%s address %h 16-byte aligned", kind, addr));
    check(reads[id] == null && writes[id] == null, $sformatf(
          "%s id %0d while that id has a transaction open", kind, id));
    if (!row_of_word.exists(word)) begin
      check(0, $sformatf("%s to %h, no table row of the test there", kind, addr));
      return null;
    end
    r = row_of_word[word];
    check(!r.reading && !r.writing, $sformatf(
          "%s for row %0h while it has a read %0d or write-back %0d open",
          kind,
          r.row,
          r.reading,
          r.writing
          ));
    return r;
  endfunction

  function automatic void take_read_address();
    axi_c t;
    row_c r;
    int   id = int'(axi.arid);
    ar_count++;
    total_fetches++;
    r = check_address("AR", id, axi.araddr, axi.arlen, axi.arsize, axi.arburst);
    if (r == null) return;
    check(r.log.size() > 0, $sformatf("AR for row %0h with no operation since its last fill", r.row
          ));
    t                = new();
    t.id             = id;
    t.word           = r.word;
    t.row            = r;
    t.start          = cycle;
    t.ready_cycle    = cycle + longint'($urandom_range(read_lat_max, read_lat_min));
    t.ops_at_address = r.log.size();
    r.reading        = 1;
    reads[id]        = t;
  endfunction

  function automatic void take_write_address();
    axi_c t;
    row_c r;
    int   id = int'(axi.awid);
    aw_count++;
    total_writebacks++;
    if (flushes_open > 0) total_flush_writebacks++;
    r                     = check_address("AW", id, axi.awaddr, axi.awlen, axi.awsize, axi.awburst);
    t                     = new();
    t.id                  = id;
    t.word                = longint'(axi.awaddr) >> 4;
    t.start               = cycle;
    t.number              = write_number++;
    writes_open[t.number] = 1;
    if (r != null) begin
      check(r.resident, $sformatf("AW for row %0h, not filled since its last write-back", r.row));
      check(r.dirty, $sformatf("AW for row %0h, clean since its fill", r.row));
      r.resident = 0;
      r.writing  = 1;
      r.aw_numbers.push_back(t.number);
      t.row = r;
    end
    writes[id] = t;
    aw_wait.push_back(t);
  endfunction

  function automatic void take_write_data();
    wdata_c d = new();
    last_progress = cycle;
    check(axi.wlast === 1'b1, "write data beat carries WLAST");
    d.data  = axi.wdata;
    d.strb  = axi.wstrb;
    d.cycle = cycle;
    w_wait.push_back(d);
  endfunction

  // Write data is one version of the record between its fill and the first
  // of the address and data handshakes
  function automatic void pair_writes();
    while (aw_wait.size() > 0 && w_wait.size() > 0) begin
      axi_c       t = aw_wait.pop_front();
      wdata_c     d = w_wait.pop_front();
      row_c       r = t.row;
      longint     limit;
      eu_record_t value;
      bit         found = 0;
      if (r == null) continue;
      limit = t.start < d.cycle ? t.start : d.cycle;
      value = d.data[32*r.lane+:32];
      check(d.strb == 16'hF << (4 * r.lane), $sformatf(
            "write-back of row %0h (lane %0d): WSTRB %h", r.row, r.lane, d.strb));
      for (int k = 0; k < r.versions.size(); k++) begin
        if (k == 0 || r.version_cycle[k] < limit) begin
          if (r.versions[k] == value) found = 1;
        end
      end
      check(found, $sformatf(
            "write-back of row %0h carries %h, no version of it since its fill", r.row, value));
      t.depart = -1;
      t.resp   = RESP_OKAY;
      mem_pending_data(t, d);
    end
  endfunction

  // Data of a paired write, committed at its B response
  logic [  AXI_DATA_W-1:0] pending_data[NUM_IDS];
  logic [AXI_DATA_W/8-1:0] pending_strb[NUM_IDS];
  bit                      paired      [NUM_IDS];

  function automatic void mem_pending_data(axi_c t, wdata_c d);
    pending_data[t.id] = d.data;
    pending_strb[t.id] = d.strb;
    paired[t.id]       = 1;
    t.ready_cycle      = cycle + longint'($urandom_range(write_lat_max, write_lat_min));
  endfunction

  function automatic void commit(axi_c t);
    logic [AXI_DATA_W-1:0] value = mem.exists(t.word) ? mem[t.word] : '0;
    for (int i = 0; i < AXI_DATA_W / 8; i++) begin
      if (pending_strb[t.id][i]) value[8*i+:8] = pending_data[t.id][8*i+:8];
    end
    mem[t.word] = value;
  endfunction

  // A fetch error is injected only when one operation arrived between the
  // last fill and the AR, which is then the miss itself
  function automatic bit read_error_allowed(axi_c t);
    return t.row != null && t.ops_at_address == 1;
  endfunction

  // A write-back error is injected only when the data matches the newest
  // version and no older one, so every operation so far was before the
  // eviction
  function automatic bit write_error_allowed(axi_c t);
    row_c       r = t.row;
    eu_record_t value;
    int         last;
    if (r == null || r.versions.size() == 0) return 0;
    last  = r.versions.size() - 1;
    value = pending_data[t.id][32*r.lane+:32];
    if (r.versions[last] != value) return 0;
    for (int k = 0; k < last; k++) if (r.versions[k] == value) return 0;
    return 1;
  endfunction

  function automatic void finish_read(axi_c t);
    row_c r = t.row;
    last_progress = cycle;
    reads[t.id]   = null;
    if (r == null) return;
    r.reading = 0;
    if (t.resp != RESP_OKAY) begin
      r.value            = replay(r, 0, '0, 1);
      r.error_fill       = 1;
      r.error_fill_cycle = cycle;
      total_read_errors++;
      if (r.written_back) total_refetch_errors++;
      error_write.push_back(0);
      error_row.push_back(r.row);
      error_cycle.push_back(cycle);
    end else begin
      r.error_fill = 0;
    end
    r.dirty = t.resp != RESP_OKAY;
    foreach (r.log[k]) if (r.log[k].mask != '0) r.dirty = 1;
    r.log.delete();
    r.versions.delete();
    r.version_cycle.delete();
    add_version(r);
    r.resident = 1;
    r.written_back = 0;
    r.fetched = 1;
  endfunction

  function automatic void finish_write(axi_c t, bit same_cycle_read_error);
    row_c r = t.row;
    last_progress = cycle;
    writes[t.id]  = null;
    paired[t.id]  = 0;
    writes_open.delete(t.number);
    if (r == null) return;
    r.writing = 0;
    r.written_back = 1;
    if (t.resp == RESP_OKAY) begin
      commit(t);
      return;
    end
    r.value = replay(r, t.depart, mem_record(r), 0);
    total_write_errors++;
    if (r.log.size() > t.depart) total_joined_write_errors++;
    if (same_cycle_read_error) begin
      total_double_errors++;
      error_write[error_write.size()-1] = 1;
      error_row[error_row.size()-1]     = r.row;
    end else begin
      error_write.push_back(1);
      error_row.push_back(r.row);
      error_cycle.push_back(cycle);
    end
  endfunction

  function automatic axi_c pick(bit write);
    int ids[$];
    for (int i = 0; i < NUM_IDS; i++) begin
      axi_c t = write ? writes[i] : reads[i];
      if (t != null && t.ready_cycle <= cycle && (!write || paired[i])) ids.push_back(i);
    end
    if (ids.size() == 0) return null;
    return write ? writes[ids[$urandom_range(
        ids.size()-1
    )]] : reads[ids[$urandom_range(
        ids.size()-1
    )]];
  endfunction

  function automatic logic [1:0] error_resp();
    return roll(50) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  function automatic void memory_step();
    bit r_done = 0;
    bit r_error = 0;
    bit r_error_new = 0;

    // Handshakes of this edge, addresses first so that an id or a row freed
    // by this edge's response counts as still open
    if (axi.arvalid && axi.arready) take_read_address();
    if (axi.awvalid && axi.awready) take_write_address();
    if (axi.wvalid && axi.wready) take_write_data();
    if (r_current != null && axi.rvalid && axi.rready) begin
      r_error = r_current.resp != RESP_OKAY;
      finish_read(r_current);
      r_current = null;
      r_done    = 1;
    end
    if (b_current != null && axi.bvalid && axi.bready) begin
      finish_write(b_current, r_done && r_error);
      b_current = null;
    end
    pair_writes();

    // Next responses, reordered between ids
    if (r_current == null && roll(r_pct)) begin
      r_current = pick(0);
      if (r_current != null) begin
        r_current.resp = RESP_OKAY;
        if (read_error_allowed(r_current) && roll(read_err_pct)) begin
          r_current.resp = error_resp();
          r_error_new    = 1;
        end
        axi.rid <= AXI_ID_W'(r_current.id);
        axi.rdata <= r_current.resp == RESP_OKAY ? mem[r_current.word] :
            {$urandom(), $urandom(), $urandom(), $urandom()};
        axi.rresp <= r_current.resp;
      end
    end
    axi.rvalid <= r_current != null;
    axi.rlast  <= r_current != null;
    // A fetch error may pull a write response and its error along with it
    if (b_current == null && (roll(b_pct) || (pair_errors && r_error_new))) begin
      b_current = pick(1);
      if (b_current != null) begin
        b_current.resp = RESP_OKAY;
        if (write_error_allowed(
                b_current
            ) && (roll(
                write_err_pct
            ) || (pair_errors && r_error_new))) begin
          b_current.resp   = error_resp();
          b_current.depart = b_current.row.log.size();
        end
        axi.bid   <= AXI_ID_W'(b_current.id);
        axi.bresp <= b_current.resp;
      end
    end
    axi.bvalid  <= b_current != null;
    axi.arready <= roll(ar_ready_pct);
    axi.awready <= roll(aw_ready_pct);
    axi.wready  <= roll(w_ready_pct);
  endfunction

  // A source holds valid and its payload until the handshake
  function automatic void stability_step();
    logic [ADDR_PAYLOAD_W-1:0] ar_now = {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst};
    logic [ADDR_PAYLOAD_W-1:0] aw_now = {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst};
    logic [DATA_PAYLOAD_W-1:0] w_now = {axi.wdata, axi.wstrb, axi.wlast};
    if (ar_pending) begin
      check(axi.arvalid && ar_now == ar_payload, "AR held with its payload until axi.arready");
    end
    if (aw_pending) begin
      check(axi.awvalid && aw_now == aw_payload, "AW held with its payload until axi.awready");
    end
    if (w_pending)
      check(axi.wvalid && w_now == w_payload, "W held with its payload until axi.wready");
    ar_pending = axi.arvalid && !axi.arready;
    aw_pending = axi.awvalid && !axi.awready;
    w_pending  = axi.wvalid && !axi.wready;
    ar_payload = ar_now;
    aw_payload = aw_now;
    w_payload  = w_now;
  endfunction

  // ---------------------------------------------------------------------------
  // Request drivers
  // ---------------------------------------------------------------------------
  function automatic rec_op_e choose_op(int port);
    int pick_pct = int'($urandom_range(99));
    if (port == SEQ) begin
      if (pick_pct < lookup_pct) return REC_LOOKUP;
      if (pick_pct < lookup_pct + offset_pct) return REC_SET_OFFSET;
      return REC_SET_PATROL;
    end
    if (flushes_open == 0 && roll(flush_pct)) return REC_FLUSH;
    if (pick_pct < read_pct) return REC_FW_READ;
    if (pick_pct < read_pct + write_pct) return REC_FW_WRITE;
    if (pick_pct < read_pct + write_pct + reset_pct) return REC_RESET;
    return REC_FW_READ;
  endfunction

  function automatic void new_request(int port);
    row_c r;
    int   id;
    int   high;
    if (hot_only > 0) r = hot[$urandom_range(hot.size()-1)];
    else if (roll(40)) r = pool[$urandom_range(pool.size()/4)];
    else r = pool[$urandom_range(pool.size()-1)];
    do id = int'($urandom_range(255)); while (open[port].exists(id) || pending_id(port, id));
    high = int'($urandom_range(32'hFFFF));
    drv_op[port] = choose_op(port);
    if (forced[port]) begin
      r            = forced_row[port];
      id           = forced_id[port];
      drv_op[port] = forced_op[port];
      forced[port] = 0;
    end
    drv_id[port]     = JOB_W'(id);
    drv_row[port]    = r;
    drv_die[port]    = DIE_W'(r.die);
    drv_block[port]  = BLOCK_W'((high & ~((1 << cfg.block_bits) - 1)) | r.block);
    drv_record[port] = $urandom();
    if (drv_op[port] == REC_SET_OFFSET && roll(30)) begin
      drv_record[port].best_retry = r.value.best_retry;
    end
    drv_valid[port] = 1;
  endfunction

  // The slices keep the handshake order of both ports, in which an operation
  // of the sequencer port counts as the earlier of a cycle. An operation on a
  // row must not pass an older one of the other port, and a flush must not
  // pass any older operation.
  function automatic void take_inside(int port);
    pend_c e;
    int    other = 1 - port;
    if (pend[port].size() == 0) begin
      check(0, $sformatf("port %0d operation taken from an empty slice", port));
      return;
    end
    e = pend[port].pop_front();
    foreach (pend[other][i]) begin
      pend_c o = pend[other][i];
      bit    older = (o.cycle < e.cycle) || (o.cycle == e.cycle && other == SEQ);
      if (older && o.op != REC_FLUSH && (e.op == REC_FLUSH || o.row == e.row)) begin
        check(0, $sformatf(
              "port %0d %s of row %0h (cycle %0d) taken ahead of %s of port %0d (cycle %0d)",
              port,
              e.op.name(),
              e.row.row,
              e.cycle,
              o.op.name(),
              other,
              o.cycle
              ));
      end
    end
    order_checks++;
    arrive(port, e);
  endfunction

  function automatic bit pending_id(int port, int id);
    foreach (pend[port][i]) if (int'(pend[port][i].id) == id) return 1;
    return 0;
  endfunction

  function automatic bit in_flight(int port, int id);
    return forced[port] || drv_valid[port] || pending_id(port, id) || open[port].exists(id);
  endfunction

  function automatic void driver_step();
    bit taken[2];
    taken[SEQ] = seq_if.req_valid && seq_if.req_ready;
    taken[FW]  = fw_if.req_valid && fw_if.req_ready;
    both_taken += longint'(taken[SEQ] && taken[FW]);
    check(seq_if.req_taken == taken_last[SEQ] && fw_if.req_taken == taken_last[FW], $sformatf(
          "req_taken %b%b, handshakes of the cycle before %b%b", fw_if.req_taken,
          seq_if.req_taken, taken_last[FW], taken_last[SEQ]));
    taken_last = taken;
    for (int port = 0; port < 2; port++) begin
      if (dut.u_accept.in_valid[port] && dut.u_accept.in_ready[port]) begin
        take_inside(port);
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (taken[port]) begin
        pend_c e = new();
        e.row    = drv_row[port];
        e.op     = drv_op[port];
        e.id     = drv_id[port];
        e.record = drv_record[port];
        e.cycle  = cycle;
        pend[port].push_back(e);
        drv_valid[port] = 0;
      end
      if (!drv_valid[port] && forced[port]) begin
        new_request(port);
      end else if (!drv_valid[port] && issue_on && open[port].num() < open_limit && roll(
              issue_pct[port]
          )) begin
        new_request(port);
      end
    end
    seq_if.req_valid  <= drv_valid[SEQ];
    seq_if.req_op     <= drv_op[SEQ];
    seq_if.req_id     <= drv_id[SEQ];
    seq_if.req_die    <= drv_die[SEQ];
    seq_if.req_block  <= drv_block[SEQ];
    seq_if.req_record <= drv_record[SEQ];
    fw_if.req_valid   <= drv_valid[FW];
    fw_if.req_op      <= drv_op[FW];
    fw_if.req_id      <= drv_id[FW];
    fw_if.req_die     <= drv_die[FW];
    fw_if.req_block   <= drv_block[FW];
    fw_if.req_record  <= drv_record[FW];
  endfunction

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------
  function automatic void event_step();
    int open_ids = 0;
    int held = 0;
    check(!(evt.hit && evt.miss), "hit and miss in one cycle");
    hits_seen += longint'(evt.hit);
    misses_seen += longint'(evt.miss);
    writebacks_seen += longint'(evt.writeback);
    total_hits += longint'(evt.hit);
    total_misses += longint'(evt.miss);
    if (evt.record_error) begin
      int found = -1;
      foreach (error_row[i]) begin
        if (found < 0 && error_write[i] == evt.error_write && row_die(
                error_row[i]
            ) == int'(evt.error_die) && row_block(
                error_row[i]
            ) == int'(evt.error_block)) begin
          found = i;
        end
      end
      check(found >= 0, $sformatf(
            "record_error write %0d die %0d block %0h not expected",
            evt.error_write,
            evt.error_die,
            evt.error_block
            ));
      if (found >= 0) begin
        error_write.delete(found);
        error_row.delete(found);
        error_cycle.delete(found);
      end
    end
    if (error_cycle.size() > 0 && cycle - error_cycle[0] > EVT_LATENCY) begin
      check(0, $sformatf(
            "no record_error for the %s error of row %0h at cycle %0d",
            error_write[0] ? "write-back" : "fetch",
            error_row[0],
            error_cycle[0]
            ));
      error_write.delete(0);
      error_row.delete(0);
      error_cycle.delete(0);
    end
    check(int'(stat.mshrs_used) <= MSHRS, $sformatf("stat.mshrs_used %0d", stat.mshrs_used));
    for (int i = 0; i < NUM_IDS; i++) begin
      if (reads[i] != null && cycle - reads[i].start >= 2) open_ids++;
      else if (writes[i] != null && cycle - writes[i].start >= 2) open_ids++;
    end
    check(int'(stat.mshrs_used) >= open_ids, $sformatf(
          "stat.mshrs_used %0d with %0d AXI ids open", stat.mshrs_used, open_ids));
    check(open_ids == 0 || stat.busy, $sformatf("stat.busy low with %0d AXI ids open", open_ids));
    held = open[SEQ].num() + open[FW].num();
    for (int port = 0; port < 2; port++) begin
      foreach (pend[port][i]) if (pend[port][i].cycle < cycle) held++;
    end
    check(held == 0 || stat.busy, $sformatf(
          "stat.busy low with %0d operations in a slice or unanswered", held));
    if (stat.flush_busy) begin
      foreach (open[FW][id]) if (open[FW][id].op == REC_FLUSH) open[FW][id].busy_seen = 1;
    end
    if (flushes_open > 0) flush_idle_cycles = 0;
    else flush_idle_cycles++;
    check(flush_idle_cycles < 4 || !stat.flush_busy, "stat.flush_busy with no flush open");
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: the model forgets the cache, the memory drops unanswered writes
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    foreach (pool[i]) begin
      row_c r = pool[i];
      r.value = mem_record(r);
      r.log.delete();
      r.versions.delete();
      r.version_cycle.delete();
      r.resident   = 0;
      r.fetched    = 0;
      r.dirty      = 0;
      r.reading    = 0;
      r.writing    = 0;
      r.error_fill = 0;
      r.aw_numbers.delete();
    end
    open[SEQ].delete();
    open[FW].delete();
    pend[SEQ].delete();
    pend[FW].delete();
    flushes_open = 0;
    drv_valid[SEQ] = 0;
    drv_valid[FW] = 0;
    taken_last = '{0, 0};
    forced[SEQ] = 0;
    forced[FW] = 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      reads[i]  = null;
      writes[i] = null;
      paired[i] = 0;
    end
    aw_wait.delete();
    w_wait.delete();
    writes_open.delete();
    r_current  = null;
    b_current  = null;
    ar_pending = 0;
    aw_pending = 0;
    w_pending  = 0;
    error_write.delete();
    error_row.delete();
    error_cycle.delete();
    ops_counted     = 0;
    hits_seen       = 0;
    misses_seen     = 0;
    writebacks_seen = 0;
    ar_count        = 0;
    aw_count        = 0;
  endfunction

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) model_reset();
      in_reset = 1;
      seq_if.req_valid <= 1'b0;
      fw_if.req_valid  <= 1'b0;
      axi.rvalid       <= 1'b0;
      axi.bvalid       <= 1'b0;
      axi.arready      <= 1'b0;
      axi.awready      <= 1'b0;
      axi.wready       <= 1'b0;
    end else begin
      in_reset = 0;
      if (seq_if.rsp_valid) begin
        respond(SEQ, seq_if.rsp_id, seq_if.rsp_op, seq_if.rsp_record, seq_if.rsp_err);
      end
      if (fw_if.rsp_valid) begin
        respond(FW, fw_if.rsp_id, fw_if.rsp_op, fw_if.rsp_record, fw_if.rsp_err);
      end
      stability_step();
      memory_step();
      driver_step();
      event_step();
    end
  end
  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic set_traffic(input int seq_pct, input int fw_pct, input int lat_max,
                             input int ready_pct);
    issue_pct[SEQ] = seq_pct;
    issue_pct[FW]  = fw_pct;
    read_lat_min   = 1;
    read_lat_max   = lat_max;
    write_lat_min  = 1;
    write_lat_max  = lat_max;
    ar_ready_pct   = ready_pct;
    aw_ready_pct   = ready_pct;
    w_ready_pct    = ready_pct;
    r_pct          = ready_pct;
    b_pct          = ready_pct;
  endtask

  task automatic run_cycles(input int cycles);
    issue_on = 1;
    repeat (cycles) @(posedge clk);
    issue_on = 0;
  endtask

  task automatic run_phase(input string phase, input int cycles);
    run_cycles(cycles);
    checkpoint(phase);
    print_phase(phase);
  endtask

  // The reset lands on whatever the drivers and the memory hold at that moment
  task automatic reset_under_traffic(input int cycles, input int groups, input int group_size,
                                     input int singles);
    issue_on = 1;
    repeat (cycles) @(posedge clk);
    do_reset(1, groups, group_size, singles);
    issue_on = 0;
  endtask

  task automatic wait_quiet(input string phase);
    longint start = cycle;
    issue_on = 0;
    while (anything_open()) begin
      @(posedge clk);
      if (cycle - start > PROGRESS_LIMIT * 4) stop_failed($sformatf("%s: never quiet", phase));
    end
    repeat (30) @(posedge clk);
  endtask

  // One operation through the driver, waiting for its response if it has one
  task automatic request(input int port, input rec_op_e op, input row_c r);
    int id = 200 + port;
    forced_op[port]  = op;
    forced_id[port]  = id;
    forced_row[port] = r;
    forced[port]     = 1;
    @(posedge clk);
    while (in_flight(port, id)) @(posedge clk);
  endtask

  // Flush with nothing else open, then the memory holds every record
  task automatic checkpoint(input string phase);
    wait_quiet(phase);
    check(hits_seen + misses_seen == ops_counted, $sformatf(
          "%s: %0d hit and %0d miss events for %0d operations",
          phase,
          hits_seen,
          misses_seen,
          ops_counted
          ));
    check(misses_seen >= ar_count, $sformatf(
          "%s: %0d miss events for %0d DRAM reads", phase, misses_seen, ar_count));
    check(writebacks_seen == aw_count, $sformatf(
          "%s: %0d write-back events for %0d AW", phase, writebacks_seen, aw_count));
    request(FW, REC_FLUSH, pool[0]);
    check_image(phase);
    wait_quiet(phase);
    check(stat == '0, $sformatf("%s: stat %h when idle", phase, stat));
    check(error_row.size() == 0, $sformatf(
          "%s: %0d record errors without event", phase, error_row.size()));
  endtask

  function automatic void check_image(string phase);
    int bad = 0;
    foreach (shadow[word]) begin
      logic [AXI_DATA_W-1:0] expected = shadow[word];
      for (int lane = 0; lane < 4; lane++) begin
        if (row_of_word.exists(word)) begin
          row_c r = row_of_word[word];
          if (r.lane == lane) expected[32*lane+:32] = r.value;
        end
      end
      if (mem[word] != expected) begin
        bad++;
        if (bad <= 4) begin
          check(0, $sformatf(
                "%s: DRAM word %h is %h, expected %h", phase, word << 4, mem[word], expected));
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d DRAM words differ from the model", phase, bad));
  endfunction

  // Every pool record as the memory holds it now, lanes of other rows included
  function automatic void freeze_image();
    foreach (shadow[word]) shadow[word] = mem[word];
  endfunction

  task automatic do_reset(input bit new_cfg, input int groups, input int group_size,
                          input int singles);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    total_resets++;
    check_reset_image();
    freeze_image();
    if (new_cfg) new_config();
    build_pool(groups, group_size, singles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Lanes outside the pool never change, whatever reached the memory
  function automatic void check_reset_image();
    int bad = 0;
    foreach (shadow[word]) begin
      for (int lane = 0; lane < 4; lane++) begin
        bit ours = row_of_word.exists(word) && row_of_word[word].lane == lane;
        if (!ours && mem[word][32*lane+:32] != shadow[word][32*lane+:32]) bad++;
      end
    end
    check(bad == 0, $sformatf("%0d DRAM lanes outside the table rows changed", bad));
  endfunction

  // Four blocks of one set that were filled one at a time stay cached
  // Blocks of group g in pool order, at most count of them
  function automatic void group_rows(int g, int count, ref row_c rows[$]);
    rows.delete();
    foreach (pool[i]) if (pool[i].group == g && rows.size() < count) rows.push_back(pool[i]);
  endfunction

  // Four blocks in each of two neighbouring sets, filled one at a time, stay
  // cached, and five blocks of one set read in turn miss every round
  task automatic hot_phase(input int ops);
    row_c   second  [$];
    longint hits0;
    longint misses0;
    longint ops0;
    longint reads0;
    longint writes0;
    group_rows(0, 4, hot);
    group_rows(1, 4, second);
    if (second.size() == 4) hot = {hot, second};
    foreach (hot[i]) request(SEQ, REC_LOOKUP, hot[i]);
    wait_quiet("hot warm-up");
    hits0     = hits_seen;
    misses0   = misses_seen;
    ops0      = ops_counted;
    reads0    = ar_count;
    writes0   = aw_count;
    hot_only  = 1;
    flush_pct = 0;
    while (ops_counted - ops0 < longint'(ops)) begin
      issue_on = 1;
      @(posedge clk);
    end
    wait_quiet("hot");
    hot_only = 0;
    check(ar_count == reads0 && aw_count == writes0, $sformatf(
          "hot: %0d DRAM reads and %0d write-backs for %0d cached blocks",
          ar_count - reads0,
          aw_count - writes0,
          hot.size()
          ));
    check(hits_seen - hits0 == ops_counted - ops0 && misses_seen == misses0, $sformatf(
          "hot: %0d hits and %0d misses for %0d operations",
          hits_seen - hits0,
          misses_seen - misses0,
          ops_counted - ops0
          ));

    group_rows(0, 5, second);
    if (second.size() == 5) begin
      reads0 = ar_count;
      for (longint round = 0; round < THRASH_ROUNDS; round++) begin
        foreach (second[i]) request(SEQ, REC_LOOKUP, second[i]);
      end
      wait_quiet("five in a set");
      check(ar_count - reads0 >= THRASH_ROUNDS, $sformatf(
            "five blocks of one set: %0d DRAM reads in %0d rounds", ar_count - reads0, THRASH_ROUNDS
            ));
      total_thrash_rounds += THRASH_ROUNDS;
    end
  endtask

  // Offer one operation and return the cycles until the cache takes it from
  // its port slice, where the set hold acts
  task automatic offer(input int port, input rec_op_e op, input row_c r, output int waited);
    longint start;
    forced_op[port]  = op;
    forced_id[port]  = 210 + port;
    forced_row[port] = r;
    forced[port]     = 1;
    waited           = 0;
    start            = inner_takes[port];
    @(posedge clk);
    while (inner_takes[port] == start) begin
      waited++;
      @(posedge clk);
    end
  endtask

  // A second operation on the block of a first one, swept from the cycle of
  // the first offer past its fill, each step from an empty cache. The steps
  // in which the second waits longer than the least wait met the set hold.
  task automatic hold_sweep(input string phase, input rec_op_e first, input rec_op_e second,
                            input int read_latency, input int gaps);
    int waits [$];
    int least;
    int held;
    set_traffic(0, 0, read_latency, 100);
    read_lat_min  = read_latency;
    write_lat_min = read_latency;
    read_err_pct  = 0;
    write_err_pct = 0;
    flush_pct     = 0;
    for (int gap = 0; gap < gaps; gap++) begin
      int waited;
      do_reset(0, 1, 2, 0);
      repeat (SETS + 8) @(posedge clk);
      forced_op[SEQ]  = first;
      forced_id[SEQ]  = 210;
      forced_row[SEQ] = pool[0];
      forced[SEQ]     = 1;
      repeat (gap) @(posedge clk);
      offer(FW, second, pool[0], waited);
      waits.push_back(waited);
      wait_quiet(phase);
      request(SEQ, REC_LOOKUP, pool[0]);
      checkpoint($sformatf("%s, gap %0d", phase, gap));
    end
    least = waits[0];
    foreach (waits[i]) if (waits[i] < least) least = waits[i];
    held = 0;
    foreach (waits[i]) if (waits[i] > least) held++;
    check(held > 0, $sformatf("%s: no step of %0d met the set hold", phase, gaps));
    $display("%s: %0d steps, %0d held at the set hazard", phase, gaps, held);
  endtask

  // Hand one operation over at its port, without waiting for the cache
  task automatic hand_over(input int port, input rec_op_e op, input row_c r, input int id);
    forced_op[port]  = op;
    forced_id[port]  = id;
    forced_row[port] = r;
    forced[port]     = 1;
    @(posedge clk);
    while (forced[port] || drv_valid[port]) @(posedge clk);
  endtask

  // A hit on a free set, handed over behind a flush that waits for a running
  // walk and a write on the next set, both of the other port. Its wait at the
  // slice head is measured against the walk of the first flush.
  task automatic walk_wait(input string phase);
    row_c    rows         [$];
    row_c    next_set     [$];
    row_c    hit_row;
    row_c    write_row;
    expect_c first_flush;
    expect_c second_flush;
    int      alone;
    int      waited;
    longint  released;
    longint  walk;

    set_traffic(0, 0, 20, 100);
    read_err_pct  = 0;
    write_err_pct = 0;
    flush_pct     = 0;
    do_reset(0, 2, 4, 0);
    repeat (SETS + 8) @(posedge clk);
    group_rows(0, 4, rows);
    group_rows(1, 4, next_set);
    hit_row = rows[0];
    write_row = next_set[0];

    // Both sets full of dirty ways, so the walk writes back
    rows = {rows, next_set};
    foreach (rows[i]) begin
      request(SEQ, REC_SET_OFFSET, rows[i]);
      request(SEQ, REC_LOOKUP, rows[i]);
    end
    wait_quiet(phase);
    offer(SEQ, REC_LOOKUP, hit_row, alone);
    wait_quiet(phase);

    // First flush taken, second flush and write queued behind it
    offer(FW, REC_FLUSH, pool[0], waited);
    first_flush = open[FW][211];
    hand_over(FW, REC_FLUSH, pool[0], 221);
    hand_over(FW, REC_FW_WRITE, write_row, 222);
    offer(SEQ, REC_LOOKUP, hit_row, waited);
    released = cycle;
    check(open[FW].exists(221), $sformatf("%s: second flush not taken before the hit", phase));
    if (open[FW].exists(221)) second_flush = open[FW][221];
    wait_quiet(phase);
    walk = first_flush.answer_cycle - first_flush.cycle;

    // The head waits while the other slice holds two older operations, and
    // the flush head leaves only once the walk has ended. After the flush
    // leaves, the order count drops a cycle later and two other grants of
    // the round robin can come first.
    check(
        first_flush.answered && second_flush != null && second_flush.cycle >=
          first_flush.answer_cycle - 1,
        $sformatf("%s: second flush taken before the first was answered", phase));
    if (second_flush != null) begin
      check(released - second_flush.cycle <= 4, $sformatf(
            "%s: hit taken %0d cycles after the second flush", phase, released - second_flush.cycle
            ));
    end
    check(longint'(waited) <= walk + 4, $sformatf(
          "%s: hit waited %0d cycles, longer than the walk of %0d cycles", phase, waited, walk));
    $display(
        "%s: hit waited %0d cycles at its slice head (%0d alone), walk %0d cycles over %0d sets",
        phase, waited, alone, walk, SETS);
    if (second_flush != null) begin
      $display("%s: second flush taken %0d cycles after the first answer, hit %0d after it", phase,
               second_flush.cycle - first_flush.answer_cycle, released - second_flush.cycle);
    end
    request(SEQ, REC_LOOKUP, write_row);
    checkpoint(phase);
  endtask

  // Four firmware writes on one set handed over right after reset, of which
  // the slice takes two within the sweep. A lookup of the second follows in
  // the sweep and one of the last after a gap, and the model gives each the
  // record of the write handed over before it.
  task automatic sweep_writes(input string phase, input int gap);
    row_c   rows     [$];
    int     in_sweep;
    longint start;
    longint handed   [$];
    set_traffic(0, 0, 8, 100);
    read_err_pct  = 0;
    write_err_pct = 0;
    flush_pct     = 0;
    do_reset(0, 1, 4, 0);
    start = cycle;
    group_rows(0, 4, rows);
    in_sweep = 0;
    foreach (rows[i]) begin
      hand_over(FW, REC_FW_WRITE, rows[i], 230 + i);
      handed.push_back(cycle - start);
      in_sweep += int'(dut.init_busy);
      if (i == 1) request(SEQ, REC_LOOKUP, rows[i]);
    end
    check(in_sweep == 2, $sformatf("%s: %0d of %0d writes taken at the port within the sweep",
                                   phase, in_sweep, rows.size()));
    repeat (gap) @(posedge clk);
    request(SEQ, REC_LOOKUP, rows[rows.size()-1]);
    foreach (rows[i]) request(SEQ, REC_LOOKUP, rows[i]);
    $display("%s: writes handed over %0d, %0d, %0d and %0d cycles after reset, sweep of %0d",
             phase, handed[0], handed[1], handed[2], handed[3], SETS);
    checkpoint(phase);
  endtask

  task automatic print_phase(input string phase);
    $display("%s: cycle %0d, %0d ops, %0d lookups, %0d hits, %0d misses, %0d merges, %0d joins",
             phase, cycle, total_ops, total_lookups, total_hits, total_misses, total_merges,
             total_joins);
    $display("%s: %0d fetches, %0d write-backs (%0d during flushes), %0d flushes", phase,
             total_fetches, total_writebacks, total_flush_writebacks, total_flushes);
    $display("%s: %0d fetch errors, %0d write-back errors, %0d resets", phase, total_read_errors,
             total_write_errors, total_resets);
    $display("%s: %0d fetch errors after a write-back, %0d write-back errors with joined ops",
             phase, total_refetch_errors, total_joined_write_errors);
    $display("%s: %0d answers with rsp_err, %0d fetch and write-back errors in one cycle", phase,
             total_error_lookups, total_double_errors);
    $display("%s: %0d rows dirty at a flush request checked, %0d rounds over five blocks of a set",
             phase, total_flush_rows, total_thrash_rounds);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle         = 0;
    last_progress = 0;
    issue_on      = 0;
    hot_only      = 0;
    pair_errors   = 0;
    open_limit    = 48;
    lookup_pct    = 45;
    offset_pct    = 35;
    read_pct      = 40;
    write_pct     = 35;
    reset_pct     = 15;
    flush_pct     = 1;
    read_err_pct  = 0;
    write_err_pct = 0;
    set_traffic(60, 30, 20, 80);
    cfg.table_base = AXI_ADDR_W'(64'h12_3456_7890);
    cfg.block_bits = 5'd12;
    rst_n          = 1'b0;
    do_reset(0, 4, 6, 6);

    // Conflicting sets, short latency
    run_phase("conflict", 45000);

    // Long write responses, so misses wait behind write-backs
    set_traffic(70, 30, 200, 90);
    write_lat_min = 60;
    run_phase("slow write-back", 45000);

    // Slow reads and backpressure, many merges into misses
    set_traffic(80, 40, 120, 40);
    read_lat_min = 30;
    run_phase("slow fill", 45000);

    // Error responses on fetches and write-backs
    set_traffic(60, 30, 40, 70);
    read_err_pct  = 8;
    write_err_pct = 8;
    run_phase("errors", 60000);

    // Dense errors, so fetch and write-back errors meet in one cycle
    set_traffic(70, 40, 30, 90);
    read_err_pct  = 50;
    write_err_pct = 50;
    pair_errors   = 1;
    run_phase("dense errors", 45000);
    pair_errors = 0;
    read_err_pct = 8;
    write_err_pct = 8;

    // Flushes under traffic
    flush_pct = 10;
    set_traffic(50, 50, 80, 70);
    run_phase("flushes", 60000);
    flush_pct = 1;

    // Reset under traffic, then an empty cache with a new table
    reset_under_traffic(3000, 2, 8, 8);
    hot_phase(2000);
    run_phase("after reset", 0);

    // Random tables and knobs, with resets under traffic
    for (int round = 0; round < 6; round++) begin
      int seq_pct;
      int fw_pct;
      int latency;
      int ready_pct;
      seq_pct   = int'($urandom_range(90, 30));
      fw_pct    = int'($urandom_range(60, 10));
      latency   = int'($urandom_range(150, 4));
      ready_pct = int'($urandom_range(100, 30));
      set_traffic(seq_pct, fw_pct, latency, ready_pct);
      read_err_pct  = int'($urandom_range(6));
      write_err_pct = int'($urandom_range(6));
      flush_pct     = int'($urandom_range(5));
      if (round % 2 == 1) begin
        reset_under_traffic(int'($urandom_range(20000, 100)), int'($urandom_range(4, 1)),
                            int'($urandom_range(9, 3)), int'($urandom_range(8)));
        hot_phase(500);
      end
      run_phase($sformatf("random %0d", round), 30000);
    end

    check(both_taken > 0, "no cycle with a handshake on both ports");
    $display("%0d cycles with a handshake on both ports, %0d operations checked for order",
             both_taken, order_checks);

    // Second operation swept over the pipeline and the fill of a first miss
    hold_sweep("sweep miss then write", REC_LOOKUP, REC_FW_WRITE, 4, 24);
    hold_sweep("sweep miss then read", REC_LOOKUP, REC_FW_READ, 4, 24);
    hold_sweep("sweep offset then read", REC_SET_OFFSET, REC_FW_READ, 4, 24);

    // Hit behind a flush that waits for a walk
    walk_wait("walk wait");

    // Firmware writes during the reset sweep, then lookups of their blocks
    sweep_writes("sweep writes, gap 0", 0);
    sweep_writes("sweep writes, gap 50", 50);
    print_phase("end");

    $display("tb_rec ENTRIES=%0d MSHRS=%0d seed %0d, %0d cycles", ENTRIES, MSHRS, seed, cycle);
    `EU_UNIT_SUMMARY("tb_rec", passed, failed)
  end

endmodule
