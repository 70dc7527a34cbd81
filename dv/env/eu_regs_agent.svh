// =============================================================================
// eu_regs_agent.svh : register map and firmware record commands
// =============================================================================

class eu_regs_agent;
  eu_apb_driver apb;
  eu_env_cfg    cfg;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam int ID = 'h0000;
  localparam int BUILD_UNITS = 'h0004;
  localparam int BUILD_JOBS = 'h0008;
  localparam int BUILD_SLOTS = 'h000C;
  localparam int BUILD_RECORDS = 'h0010;
  localparam int IRQ_STATUS = 'h0100;
  localparam int IRQ_ENABLE = 'h0104;
  localparam int RETRY_COUNT = 'h0200;
  localparam int SOFT_DELTA = 'h0204;
  localparam int BREAK_EVEN = 'h0208;
  localparam int ERASED_ZEROS = 'h020C;
  localparam int RETRY_TABLE = 'h0220;
  localparam int BF_LIMITS = 'h0300;
  localparam int BF_BOUND0 = 'h0304;
  localparam int BF_THRESH0 = 'h0310;
  localparam int MS_LIMITS = 'h0320;
  localparam int TICK_PRESCALE = 'h0400;
  localparam int DEADLINE_DEFAULT = 'h0404;
  localparam int DEADLINE_GUARD = 'h0408;
  localparam int TIME_US = 'h040C;
  localparam int HOST_LIMIT = 'h0500;
  localparam int PATROL_CAP = 'h0504;
  localparam int DIE_CREDITS = 'h0508;
  localparam int REC_CMD = 'h0610;
  localparam int REC_WDATA = 'h0614;
  localparam int REC_STATUS = 'h0618;
  localparam int REC_RDATA = 'h061C;
  localparam int REC_ERR_ADDR = 'h0620;
  localparam int FREE_SLOTS = 'h0700;
  localparam int JOBS = 'h0704;
  localparam int SECTIONS_FREE = 'h0708;
  localparam int DIE_IDLE_LO = 'h0710;
  localparam int DIE_IDLE_HI = 'h0714;
  localparam int DIE_CREDITS_OUT = 'h0718;
  localparam int STAT_CTRL = 'h0800;
  localparam int STAT_BASE = 'h0840;
  localparam int PATROL_CTRL = 'h0900;
  localparam int PATROL_PAGES = 'h0904;
  localparam int PATROL_STATUS = 'h0908;
  localparam int LLR_BASE = 'h1000;
  localparam int PATROL_LIST = 'h1800;

  // Interrupt status bits
  localparam int IRQ_PROTOCOL_ERROR = 0;
  localparam int IRQ_READ_FAIL = 1;
  localparam int IRQ_LATE_PLANE = 2;
  localparam int IRQ_MISCORRECTION = 3;
  localparam int IRQ_DUP_CLAIM = 4;
  localparam int IRQ_UNCORRECTABLE = 5;
  localparam int IRQ_DEADLINE = 6;
  localparam int IRQ_RECORD_ERROR = 7;
  localparam int IRQ_ENC_LENGTH = 8;
  localparam int IRQ_FW_DONE = 9;
  localparam int IRQ_PATROL_DONE = 10;
  localparam int IRQ_REBUILD_GUARD = 11;

  // Statistics counters
  localparam int STAT_PROTOCOL_ERROR = 0;
  localparam int STAT_READ_FAIL = 1;
  localparam int STAT_LATE_PLANE = 2;
  localparam int STAT_PLANE_STORED = 3;
  localparam int STAT_CPL_CLEAN = 4;
  localparam int STAT_CPL_CORRECTED = 5;
  localparam int STAT_CPL_STATUS = 6;
  localparam int STAT_MISCORRECTION = 7;
  localparam int STAT_DUP_CLAIM = 8;
  localparam int STAT_DEC_FAIL = 9;
  localparam int STAT_ACCEPTED = 10;
  localparam int STAT_RETRY = 11;
  localparam int STAT_UNCORRECTABLE = 12;
  localparam int STAT_DEADLINE = 13;
  localparam int STAT_ERASED = 14;
  localparam int STAT_REC_HIT = 15;
  localparam int STAT_REC_MISS = 16;
  localparam int STAT_REC_WRITEBACK = 17;
  localparam int STAT_RECORD_ERROR = 18;
  localparam int STAT_ENC_DONE = 19;
  localparam int STAT_ENC_LENGTH_ERROR = 20;
  localparam int STAT_REBUILD_START = 21;
  localparam int STAT_REBUILT = 22;
  localparam int STAT_REBUILD_FAIL = 23;
  localparam int STAT_MEMBER = 24;
  localparam int STAT_PATROL_READ = 25;
  localparam int STAT_PATROL_BLOCK = 26;
  localparam int STAT_PATROL_PASS = 27;
  localparam int STAT_REBUILD_GUARD = 28;

  // Counters in the map, so STAT_BASE + 4 * STAT_COUNT is the first unmapped word
  localparam int STAT_COUNT = 29;

  localparam int REC_OP_READ = 0;
  localparam int REC_OP_WRITE = 1;
  localparam int REC_OP_RESET = 2;
  localparam int REC_OP_FLUSH = 3;

  function new(eu_apb_driver apb, eu_env_cfg cfg);
    this.apb = apb;
    this.cfg = cfg;
  endfunction

  task write(int addr, bit [31:0] data);
    apb.write(addr, data);
  endtask

  task read(int addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  task stat(int index, output int value);
    bit [31:0] data;
    apb.read(STAT_BASE + 4 * index, data);
    value = int'(data);
  endtask

  task irq_status(output bit [31:0] value);
    apb.read(IRQ_STATUS, value);
  endtask

  // ---------------------------------------------------------------------------
  // Settings mirrored into the configuration the scoreboard predicts with
  // ---------------------------------------------------------------------------
  task set_bf_limits(int max_iter, int stall_limit);
    apb.write(BF_LIMITS, {18'd0, 6'(stall_limit), 2'd0, 6'(max_iter)});
    cfg.bf.max_iter    = max_iter;
    cfg.bf.stall_limit = stall_limit;
  endtask

  task set_bf_bound(int index, int weight);
    apb.write(BF_BOUND0 + 4 * index, {19'd0, 13'(weight)});
    cfg.bf.weight_bound[index] = weight & 'h1FFF;
  endtask

  // Thresholds of one level, by column class
  task set_bf_thresh(int level, int class0, int class1, int class2);
    apb.write(BF_THRESH0 + 4 * level, {13'd0, 3'(class2), 5'd0, 3'(class1), 5'd0, 3'(class0)});
    cfg.bf.thresh[level] = '{class0 & 7, class1 & 7, class2 & 7};
  endtask

  task set_retry_count(int count);
    apb.write(RETRY_COUNT, 32'(count));
    cfg.retry_count = count > 8 ? 8 : count;
  endtask

  task set_soft_delta(int delta);
    apb.write(SOFT_DELTA, {24'd0, 8'(delta)});
    cfg.soft_delta = delta;
  endtask

  task set_break_even(int pages);
    apb.write(BREAK_EVEN, {20'd0, 12'(pages)});
    cfg.break_even = pages;
  endtask

  task set_ms_limits(int max_iter, int offset);
    apb.write(MS_LIMITS, {19'd0, 5'(offset), 2'd0, 6'(max_iter)});
    cfg.ms.max_iter = max_iter;
    cfg.ms.offset   = offset;
  endtask

  // Eight signed entries, codes 0 to 3 in the low word
  task set_llr_table(int table_index, int entries[eu_pkg::LLR_CODES]);
    bit [31:0] words[2];
    foreach (entries[code]) begin
      words[code/4][8*(code%4)+:8] = {3'd0, 5'(entries[code])};
    end
    apb.write(LLR_BASE + 8 * table_index, words[0]);
    apb.write(LLR_BASE + 8 * table_index + 4, words[1]);
    cfg.llr[table_index] = entries;
  endtask

  task set_deadline_guard(int us);
    apb.write(DEADLINE_GUARD, 32'(us));
    cfg.deadline_guard = us;
  endtask

  task set_deadline_default(int us);
    apb.write(DEADLINE_DEFAULT, 32'(us));
    cfg.deadline_default = us;
  endtask

  task set_patrol_cap(int cap);
    apb.write(PATROL_CAP, 32'(cap));
    cfg.patrol_cap = cap;
  endtask

  // ---------------------------------------------------------------------------
  // Patrol list and pass control
  // ---------------------------------------------------------------------------
  task set_patrol_entry(int index, int die, int block);
    apb.write(PATROL_LIST + 4 * index, {10'd0, die[5:0], block[15:0]});
  endtask

  // LENGTH is written alone, so no pass starts or stops
  task set_patrol_length(int length);
    apb.write(PATROL_CTRL, {17'd0, length[6:0], 8'd0});
  endtask

  task set_patrol_pages(int pages);
    apb.write(PATROL_PAGES, {19'd0, pages[12:0]});
    cfg.patrol_pages = pages == 0 ? 1 : pages;
  endtask

  task patrol_start(int length);
    apb.write(PATROL_CTRL, {17'd0, length[6:0], 8'd1});
  endtask

  task patrol_stop(int length);
    apb.write(PATROL_CTRL, {17'd0, length[6:0], 8'd2});
  endtask

  task patrol_status(output bit busy, output int next, output int passes);
    bit [31:0] value;
    apb.read(PATROL_STATUS, value);
    busy   = value[0];
    next   = int'(value[14:8]);
    passes = int'(value[31:16]);
  endtask

  task die_idle(int die, output bit idle);
    bit [31:0] value;
    apb.read(die < 32 ? DIE_IDLE_LO : DIE_IDLE_HI, value);
    idle = value[die%32];
  endtask

  // ---------------------------------------------------------------------------
  // Firmware record commands
  // ---------------------------------------------------------------------------
  task command(int op, int die, int block, output bit error);
    bit [31:0] status;
    int        polls = 0;
    apb.write(REC_CMD, {block[15:0], 2'd0, die[5:0], 6'd0, op[1:0]});
    do begin
      apb.read(REC_STATUS, status);
      polls++;
    end while (status[0] && polls < 2000);
    eu_check::check(!status[0], $sformatf(
                    "record command %0d on die %0d block %0d ended", op, die, block));
    error = status[1];
  endtask

  task record_read(int die, int block, output eu_pkg::eu_record_t record);
    bit        error;
    bit [31:0] data;
    command(REC_OP_READ, die, block, error);
    apb.read(REC_RDATA, data);
    record = eu_pkg::eu_record_t'(data);
  endtask

  task record_write(int die, int block, eu_pkg::eu_record_t record);
    bit error;
    apb.write(REC_WDATA, record);
    command(REC_OP_WRITE, die, block, error);
    eu_check::check(!error, "record write leaves REC_STATUS.ERR clear");
  endtask

  task record_reset(int die, int block);
    bit error;
    command(REC_OP_RESET, die, block, error);
    eu_check::check(!error, "record reset leaves REC_STATUS.ERR clear");
  endtask

  task flush(output bit error);
    command(REC_OP_FLUSH, 0, 0, error);
  endtask

  task record_error(output bit seen);
    bit [31:0] status;
    apb.read(IRQ_STATUS, status);
    seen = status[IRQ_RECORD_ERROR];
  endtask
endclass
