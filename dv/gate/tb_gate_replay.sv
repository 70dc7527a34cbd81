// =============================================================================
// tb_gate_replay.sv : build top driven from a class-testbench case file
// =============================================================================

`timescale 1ns / 10ps

// The neighbours are behavioural processes that assign blocking at the clock
// edges, and case-file fields are read as integers into narrower ports
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_gate_replay;
  import eu_pkg::*;

  // ---------------------------------------------------------------------------
  // Table sizes and neighbour timing
  // ---------------------------------------------------------------------------
  localparam int RESET_CYCLES   = 8;
  localparam int CASE_STEPS      = 1024;
  localparam int CASE_READS      = 64;
  localparam int CASE_PLANES     = 3 * CASE_READS;
  localparam int CASE_BEATS      = CASE_PLANES * 96;
  localparam int CASE_JOBS       = 64;
  localparam int CASE_HOST_BEATS = CASE_JOBS * HOST_BEATS;
  localparam int CASE_WORDS      = 1024;
  localparam int QUEUE_DEPTH    = 32;
  localparam int SENSE_CYCLES   = 24;
  localparam int DRAM_CYCLES    = 20;
  localparam int IDLE_CYCLES    = 2000;
  localparam int STATUS_W       = $bits(eu_status_t);

  localparam int STEP_WAIT      = 0;
  localparam int STEP_WRITE     = 1;
  localparam int STEP_READ      = 2;
  localparam int STEP_POLL      = 3;
  localparam int STEP_REQUEST   = 4;

  // Kinds of expectation, each counted as the case file gives it and as it is compared
  localparam int KIND_HOST_BEAT  = 0;
  localparam int KIND_STATUS     = 1;
  localparam int KIND_DESCRIPTOR = 2;
  localparam int KIND_APB_DATA   = 3;
  localparam int KIND_APB_ERROR  = 4;
  localparam int KIND_APB_POLL   = 5;
  localparam int KIND_CREDITS    = 6;
  localparam int KINDS           = 7;

  // Register accesses and pool sizes of the idle run, from the register map
  localparam int                  IDLE_RUN_CYCLES = 120;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID          = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD_JOBS  = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE  = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY_COUNT = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOBS        = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED    = 16'h0050;
  localparam logic [APB_DATA_W-1:0] ID_VALUE         = 32'h4555_4C44;
  localparam logic [APB_DATA_W-1:0] IRQ_ALL          = 32'h0000_0FFF;
`ifdef EU_SMALL
  localparam                        BUILD            = "small";
  localparam logic [APB_DATA_W-1:0] BUILD_JOBS_VALUE = {16'd32, 16'd64};
  localparam int                    NORMAL_SLOTS     = 10;
  localparam int                    SOFT_SLOTS       = 2;
  localparam int                    REBUILD_SLOTS    = 4;
`else
  localparam                        BUILD            = "large";
  localparam logic [APB_DATA_W-1:0] BUILD_JOBS_VALUE = {16'd64, 16'd256};
  localparam int                    NORMAL_SLOTS     = 48;
  localparam int                    SOFT_SLOTS       = 8;
  localparam int                    REBUILD_SLOTS    = 8;
`endif

  `include "eu_gate_ports.svh"

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  integer                  cycle;
  integer                  passed;
  integer                  failed;
  bit                      running;
  bit                      driving;
  bit                      xcheck;
  bit                      idle_run;
  integer                  job_limit;
  integer                  watchdog;
  integer                  unknown_bits;
  string                   case_path;

  // Check counts
  integer                  given           [KINDS];
  integer                  replayed        [KINDS];
  integer                  compared        [KINDS];
  integer                  cycle_checks;

  integer                  pool_size       [NUM_POOLS];
  integer                  die_credits;
  integer                  credits         [NUM_POOLS];
  integer                  die_busy        [MAX_DIES];

  // Steps
  integer                  step_count;
  integer                  step_kind       [CASE_STEPS];
  logic   [          15:0] step_addr       [CASE_STEPS];
  logic   [          31:0] step_data       [CASE_STEPS];
  logic   [          31:0] step_mask       [CASE_STEPS];
  logic   [           3:0] step_strb       [CASE_STEPS];
  logic   [           2:0] step_prot       [CASE_STEPS];
  integer                  step_value      [CASE_STEPS];
  logic   [     TAG_W-1:0] step_tag        [CASE_STEPS];
  logic   [     DIE_W-1:0] step_die        [CASE_STEPS];
  logic   [   BLOCK_W-1:0] step_block      [CASE_STEPS];
  logic   [    PAGE_W-1:0] step_page       [CASE_STEPS];
  logic   [     CWI_W-1:0] step_cw         [CASE_STEPS];
  logic   [   PTYPE_W-1:0] step_ptype      [CASE_STEPS];
  logic                    step_stripe_en  [CASE_STEPS];
  logic   [   GROUP_W-1:0] step_group      [CASE_STEPS];
  logic   [DEADLINE_W-1:0] step_deadline   [CASE_STEPS];

  // Reads and their planes
  integer                  read_count;
  integer                  beat_count;
  logic   [     DIE_W-1:0] read_die        [CASE_READS];
  logic   [   BLOCK_W-1:0] read_block      [CASE_READS];
  logic   [    PAGE_W-1:0] read_page       [CASE_READS];
  logic   [     CWI_W-1:0] read_cw         [CASE_READS];
  logic   [  OFFSET_W-1:0] read_offset     [CASE_READS];
  integer                  read_occurrence [CASE_READS];
  logic                    read_sensings   [CASE_READS];
  logic   [  OFFSET_W-1:0] read_delta      [CASE_READS];
  integer                  read_pool       [CASE_READS];
  logic                    read_patrol     [CASE_READS];
  integer                  read_planes     [CASE_READS];
  bit                      read_used       [CASE_READS];
  integer                  plane_first     [CASE_PLANES];
  integer                  plane_beats     [CASE_PLANES];
  logic   [    BEAT_W-1:0] beat_data       [CASE_BEATS];
  logic                    beat_error      [CASE_BEATS];

  // Expected completions
  integer                  job_count;
  integer                  host_beat_count;
  logic   [     TAG_W-1:0] job_tag         [CASE_JOBS];
  integer                  job_beats       [CASE_JOBS];
  integer                  job_outcome     [CASE_JOBS];
  integer                  job_path        [CASE_JOBS];
  integer                  job_retries     [CASE_JOBS];
  integer                  job_iterations  [CASE_JOBS];
  integer                  job_corrected   [CASE_JOBS];
  integer                  job_known       [CASE_JOBS];
  integer                  job_first       [CASE_JOBS];
  bit                      job_issued      [CASE_JOBS];
  bit                      job_done        [CASE_JOBS];
  integer                  job_received    [CASE_JOBS];
  logic   [    BEAT_W-1:0] host_beat       [CASE_HOST_BEATS];
  integer                  issued;
  integer                  completed;

  // Record memory
  integer                  word_count;
  logic   [AXI_ADDR_W-1:0] word_addr       [CASE_WORDS];
  logic   [AXI_DATA_W-1:0] word_data       [CASE_WORDS];

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
`ifdef EU_SMALL
  eu_top_small u_top (.*);
