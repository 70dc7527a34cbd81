// =============================================================================
// eu_case_file.svh : case file writer for the gate-level replay
// =============================================================================

typedef class eu_scoreboard;
typedef class eu_prediction;
typedef class eu_dram_model;

// -----------------------------------------------------------------------------
// One step of the replay sequence
// -----------------------------------------------------------------------------
class eu_case_step;
  string     kind;
  int        addr;
  bit [31:0] data;
  bit [31:0] mask;
  bit [ 3:0] strb;
  bit [ 2:0] prot;
  bit        error;
  bit        expected;
  longint    cycles;
  int        completions;
  eu_job     job;
endclass

// -----------------------------------------------------------------------------
// One descriptor and the planes that answered it
// -----------------------------------------------------------------------------
class eu_case_read;
  eu_read   read;
  int       die;
  int       block;
  int       page;
  int       cw;
  int       offset;
  int       occurrence;
  bit       sensings;
  int       soft_delta;
  int       pool;
  bit       patrol;
  eu_beat_t beats [3][$];
  bit       errors[3][$];
  bit       sent  [3];
endclass

// Value a read of an address must return, for reads the test leaves open
class eu_case_expect;
  bit [31:0] value;
  bit [31:0] mask;
  bit        poll;
  longint    cycles;
endclass