`else
  eu_top_large u_top (.*);
`endif

  // ---------------------------------------------------------------------------
  // Clock, checks and end of run
  // ---------------------------------------------------------------------------
  initial forever #1.25 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic string kind_name(input int kind);
    case (kind)
      KIND_HOST_BEAT:  return "host beats";
      KIND_STATUS:     return "completion status";
      KIND_DESCRIPTOR: return "descriptors";
      KIND_APB_DATA:   return "APB read data";
      KIND_APB_ERROR:  return "APB PSLVERR";
      KIND_APB_POLL:   return "APB polls";
      default:         return "credits home";
    endcase
  endfunction

  function automatic string padded(input string text, input int width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  // Every check is either an expectation of a kind, a per-cycle check or a
  // protocol check (handshakes, the case file and the end of run). The
  // per-cycle checks grow with the run, the others do not.
  task automatic show_counts();
    integer expectations;
    expectations = 0;
    $display("%s %8s %9s %9s", padded("expectation", 20), "given", "replayed", "compared");
    for (int k = 0; k < KINDS; k++) begin
      $display("%s %8d %9d %9d", padded(kind_name(k), 20), given[k], replayed[k], compared[k]);
      expectations = expectations + compared[k];
    end
    $display("checks: %0d of expectations, %0d of protocol, %0d per cycle", expectations,
             passed + failed - expectations - cycle_checks, cycle_checks);
  endtask

  task automatic finish_run();
    $display("figures: %0d cycles, %0d jobs issued and %0d completed of %0d, %0d unknown data bits",
             cycle, issued, completed, job_count, unknown_bits);
    show_counts();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "replay of %s failed", case_path);
    $finish;
  endtask

  // The first failure ends the run
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $display("FAIL cycle %0d: %s", cycle, what);
      finish_run();
    end
  endtask

  task automatic check_expected(input int kind, input bit ok, input string what);
    compared[kind] = compared[kind] + 1;
    check(ok, what);
  endtask

  task automatic check_cycle(input bit ok, input string what);
    cycle_checks = cycle_checks + 1;
    check(ok, what);
  endtask

  // Data bits compared with the model. In the X mode an unknown bit is
  // counted and only the known bits must match.
  function automatic bit same_data(input logic [BEAT_W-1:0] seen, input logic [BEAT_W-1:0] want);
    if (!xcheck) return seen === want;
    for (int b = 0; b < BEAT_W; b++) begin
      if (seen[b] !== 1'b0 && seen[b] !== 1'b1) unknown_bits = unknown_bits + 1;
      else if (seen[b] !== want[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (running && cycle > watchdog) begin
      for (int j = 0; j < job_count; j++) begin
        if (job_issued[j] && !job_done[j]) begin
          $display("  tag %h: %0d of %0d beats received", job_tag[j], job_received[j],
                   job_beats[j]);
        end
      end
      check_cycle(1'b0, $sformatf("cycle watchdog of %0d cycles, %0d of %0d issued jobs completed",
                                  watchdog, completed, issued));
    end
  end

  // Icarus 13 gives $isunknown of a concatenation as 1 even when every bit
  // is known, so unknown bits are found by reduction instead.
  function automatic bit unknown(input logic [BEAT_W-1:0] value);
    return (^value) === 1'bx;
  endfunction

  // Every neighbour samples 1 ns after the falling edge, where the outputs
  // of the last rising edge and of the inputs driven at the falling edge
  // have settled, and drives its next values at the following falling edge.
  always @(negedge clk) begin
    #1;
    if (running) begin
      if (unknown(control())) show_control();
      check_cycle(!unknown(control()), "control output known");
    end
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  task automatic expect_fields(input integer code, input integer count, input string what);
    if (code != count) begin
      failed = failed + 1;
      $display("FAIL case file %s: unparsed %s line (%0d of %0d fields)", case_path, what, code,
               count);
      finish_run();
    end
  endtask

  task automatic load_plane(input integer fd, input integer index);
    integer              code;
    integer              plane_index;
    integer              beats;
    integer              error;
    logic   [   8*8-1:0] word;
    logic   [BEAT_W-1:0] data;
    code = $fscanf(fd, "%s %d %d", word, plane_index, beats);
    expect_fields(code, 3, "plane");
    check(word == "plane" && plane_index == index % 3, $sformatf(
          "plane %0d line in its place after a read line", plane_index));
    plane_first[index] = beat_count;
    plane_beats[index] = beats;
    for (int b = 0; b < beats; b++) begin
      code = $fscanf(fd, "%d %h", error, data);
      expect_fields(code, 2, "plane beat");
      check(beat_count < CASE_BEATS, "read beats within the table");
      beat_data[beat_count]  = data;
      beat_error[beat_count] = error != 0;
      beat_count             = beat_count + 1;
    end
  endtask

  task automatic load_case();
    integer              fd;
    integer              code;
    bit                  done;
    logic [    8*16-1:0] word;
    logic [    8*16-1:0] name;
    integer              value   [11];
    logic [  BEAT_W-1:0] data;
    logic [AXI_ADDR_W-1:0] address;
    logic [AXI_DATA_W-1:0] contents;

    fd = $fopen(case_path, "r");
    check(fd != 0, $sformatf("case file %s opened", case_path));
    done = 1'b0;
    while (!done) begin
      code = $fscanf(fd, "%s", word);
      expect_fields(code, 1, "first");
      if (word == "end") begin
        done = 1'b1;
      end else if (word == "case") begin
        code = $fscanf(fd, "%s %s", name, word);
        expect_fields(code, 2, "case");
        check(word == BUILD, $sformatf("case file of the %0s build, this bench is %0s", word,
                                       BUILD));
        $display("case %0s of test %0s", case_path, name);
      end else if (word == "watchdog") begin
        code = $fscanf(fd, "%d", value[0]);
        expect_fields(code, 1, "watchdog");
        if (!$value$plusargs("CYCLES=%d", watchdog)) watchdog = value[0];
      end else if (word == "pools") begin
        code = $fscanf(fd, "%d %d %d", pool_size[0], pool_size[1], pool_size[2]);
        expect_fields(code, 3, "pools");
        given[KIND_CREDITS] = given[KIND_CREDITS] + NUM_POOLS;
      end else if (word == "die_credits") begin
        code = $fscanf(fd, "%d", die_credits);
        expect_fields(code, 1, "die_credits");
        given[KIND_CREDITS] = given[KIND_CREDITS] + 1;
      end else if (word == "mem") begin
        code = $fscanf(fd, "%h %h", address, contents);
        expect_fields(code, 2, "mem");
        check(word_count < CASE_WORDS, "record words within the table");
        word_addr[word_count] = address;
        word_data[word_count] = contents;
        word_count            = word_count + 1;
      end else if (word == "read") begin
        check(read_count < CASE_READS, "reads within the table");
        code = $fscanf(fd, "%h %h %h %d %h %d %d %h %d %d %d", value[0], value[1], value[2],
                       value[3], value[4], value[5], value[6], value[7], value[8], value[9],
                       value[10]);
        expect_fields(code, 11, "read");
        read_die[read_count]        = value[0];
        read_block[read_count]      = value[1];
        read_page[read_count]       = value[2];
        read_cw[read_count]         = value[3];
        read_offset[read_count]     = value[4];
        read_occurrence[read_count] = value[5];
        read_sensings[read_count]   = value[6];
        read_delta[read_count]      = value[7];
        read_pool[read_count]       = value[8];
        read_patrol[read_count]     = value[9];
        read_planes[read_count]     = value[10];
        read_used[read_count]       = 1'b0;
        given[KIND_DESCRIPTOR]      = given[KIND_DESCRIPTOR] + 1;
        for (int p = 0; p < value[10]; p++) load_plane(fd, 3 * read_count + p);
        read_count = read_count + 1;
      end else if (word == "completion") begin
        check(job_count < CASE_JOBS, "jobs within the table");
        code = $fscanf(fd, "%h %d %d %d %d %d %d %d", value[0], value[1], value[2], value[3],
                       value[4], value[5], value[6], value[7]);
        expect_fields(code, 8, "completion");
        job_tag[job_count]        = value[0];
        job_beats[job_count]      = value[1];
        job_outcome[job_count]    = value[2];
        job_path[job_count]       = value[3];
        job_retries[job_count]    = value[4];
        job_iterations[job_count] = value[5];
        job_corrected[job_count]  = value[6];
        job_known[job_count]      = value[7];
        job_first[job_count]      = host_beat_count;
        job_issued[job_count]     = 1'b0;
        job_done[job_count]       = 1'b0;
        job_received[job_count]   = 0;
        given[KIND_STATUS]        = given[KIND_STATUS] + 1;
        given[KIND_HOST_BEAT]     = given[KIND_HOST_BEAT] + value[1];
        for (int b = 0; b < value[1]; b++) begin
          code = $fscanf(fd, "%h", data);
          expect_fields(code, 1, "host beat");
          check(host_beat_count < CASE_HOST_BEATS, "host beats within the table");
          host_beat[host_beat_count] = data;
          host_beat_count            = host_beat_count + 1;
        end
        job_count = job_count + 1;
      end else begin
        check(step_count < CASE_STEPS, "steps within the table");
        if (word == "wait") begin
          step_kind[step_count] = STEP_WAIT;
          code = $fscanf(fd, "%d", step_value[step_count]);
          expect_fields(code, 1, "wait");
        end else if (word == "apb_write") begin
          step_kind[step_count] = STEP_WRITE;
          code = $fscanf(fd, "%h %h %h %h %d", step_addr[step_count], step_data[step_count],
                         step_strb[step_count], step_prot[step_count], step_value[step_count]);
          expect_fields(code, 5, "apb_write");
          given[KIND_APB_ERROR] = given[KIND_APB_ERROR] + 1;
        end else if (word == "apb_read" || word == "apb_poll") begin
          step_kind[step_count] = word == "apb_read" ? STEP_READ : STEP_POLL;
          code = $fscanf(fd, "%h %h %h %h %d", step_addr[step_count], step_data[step_count],
                         step_mask[step_count], step_prot[step_count], step_value[step_count]);
          expect_fields(code, 5, "apb_read");
          if (word == "apb_read") begin
            given[KIND_APB_DATA]  = given[KIND_APB_DATA] + 1;
            given[KIND_APB_ERROR] = given[KIND_APB_ERROR] + 1;
          end else begin
            given[KIND_APB_POLL] = given[KIND_APB_POLL] + 1;
          end
        end else if (word == "request") begin
          step_kind[step_count] = STEP_REQUEST;
          code = $fscanf(fd, "%h %h %h %h %d %d %d %h %h", step_tag[step_count],
                         step_die[step_count], step_block[step_count], step_page[step_count],
                         step_cw[step_count], step_ptype[step_count],
                         step_stripe_en[step_count], step_group[step_count],
                         step_deadline[step_count]);
          expect_fields(code, 9, "request");
        end else begin
          check(1'b0, $sformatf("case file line %0s known", word));
        end
        step_count = step_count + 1;
      end
    end
    $fclose(fd);
    $display("case: %0d steps, %0d reads, %0d plane beats, %0d jobs, %0d record words",
             step_count, read_count, beat_count, job_count, word_count);
  endtask

  // ---------------------------------------------------------------------------
  // Idle run
  // ---------------------------------------------------------------------------
  // A few register accesses with the streams idle, which needs no case file
  task automatic add_access(input integer kind, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data, input bit error);
    step_kind[step_count]  = kind;
    step_addr[step_count]  = addr;
    step_data[step_count]  = data;
    step_mask[step_count]  = '1;
    step_strb[step_count]  = 4'hF;
    step_prot[step_count]  = 3'd0;
    step_value[step_count] = error;
    step_count             = step_count + 1;
    if (kind == STEP_READ) given[KIND_APB_DATA] = given[KIND_APB_DATA] + 1;
    given[KIND_APB_ERROR] = given[KIND_APB_ERROR] + 1;
  endtask

  task automatic load_idle();
    pool_size[POOL_NORMAL]  = NORMAL_SLOTS;
    pool_size[POOL_SOFT]    = SOFT_SLOTS;
    pool_size[POOL_REBUILD] = REBUILD_SLOTS;
    given[KIND_CREDITS]     = NUM_POOLS + 1;
    add_access(STEP_READ, ADDR_ID, ID_VALUE, 1'b0);
    add_access(STEP_READ, ADDR_BUILD_JOBS, BUILD_JOBS_VALUE, 1'b0);
    add_access(STEP_WRITE, ADDR_IRQ_ENABLE, IRQ_ALL, 1'b0);
    add_access(STEP_READ, ADDR_IRQ_ENABLE, IRQ_ALL, 1'b0);
    add_access(STEP_WRITE, ADDR_RETRY_COUNT, 32'd3, 1'b0);
    add_access(STEP_READ, ADDR_RETRY_COUNT, 32'd3, 1'b0);
    add_access(STEP_READ, ADDR_JOBS, '0, 1'b0);
    add_access(STEP_WRITE, ADDR_UNMAPPED, '1, 1'b1);
    add_access(STEP_READ, ADDR_UNMAPPED, '0, 1'b1);
    $display("idle run of the %0s build, %0d register accesses", BUILD, step_count);
  endtask

  // ---------------------------------------------------------------------------
  // Expectations replayed
  // ---------------------------------------------------------------------------
  // Under a job limit the steps stop before the first request past it, and
  // a read entry is replayed with the request of its codeword. Member and
  // patrol reads belong to no request and are replayed only without a limit.
  task automatic plan_replay();
    integer requests;
    bit     stopped;
    bit     job_taken[CASE_JOBS];
    bit     found;
    bit     taken;
    integer j;
    for (int k = 0; k < KINDS; k++) replayed[k] = 0;
    for (int i = 0; i < job_count; i++) job_taken[i] = 1'b0;
    requests = 0;
    stopped  = 1'b0;
    for (int s = 0; s < step_count && !stopped; s++) begin
      case (step_kind[s])
        STEP_WRITE: replayed[KIND_APB_ERROR] = replayed[KIND_APB_ERROR] + 1;
        STEP_READ: begin
          replayed[KIND_APB_DATA]  = replayed[KIND_APB_DATA] + 1;
          replayed[KIND_APB_ERROR] = replayed[KIND_APB_ERROR] + 1;
        end
        STEP_POLL: replayed[KIND_APB_POLL] = replayed[KIND_APB_POLL] + 1;
        STEP_REQUEST: begin
          if (requests < job_limit) begin
            j = job_of(step_tag[s]);
            if (j >= 0) job_taken[j] = 1'b1;
          end else begin
            stopped = 1'b1;
          end
          requests = requests + 1;
        end
        default: ;
      endcase
    end
    for (int i = 0; i < job_count; i++) begin
      if (job_taken[i]) begin
        replayed[KIND_STATUS]    = replayed[KIND_STATUS] + 1;
        replayed[KIND_HOST_BEAT] = replayed[KIND_HOST_BEAT] + job_beats[i];
      end
    end
    for (int r = 0; r < read_count; r++) begin
      found = 1'b0;
      taken = 1'b0;
      for (int s = 0; s < step_count; s++) begin
        if (step_kind[s] == STEP_REQUEST && step_die[s] == read_die[r]
            && step_block[s] == read_block[r] && step_page[s] == read_page[r]
            && step_cw[s] == read_cw[r]) begin
          j     = job_of(step_tag[s]);
          found = 1'b1;
          taken = taken || (j >= 0 && job_taken[j]);
        end
      end
      if (taken || (!found && !stopped)) replayed[KIND_DESCRIPTOR] = replayed[KIND_DESCRIPTOR] + 1;
    end
    replayed[KIND_CREDITS] = given[KIND_CREDITS];
  endtask

  function automatic integer job_of(input logic [TAG_W-1:0] tag);
    for (int j = 0; j < job_count; j++) begin
      if (job_tag[j] === tag) return j;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // The accesses of a poll repeat for as long as it waits, so their checks
  // are per-cycle checks
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, input logic [2:0] prot, input bit polled,
                     output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : '0;
    pstrb   = write ? strb : 4'h0;
    pprot   = prot;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (polled) begin
      check_cycle(pready === 1'b1, $sformatf("PREADY %b in the access phase of %h", pready, addr));
    end else begin
      check(pready === 1'b1, $sformatf("PREADY %b in the access phase of %h", pready, addr));
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
  endtask

  task automatic step_write(input integer s);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, step_addr[s], step_data[s], step_strb[s], step_prot[s], 1'b0, rdata, error);
    check_expected(KIND_APB_ERROR, error === (step_value[s] != 0), $sformatf(
                   "write %h PSLVERR %b, expected %0d", step_addr[s], error, step_value[s]));
  endtask

  task automatic step_read(input integer s);
    logic [31:0] rdata;
    logic        error;
    apb(1'b0, step_addr[s], '0, 4'h0, step_prot[s], 1'b0, rdata, error);
    check_expected(KIND_APB_ERROR, error === (step_value[s] != 0), $sformatf(
                   "read %h PSLVERR %b, expected %0d", step_addr[s], error, step_value[s]));
    check_expected(KIND_APB_DATA, same_data(rdata & step_mask[s], step_data[s] & step_mask[s]),
                   $sformatf("read %h returned %h, expected %h under mask %h", step_addr[s],
                             rdata, step_data[s], step_mask[s]));
  endtask

  task automatic step_poll(input integer s);
    logic   [31:0] rdata;
    logic          error;
    integer        start;
    bit            reached;
    start   = cycle;
    reached = 1'b0;
    while (!reached && cycle - start <= step_value[s]) begin
      apb(1'b0, step_addr[s], '0, 4'h0, step_prot[s], 1'b1, rdata, error);
      check_cycle(error === 1'b0, $sformatf("poll %h PSLVERR %b", step_addr[s], error));
      reached = (rdata & step_mask[s]) === (step_data[s] & step_mask[s]);
    end
    check_expected(KIND_APB_POLL, reached, $sformatf(
                   "poll %h reads %h, expected %h under mask %h within %0d cycles", step_addr[s],
                   rdata, step_data[s], step_mask[s], step_value[s]));
  endtask

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  task automatic step_request(input integer s);
    integer j;
    bit     taken;
    j = job_of(step_tag[s]);
    check(j >= 0, $sformatf("request tag %h has an expected completion", step_tag[s]));
    @(negedge clk);
    req_valid        = 1'b1;
    req_tag          = step_tag[s];
    req_die          = step_die[s];
    req_block        = step_block[s];
    req_page         = step_page[s];
    req_cw           = step_cw[s];
    req_ptype        = step_ptype[s];
    req_stripe_en    = step_stripe_en[s];
    req_stripe_group = step_group[s];
    req_deadline     = step_deadline[s];
    taken            = 1'b0;
    while (!taken) begin
      #1;
      taken = req_ready === 1'b1;
      @(negedge clk);
    end
    req_valid     = 1'b0;
    job_issued[j] = 1'b1;
    issued        = issued + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors, die credits and the read stream
  // ---------------------------------------------------------------------------
  integer             accepted;
  integer             accept_read     [CASE_READS];
  logic   [JOB_W-1:0] accept_job      [CASE_READS];
  integer             accept_ready    [CASE_READS];
  integer             accept_state    [CASE_READS];
  integer             credit_queue    [QUEUE_DEPTH];
  integer             credit_head;
  integer             credit_tail;

  function automatic integer steps_of(input logic [OFFSET_W-1:0] value);
    return value[OFFSET_W-1] ? integer'(value) - (1 << OFFSET_W) : integer'(value);
  endfunction

  task automatic take_descriptor();
    integer r;
    integer count;
    r     = -1;
    count = 0;
    for (int i = 0; i < read_count; i++) begin
      if (read_die[i] === desc_die && read_block[i] === desc_block && read_page[i] === desc_page
          && read_cw[i] === desc_cw && read_offset[i] === desc_offset) begin
        if (read_used[i]) count = count + 1;
        else if (r < 0 || read_occurrence[i] < read_occurrence[r]) r = i;
      end
    end
    check(r >= 0 && read_occurrence[r] == count, $sformatf(
          "descriptor die %0d block %0d page %0d cw %0d offset %0d (occurrence %0d) in the case file",
          desc_die, desc_block, desc_page, desc_cw, steps_of(desc_offset), count));
    check_expected(KIND_DESCRIPTOR, desc_sensings === read_sensings[r]
          && desc_pool === read_pool[r] && desc_patrol === read_patrol[r] && (!read_sensings[r]
          || desc_soft_delta === read_delta[r]), $sformatf(
          "descriptor die %0d block %0d sensings %b delta %0d pool %0d patrol %b, expected %b %0d %0d %b",
          desc_die, desc_block, desc_sensings, steps_of(desc_soft_delta), desc_pool, desc_patrol,
          read_sensings[r], steps_of(read_delta[r]), read_pool[r], read_patrol[r]));
    check(die_busy[desc_die] < die_credits, $sformatf("die %0d descriptor within its %0d credits",
                                                      desc_die, die_credits));
    read_used[r]           = 1'b1;
    die_busy[desc_die]     = die_busy[desc_die] + 1;
    accept_read[accepted]  = r;
    accept_job[accepted]   = desc_job;
    accept_ready[accepted] = cycle + SENSE_CYCLES;
    accept_state[accepted] = 0;
    accepted               = accepted + 1;
  endtask

  // Oldest sensed read of a die whose older reads have gone, with a credit of its pool
  function automatic integer pick_read();
    bit     blocked[MAX_DIES];
    integer r;
    for (int d = 0; d < MAX_DIES; d++) blocked[d] = 1'b0;
    for (int k = 0; k < accepted; k++) begin
      r = accept_read[k];
      if (accept_state[k] == 0 && !blocked[read_die[r]]) begin
        blocked[read_die[r]] = 1'b1;
        if (accept_ready[k] <= cycle && credits[read_pool[r]] > 0) return k;
      end
    end
    return -1;
  endfunction

  // TVALID gaps and host backpressure from two 16-bit LFSRs
  logic   [15:0] gap_lfsr;
  logic   [15:0] ready_lfsr;
  integer        current;
  integer        plane;
  integer        beat;
  integer        beat_index;
  bit            presenting;

  function automatic logic [15:0] lfsr_next(input logic [15:0] value);
    return {value[14:0], value[15] ^ value[13] ^ value[12] ^ value[10]};
  endfunction

  always @(negedge clk) begin
    if (driving) begin
      gap_lfsr = lfsr_next(gap_lfsr);

      // Die credits, one a cycle
      if (credit_head != credit_tail) begin
        die_credit_valid = 1'b1;
        die_credit_die   = credit_queue[credit_head%QUEUE_DEPTH];
        die_busy[credit_queue[credit_head%QUEUE_DEPTH]] =
            die_busy[credit_queue[credit_head%QUEUE_DEPTH]] - 1;
        credit_head = credit_head + 1;
      end else begin
        die_credit_valid = 1'b0;
      end

      // Next plane, after one credit of its pool
      if (!presenting && current < 0) begin
        current = pick_read();
        if (current >= 0) begin
          accept_state[current] = 1;
          credits[read_pool[accept_read[current]]] = credits[read_pool[accept_read[current]]] - 1;
          plane = 0;
          beat  = 0;
        end
      end

      // Beat on the stream, with a gap in about one cycle of four
      if (!presenting && current >= 0 && gap_lfsr[1:0] != 2'b00) begin
        beat_index     = plane_first[3*accept_read[current]+plane] + beat;
        rd_tvalid      = 1'b1;
        rd_tdata       = beat_data[beat_index];
        rd_tuser_job   = accept_job[current];
        rd_tuser_plane = plane;
        rd_tuser_error = beat_error[beat_index];
        rd_tlast       = beat == plane_beats[3*accept_read[current]+plane] - 1;
        presenting     = 1'b1;
      end else if (!presenting) begin
        rd_tvalid = 1'b0;
        rd_tlast  = 1'b0;
      end

      #1;
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (slot_credit[p] === 1'b1) credits[p] = credits[p] + 1;
        check_cycle(credits[p] <= pool_size[p], $sformatf("pool %0d credits %0d within %0d slots",
                                                          p, credits[p], pool_size[p]));
      end
      if (desc_valid === 1'b1 && desc_ready === 1'b1) take_descriptor();
      if (presenting && rd_tready === 1'b1) begin
        presenting = 1'b0;
        beat       = beat + 1;
        if (beat == plane_beats[3*accept_read[current]+plane]) begin
          beat  = 0;
          plane = plane + 1;
          if (plane == read_planes[accept_read[current]]) begin
            accept_state[current] = 2;
            credit_queue[credit_tail%QUEUE_DEPTH] = read_die[accept_read[current]];
            credit_tail = credit_tail + 1;
            current = -1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host data
  // ---------------------------------------------------------------------------
  integer              open_count;
  bit                  host_waiting;
  logic   [BEAT_W-1:0] held_data;
  logic   [TAG_W-1:0]  held_tid;
  logic   [STATUS_W-1:0] held_user;
  logic                held_last;

  task automatic take_host_beat();
    integer j;
    integer index;
    j = job_of(host_tid);
    check(j >= 0 && job_issued[j] && !job_done[j], $sformatf(
          "host beat of tid %h belongs to an open job", host_tid));
    index = job_received[j];
    if (index == 0) open_count = open_count + 1;
    check(open_count <= 2, $sformatf("%0d host completions open", open_count));
    check(index < job_beats[j], $sformatf("tid %h beat %0d within its %0d beats", host_tid, index,
                                          job_beats[j]));
    check_expected(KIND_HOST_BEAT, same_data(host_tdata, host_beat[job_first[j]+index]), $sformatf(
          "tid %h beat %0d equals the model\n  seen     %h\n  expected %h", host_tid, index,
          host_tdata, host_beat[job_first[j]+index]));
    check(host_tlast === (index == job_beats[j] - 1), $sformatf(
          "tid %h beat %0d TLAST %b, expected on beat %0d", host_tid, index, host_tlast,
          job_beats[j] - 1));
    job_received[j] = index + 1;
    if (index < job_beats[j] - 1) begin
      check(host_tuser === '0, $sformatf("tid %h host_tuser %h zero before TLAST", host_tid,
                                         host_tuser));
    end else begin
      check(!unknown(host_tuser), $sformatf("tid %h status %h known", host_tid, host_tuser));
      check_expected(KIND_STATUS, host_tuser[2:0] == job_outcome[j]
            && host_tuser[4:3] == job_path[j] && host_tuser[8:5] == job_retries[j]
            && (job_known[j] % 2 == 0 || host_tuser[14:9] == job_iterations[j])
            && (job_known[j] / 2 == 0 || host_tuser[30:15] == job_corrected[j]), $sformatf(
            "tid %h outcome %0d path %0d retries %0d iterations %0d corrected %0d, expected %0d %0d %0d %0d %0d",
            host_tid, host_tuser[2:0], host_tuser[4:3], host_tuser[8:5], host_tuser[14:9],
            host_tuser[30:15], job_outcome[j], job_path[j], job_retries[j], job_iterations[j],
            job_corrected[j]));
      job_done[j] = 1'b1;
      open_count  = open_count - 1;
      completed   = completed + 1;
    end
  endtask

  // TREADY is low in about one cycle of four
  always @(negedge clk) begin
    if (driving) begin
      ready_lfsr  = lfsr_next(ready_lfsr);
      host_tready = ready_lfsr[3:2] != 2'b00;
      #1;
      if (host_waiting) begin
        check_cycle(host_tvalid === 1'b1 && host_tdata === held_data && host_tid === held_tid
              && host_tuser === held_user && host_tlast === held_last, $sformatf(
              "host beat of tid %h held until host_tready", held_tid));
      end
      if (host_tvalid === 1'b1 && host_tready === 1'b1) take_host_beat();
      host_waiting = host_tvalid === 1'b1 && host_tready !== 1'b1;
      held_data    = host_tdata;
      held_tid     = host_tid;
      held_user    = host_tuser;
      held_last    = host_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Record memory
  // ---------------------------------------------------------------------------
  logic   [  AXI_ID_W-1:0] ar_id     [QUEUE_DEPTH];
  logic   [AXI_ADDR_W-1:0] ar_addr   [QUEUE_DEPTH];
  integer                  ar_ready  [QUEUE_DEPTH];
  integer                  ar_head;
  integer                  ar_tail;
  logic   [  AXI_ID_W-1:0] aw_id     [QUEUE_DEPTH];
  logic   [AXI_ADDR_W-1:0] aw_addr   [QUEUE_DEPTH];
  integer                  aw_head;
  integer                  aw_tail;
  logic   [AXI_DATA_W-1:0] w_data    [QUEUE_DEPTH];
  logic   [AXI_DATA_W/8-1:0] w_strb  [QUEUE_DEPTH];
  integer                  w_head;
  integer                  w_tail;
  logic   [  AXI_ID_W-1:0] b_id      [QUEUE_DEPTH];
  integer                  b_ready   [QUEUE_DEPTH];
  integer                  b_head;
  integer                  b_tail;
  integer                  dram_reads;
  integer                  dram_writes;
  integer                  read_word;
  bit                      r_presenting;
  bit                      b_presenting;

  function automatic integer word_of(input logic [AXI_ADDR_W-1:0] addr);
    for (int w = 0; w < word_count; w++) begin
      if (word_addr[w] === addr >> 4) return w;
    end
    return -1;
  endfunction

  task automatic store_write();
    integer                  w;
    logic   [AXI_DATA_W-1:0] value;
    w = word_of(aw_addr[aw_head%QUEUE_DEPTH]);
    if (w < 0) begin
      check(word_count < CASE_WORDS, "record words within the table");
      w                     = word_count;
      word_addr[w]          = aw_addr[aw_head%QUEUE_DEPTH] >> 4;
      word_data[w]          = '0;
      word_count            = word_count + 1;
    end
    value = word_data[w];
    for (int i = 0; i < AXI_DATA_W / 8; i++) begin
      if (w_strb[w_head%QUEUE_DEPTH][i]) value[8*i+:8] = w_data[w_head%QUEUE_DEPTH][8*i+:8];
    end
    word_data[w]                 = value;
    b_id[b_tail%QUEUE_DEPTH]     = aw_id[aw_head%QUEUE_DEPTH];
    b_ready[b_tail%QUEUE_DEPTH]  = cycle + DRAM_CYCLES;
    b_tail                       = b_tail + 1;
    aw_head                      = aw_head + 1;
    w_head                       = w_head + 1;
    dram_writes                  = dram_writes + 1;
  endtask

  always @(negedge clk) begin
    if (driving) begin
      if (!r_presenting && ar_head != ar_tail && ar_ready[ar_head%QUEUE_DEPTH] <= cycle) begin
        read_word    = word_of(ar_addr[ar_head%QUEUE_DEPTH]);
        m_axi_rvalid = 1'b1;
        m_axi_rid    = ar_id[ar_head%QUEUE_DEPTH];
        m_axi_rdata  = read_word < 0 ? '0 : word_data[read_word];
        m_axi_rresp  = 2'b00;
        m_axi_rlast  = 1'b1;
        r_presenting = 1'b1;
      end else if (!r_presenting) begin
        m_axi_rvalid = 1'b0;
        m_axi_rlast  = 1'b0;
      end
      if (!b_presenting && b_head != b_tail && b_ready[b_head%QUEUE_DEPTH] <= cycle) begin
        m_axi_bvalid = 1'b1;
        m_axi_bid    = b_id[b_head%QUEUE_DEPTH];
        m_axi_bresp  = 2'b00;
        b_presenting = 1'b1;
      end else if (!b_presenting) begin
        m_axi_bvalid = 1'b0;
      end

      #1;
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        check(m_axi_arlen === 8'd0 && m_axi_arsize === 3'd4 && m_axi_arburst === 2'b01
              && m_axi_araddr[3:0] === 4'd0, $sformatf(
              "read burst %h single 16-byte INCR (len %0d size %0d burst %0d)", m_axi_araddr,
              m_axi_arlen, m_axi_arsize, m_axi_arburst));
        check(ar_tail - ar_head < QUEUE_DEPTH, "record reads within the queue");
        ar_id[ar_tail%QUEUE_DEPTH]    = m_axi_arid;
        ar_addr[ar_tail%QUEUE_DEPTH]  = m_axi_araddr;
        ar_ready[ar_tail%QUEUE_DEPTH] = cycle + DRAM_CYCLES;
        ar_tail                       = ar_tail + 1;
        dram_reads                    = dram_reads + 1;
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        check(m_axi_awlen === 8'd0 && m_axi_awsize === 3'd4 && m_axi_awburst === 2'b01
              && m_axi_awaddr[3:0] === 4'd0, $sformatf(
              "write burst %h single 16-byte INCR (len %0d size %0d burst %0d)", m_axi_awaddr,
              m_axi_awlen, m_axi_awsize, m_axi_awburst));
        check(aw_tail - aw_head < QUEUE_DEPTH, "record writes within the queue");
        aw_id[aw_tail%QUEUE_DEPTH]   = m_axi_awid;
        aw_addr[aw_tail%QUEUE_DEPTH] = m_axi_awaddr;
        aw_tail                      = aw_tail + 1;
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
        check(m_axi_wlast === 1'b1, "write data beat carries WLAST");
        check(w_tail - w_head < QUEUE_DEPTH, "write data within the queue");
        w_data[w_tail%QUEUE_DEPTH] = m_axi_wdata;
        w_strb[w_tail%QUEUE_DEPTH] = m_axi_wstrb;
        w_tail                     = w_tail + 1;
      end
      while (aw_head != aw_tail && w_head != w_tail) store_write();
      if (r_presenting && m_axi_rready === 1'b1) begin
        r_presenting = 1'b0;
        ar_head      = ar_head + 1;
      end
      if (b_presenting && m_axi_bready === 1'b1) begin
        b_presenting = 1'b0;
        b_head       = b_head + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    integer s;
    integer requests;
    bit     stop;
    bit     home;

    cycle           = 0;
    passed          = 0;
    failed          = 0;
    running         = 1'b0;
    driving         = 1'b0;
    unknown_bits    = 0;
    cycle_checks    = 0;
    watchdog        = 100_000;
    die_credits     = 0;
    step_count      = 0;
    read_count      = 0;
    beat_count      = 0;
    job_count       = 0;
    host_beat_count = 0;
    word_count      = 0;
    issued          = 0;
    completed       = 0;
    accepted        = 0;
    credit_head     = 0;
    credit_tail     = 0;
    current         = -1;
    presenting      = 1'b0;
    open_count      = 0;
    host_waiting    = 1'b0;
    ar_head         = 0;
    ar_tail         = 0;
    aw_head         = 0;
    aw_tail         = 0;
    w_head          = 0;
    w_tail          = 0;
    b_head          = 0;
    b_tail          = 0;
    dram_reads      = 0;
    dram_writes     = 0;
    r_presenting    = 1'b0;
    b_presenting    = 1'b0;
    gap_lfsr        = 16'hACE1;
    ready_lfsr      = 16'h5A5A;
    for (int p = 0; p < NUM_POOLS; p++) begin
      credits[p]   = 0;
      pool_size[p] = 0;
    end
    for (int d = 0; d < MAX_DIES; d++) die_busy[d] = 0;
    for (int k = 0; k < KINDS; k++) begin
      given[k]    = 0;
      replayed[k] = 0;
      compared[k] = 0;
    end
    drive_idle(1'b0);

`ifdef EU_XCHECK
    xcheck = 1'b1;
`else
    xcheck = $test$plusargs("XCHECK");
`endif
    idle_run = $test$plusargs("IDLE");
    if (!$value$plusargs("JOBS=%d", job_limit)) job_limit = CASE_JOBS;
    if (!$value$plusargs("CASE=%s", case_path)) case_path = "gate_ladder.case";
    if (idle_run) begin
      case_path = "idle steps";
      load_idle();
    end else begin
      load_case();
    end
    plan_replay();
    if (xcheck) $display("replay of %0s in the X mode, %0d jobs at most", case_path, job_limit);
    else if (!idle_run) $display("replay of %0s, %0d jobs at most", case_path, job_limit);

    // Reset with every input known
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    // The neighbours are started at the rising edge, because a flag raised at
    // this falling edge reaches them in this cycle in Verilator and in the
    // next one in Icarus.
    @(posedge clk);
    driving = 1'b1;

    // Steps of the case file, up to the job limit
    s        = 0;
    requests = 0;
    stop     = 1'b0;
    while (s < step_count && !stop) begin
      case (step_kind[s])
        STEP_WAIT: begin
          while (completed < step_value[s]) @(negedge clk);
        end
        STEP_WRITE: step_write(s);
        STEP_READ: step_read(s);
        STEP_POLL: step_poll(s);
        default: begin
          if (requests < job_limit) step_request(s);
          else stop = 1'b1;
          requests = requests + 1;
        end
      endcase
      s = s + 1;
    end

    // Every issued job completed within the watchdog, then every credit home
    while (completed < issued && cycle < watchdog) @(negedge clk);
    for (int j = 0; j < job_count; j++) begin
      check(!job_issued[j] || job_done[j], $sformatf("tag %h completed (%0d of %0d beats received)",
                                                     job_tag[j], job_received[j], job_beats[j]));
    end
    if (idle_run) while (cycle < RESET_CYCLES + IDLE_RUN_CYCLES) @(negedge clk);
    home = 1'b0;
    // Sampled at the rising edge, where no neighbour is writing its state
    for (int c = 0; c < IDLE_CYCLES && !home; c++) begin
      @(posedge clk);
      home = current < 0 && credit_head == credit_tail && open_count == 0 && ar_head == ar_tail
          && b_head == b_tail && aw_head == aw_tail && w_head == w_tail;
      for (int p = 0; p < NUM_POOLS; p++) home = home && credits[p] == pool_size[p];
      for (int k = 0; k < accepted; k++) home = home && accept_state[k] == 2;
      @(negedge clk);
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      check_expected(KIND_CREDITS, credits[p] == pool_size[p], $sformatf(
                     "idle: pool %0d credits %0d equal its %0d slots", p, credits[p],
                     pool_size[p]));
    end
    check(open_count == 0, "idle: no host completion open");
    check_expected(KIND_CREDITS, credit_head == credit_tail && current < 0,
                   "idle: every plane sent, die credits home");
    check(ar_head == ar_tail && b_head == b_tail && aw_head == aw_tail && w_head == w_tail,
          "idle: no record memory transaction open");
    if (idle_run) check(irq === 1'b0, "idle: irq low with every event enabled and none seen");

    // Every expectation of the case file up to the job limit compared
    for (int k = 0; k < KINDS; k++) begin
      check(compared[k] == replayed[k], $sformatf("%0s: %0d compared of the %0d replayed",
                                                  kind_name(k), compared[k], replayed[k]));
    end
    $display("figures: %0d descriptors, %0d record reads, %0d record writes", accepted,
             dram_reads, dram_writes);
    finish_run();
  end

endmodule