class eu_case_file;
  eu_env_cfg     cfg;
  eu_scoreboard  board;
  eu_dram_model  dram;
  string         path;
  string         test_name;
  longint        watchdog;

  eu_case_step   steps      [$];
  eu_case_read   reads      [$];
  eu_job         jobs       [$];
  int            occurrences[string];
  eu_case_expect by_addr    [int];
  bit    [127:0] start_mem  [longint];
  bit            mem_taken;
  int            waited;

  function new(string path, string test_name, longint watchdog, eu_env_cfg cfg,
               eu_scoreboard board, eu_dram_model dram);
    this.path      = path;
    this.test_name = test_name;
    this.watchdog  = watchdog;
    this.cfg       = cfg;
    this.board     = board;
    this.dram      = dram;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A step taken after a completion waits for that completion in the replay
  function eu_case_step add_step(string kind);
    eu_case_step step;
    if (board.completions > waited) begin
      step             = new();
      step.kind        = "wait";
      step.completions = int'(board.completions);
      steps.push_back(step);
      waited = int'(board.completions);
    end
    step      = new();
    step.kind = kind;
    steps.push_back(step);
    return step;
  endfunction

  function void apb_write(int addr, bit [31:0] data, bit [3:0] strb, bit [2:0] prot, bit error);
    eu_case_step step = add_step("apb_write");
    step.addr  = addr;
    step.data  = data;
    step.strb  = strb;
    step.prot  = prot;
    step.error = error;
  endfunction

  // Repeated reads of a polled address fold into one poll step
  function void apb_read(int addr, bit [2:0] prot, bit error);
    eu_case_step step;
    eu_case_step last = steps.size() > 0 ? steps[$] : null;
    if (by_addr.exists(addr) && by_addr[addr].poll) begin
      if (last != null && last.kind == "apb_poll" && last.addr == addr
          && board.completions == waited)
        return;
      step          = add_step("apb_poll");
      step.cycles   = by_addr[addr].cycles;
    end else begin
      step = add_step("apb_read");
    end
    step.addr  = addr;
    step.prot  = prot;
    step.error = error;
    if (by_addr.exists(addr)) begin
      step.data     = by_addr[addr].value;
      step.mask     = by_addr[addr].mask;
      step.expected = 1'b1;
    end
  endfunction

  // Expected value of the read just made
  function void expect_read(bit [31:0] value, bit [31:0] mask = '1);
    eu_case_step last = steps.size() > 0 ? steps[$] : null;
    if (last == null || last.kind != "apb_read") begin
      eu_check::fail("case file: an expected value with no read before it");
      return;
    end
    last.data     = value;
    last.mask     = mask;
    last.expected = 1'b1;
  endfunction

  // Expected value of every later read of an address that no test call sets
  function void expect_at(int addr, bit [31:0] value, bit [31:0] mask, bit poll = 0,
                          longint cycles = 0);
    eu_case_expect item = new();
    item.value    = value;
    item.mask     = mask;
    item.poll     = poll;
    item.cycles   = cycles;
    by_addr[addr] = item;
  endfunction

  // Records a test wrote to DRAM before the first request
  function void request(eu_job job);
    eu_case_step step;
    if (!mem_taken) begin
      start_mem = dram.mem;
      mem_taken = 1'b1;
    end
    step     = add_step("request");
    step.job = job;
    jobs.push_back(job);
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptors and planes
  // ---------------------------------------------------------------------------
  // The key and fields are those the model expects of the descriptor. A
  // patrol read is one hard sensing at offset 0 from the normal pool.
  function void descriptor(eu_read read);
    eu_case_read item = new();
    eu_job       owner = read.owner;
    string       key;
    item.read = read;
    if (owner != null) begin
      item.die        = owner.die;
      item.block      = owner.block;
      item.page       = owner.page;
      item.cw         = owner.cw;
      item.offset     = cfg.read_offset(owner.ptype, read.entry);
      item.sensings   = (read.index == 0 && owner.upfront) || read.soft_rung;
      item.soft_delta = item.sensings ? cfg.soft_delta : 0;
      item.pool       = item.sensings ? int'(eu_pkg::POOL_SOFT) :
                        owner.member ? int'(eu_pkg::POOL_REBUILD) : int'(eu_pkg::POOL_NORMAL);
    end else if (read.patrol) begin
      item.die    = read.die;
      item.block  = read.block;
      item.page   = read.page;
      item.cw     = read.cw;
      item.patrol = 1'b1;
    end else begin
      eu_check::fail($sformatf(
                     "case file: descriptor job %0d die %0d block %0d page %0d of an ended job",
                     read.job, read.die, read.block, read.page));
    end
    key = $sformatf("%0d %0d %0d %0d %0d", item.die, item.block, item.page, item.cw, item.offset);
    item.occurrence  = occurrences.exists(key) ? occurrences[key] : 0;
    occurrences[key] = item.occurrence + 1;
    reads.push_back(item);
  endfunction

  function void plane(eu_read read, int plane, const ref eu_beat_t beats[$],
                      const ref bit errors[$]);
    for (int i = reads.size() - 1; i >= 0; i--) begin
      if (reads[i].read == read) begin
        reads[i].beats[plane]  = beats;
        reads[i].errors[plane] = errors;
        reads[i].sent[plane]   = 1'b1;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected completions
  // ---------------------------------------------------------------------------
  function void write_completion(int fd, eu_job job);
    eu_prediction p = board.predict(job);
    bit           data = p.outcome inside {eu_pkg::OUTCOME_CLEAN, eu_pkg::OUTCOME_CORRECTED};
    if (job.done && job.outcome == eu_pkg::OUTCOME_DEADLINE) begin
      eu_check::fail($sformatf("case file: %s ended by its deadline, which no model predicts",
                               job.name()));
      return;
    end
    if (!p.complete) begin
      eu_check::fail($sformatf("case file: the model has no result for %s", job.name()));
      return;
    end
    $fdisplay(fd, "completion %04h %0d %0d %0d %0d %0d %0d %0d", job.tag[15:0],
              data ? eu_pkg::HOST_BEATS : 1, int'(p.outcome), int'(p.path), p.retries,
              p.iterations, p.corrected, {data || p.corrected_known, data || p.iterations_known});
    if (data) foreach (p.data[b]) $fdisplay(fd, "%h", p.data[b]);
    else $fdisplay(fd, "%h", eu_beat_t'(0));
  endfunction

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  function void write_read(int fd, eu_case_read item);
    int planes = item.sensings ? 3 : 1;
    $fdisplay(fd, "read %02h %04h %03h %0d %02h %0d %0d %02h %0d %0d %0d", item.die[5:0],
              item.block[15:0], item.page[11:0], item.cw, item.offset[7:0], item.occurrence,
              item.sensings, item.soft_delta[7:0], item.pool, item.patrol, planes);
    for (int p = 0; p < planes; p++) begin
      if (!item.sent[p]) begin
        eu_check::fail($sformatf("case file: plane %0d of a die %0d block %0d read never sent", p,
                                 item.die, item.block));
        return;
      end
      $fdisplay(fd, "plane %0d %0d", p, item.beats[p].size());
      foreach (item.beats[p][b]) $fdisplay(fd, "%0d %h", item.errors[p][b], item.beats[p][b]);
    end
  endfunction

  function void write_step(int fd, eu_case_step step);
    eu_job job = step.job;
    case (step.kind)
      "wait": $fdisplay(fd, "wait %0d", step.completions);
      "apb_write":
      $fdisplay(fd, "apb_write %04h %08h %1h %1h %0d", step.addr[15:0], step.data, step.strb,
                step.prot, step.error);
      "apb_read":
      $fdisplay(fd, "apb_read %04h %08h %08h %1h %0d", step.addr[15:0], step.data, step.mask,
                step.prot, step.error);
      "apb_poll":
      $fdisplay(fd, "apb_poll %04h %08h %08h %1h %0d", step.addr[15:0], step.data, step.mask,
                step.prot, step.cycles);
      default:
      $fdisplay(fd, "request %04h %02h %04h %03h %0d %0d %0d %1h %08h", job.tag[15:0],
                job.die[5:0], job.block[15:0], job.page[11:0], job.cw, job.ptype, job.stripe_en,
                job.stripe_group[3:0], job.deadline[31:0]);
    endcase
  endfunction

  // Only a run that passed is written, because a failed run gives no model
  // result to trust
  function void write();
    int fd;
    foreach (steps[i]) begin
      if ((steps[i].kind == "apb_read" || steps[i].kind == "apb_poll") && !steps[i].expected)
        eu_check::fail($sformatf("case file: read of %h has no expected value", steps[i].addr));
    end
    if (eu_check::failed > 0) begin
      $display("case file %s not written, the run has failures", path);
      return;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      eu_check::fail($sformatf("case file %s cannot be opened", path));
      return;
    end

    $fdisplay(fd, "case %s %s", test_name, cfg.small_build ? "small" : "large");
    $fdisplay(fd, "watchdog %0d", watchdog);
    $fdisplay(fd, "pools %0d %0d %0d", cfg.pool_size[0], cfg.pool_size[1], cfg.pool_size[2]);
    $fdisplay(fd, "die_credits %0d", cfg.die_credits);
    foreach (start_mem[word]) $fdisplay(fd, "mem %010h %h", word[39:0], start_mem[word]);
    foreach (reads[i]) write_read(fd, reads[i]);
    foreach (jobs[i]) write_completion(fd, jobs[i]);
    foreach (steps[i]) write_step(fd, steps[i]);
    $fdisplay(fd, "end");
    $fclose(fd);
    $display("case file %s: %0d steps, %0d reads, %0d jobs", path, steps.size(), reads.size(),
             jobs.size());
  endfunction
endclass
