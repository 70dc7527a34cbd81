// =============================================================================
// tb_ms.sv : eu_ms against the min-sum reference model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_ms;
  import eu_pkg::*;
  import eu_model_pkg::*;

  localparam longint WATCHDOG = 64'd40_000_000;
  localparam longint RESULT_WAIT = 64'd600_000;
  localparam int PRINT_MAX = 40;
  localparam real TWO_PI = 6.283185307179586;
  // LLR steps a nat: a message step of the log-sum check node is ln(2) / 2
  localparam real STEPS_PER_NAT = 2.8853900817779268;
  localparam int RESET_NONE = 0;
  localparam int RESET_DECODE = 1;
  localparam int RESET_STREAM = 2;
  localparam int END_NONE = 0;
  localparam int END_BEFORE = 1;
  localparam int END_LOAD = 2;
  localparam int END_DECODE = 3;
  localparam int ITER_CYCLES = (eu_code_pkg::MS_CYCLES_20 - eu_code_pkg::MS_CYCLES_5) / 15;
  localparam longint STOP_WAIT = eu_code_pkg::MS_CYCLES_1 + 128;

  // One codeword, its stimulus and the model prediction
  class ms_item;
    int         job;
    string      kind;
    real        sigma;
    eu_ms_cfg_t cfg;
    eu_llrs_t   llr;
    eu_cw_t     sent;
    bit         ok;
    int         iterations;
    int         corrected;
    eu_cw_t     decisions;
    longint     first_cycle;
    longint     last_cycle;
    longint     end_cycle;
    int         end_mode       = END_NONE;
    int         end_beat;
    int         end_iteration;
    longint     ended_cycle;
  endclass

  // Codewords that share one configuration and one traffic setting
  class ms_case;
    string  name;
    ms_item items       [$];
    int     gap_max          = 3;
    int     gap_pct          = 30;
    int     ready_pct        = 80;
    bit     isolated         = 1'b0;
    int     reset_mode       = RESET_NONE;
    bit     timed            = 1'b0;
    bit     others_ended     = 1'b0;
    bit     two_pending      = 1'b0;
  endclass

  // ---------------------------------------------------------------------------
  // Stimulus and predictions
  // ---------------------------------------------------------------------------
  class ms_stimulus;
    eu_ref_ms model;
    int       r8_list    [$];
    int       r8_inner;
    int       shared_list[$];
    bit       long_run;

    function new(eu_ref_ms reference, bit long_mode);
      model    = reference;
      long_run = long_mode;
      find_r8_columns();
      find_shared_columns();
    endfunction

    // Circulant of column c in the layer at a position of the decode order,
    // counted on across the iteration boundary
    function bit in_layer(int position, int c);
      return eu_code_pkg::BASE_NZ[eu_code_pkg::LAYER_ORDER[position%ROWS]][c];
    endfunction

    // Columns in three layers in a row, so that a read can find the write of
    // the layer before and that of the layer two back both owed
    function void find_shared_columns();
      for (int c = 0; c < COLS; c++) begin
        bit any = 1'b0;
        for (int p = 0; p < ROWS; p++) begin
          if (in_layer(p, c) && in_layer(p + 1, c) && in_layer(p + 2, c)) any = 1'b1;
        end
        if (any) shared_list.push_back(c);
      end
    endfunction

    // Columns read by layer p + 2 while layer p may still write them, with no
    // circulant in layer p + 1. The pair across the iteration boundary counts too.
    function void find_r8_columns();
      r8_inner = 0;
      for (int c = 0; c < COLS; c++) begin
        bit inner = 1'b0;
        bit any = 1'b0;
        for (int p = 0; p < ROWS; p++) begin
          if (in_layer(p, c) && !in_layer(p + 1, c) && in_layer(p + 2, c)) begin
            any = 1'b1;
            if (p + 2 < ROWS) inner = 1'b1;
          end
        end
        if (any) r8_list.push_back(c);
        if (inner) r8_inner++;
      end
    endfunction

    function real gauss();
      real u1 = (real'($urandom) + 1.0) / 4294967297.0;
      real u2 = real'($urandom) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction

    function void random_codeword(ref eu_cw_t cw);
      eu_host_t host;
      for (int b = 0; b < HOST_BEATS; b++) begin
        for (int w = 0; w < BEAT_W / 32; w++) host[b][w*32+:32] = $urandom;
      end
      host[META_BEAT][BEAT_W-1:META_W] = '0;
      eu_ref_code::encode(host, cw);
    endfunction

    // BPSK over a Gaussian channel, LLR 2y / sigma^2 in steps of ln(2) / 2,
    // rounded and limited to 15
    function void channel(const ref eu_cw_t cw, input real sigma, ref eu_llrs_t llr);
      real scale = 2.0 * STEPS_PER_NAT / (sigma * sigma);
      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) begin
          bit  one = cw[c/2][(c%2)*Z+k];
          real y = (one ? -1.0 : 1.0) + sigma * gauss();
          int  value = int'(y * scale);
          if (value > 15) value = 15;
          if (value < -15) value = -15;
          llr[c][k] = byte'(value);
        end
      end
    endfunction

    function void predict(ms_item item);
      model.set_cfg(item.cfg);
      model.decode(item.llr, item.ok, item.iterations, item.corrected, item.decisions);
    endfunction

    // An ended job stops after its iteration K like a decode with a limit of K
    function void predict_stop(ms_item item, int mode, int iteration);
      eu_ms_cfg_t stop_cfg = item.cfg;
      item.end_mode      = mode;
      item.end_iteration = (mode == END_DECODE) ? iteration : 0;
      if (item.end_iteration < int'(stop_cfg.max_iter))
        stop_cfg.max_iter = ITER_W'(item.end_iteration);
      model.set_cfg(stop_cfg);
      model.decode(item.llr, item.ok, item.iterations, item.corrected, item.decisions);
    endfunction

    // A codeword that the model does not decode within the given iterations
    function ms_item ended_item(int mode, int iteration, real sigma, eu_ms_cfg_t cfg);
      ms_item item;
      string  kind = (mode == END_BEFORE) ? "ended before load" : "ended in load";
      if (mode == END_DECODE) kind = $sformatf("ended in iteration %0d", iteration);
      for (int tried = 0; tried < 40; tried++) begin
        item = noisy(kind, sigma, cfg);
        if (!item.ok || item.iterations > iteration) break;
      end
      predict_stop(item, mode, iteration);
      return item;
    endfunction

    function ms_item noisy(string kind, real sigma, eu_ms_cfg_t cfg);
      ms_item item = new();
      item.kind  = kind;
      item.sigma = sigma;
      item.cfg   = cfg;
      random_codeword(item.sent);
      channel(item.sent, sigma, item.llr);
      predict(item);
      return item;
    endfunction

    // Correct and fairly strong LLRs outside the listed columns, wrong weak ones inside
    function ms_item r8_item(eu_ms_cfg_t cfg, int errors);
      return column_item("r8 columns", r8_list, cfg, errors);
    endfunction

    function ms_item column_item(string kind, const ref int columns[$], input eu_ms_cfg_t cfg,
                                 input int errors);
      ms_item item = new();
      item.kind  = kind;
      item.sigma = 0.30;
      item.cfg   = cfg;
      random_codeword(item.sent);
      channel(item.sent, 0.30, item.llr);
      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) begin
          bit one = item.sent[c/2][(c%2)*Z+k];
          if ((item.llr[c][k] < 0) != one || item.llr[c][k] == 0)
            item.llr[c][k] = one ? -8'sd6 : 8'sd6;
        end
      end
      for (int n = 0; n < errors; n++) begin
        int c = columns[$urandom_range(columns.size()-1)];
        int k = $urandom_range(Z - 1);
        bit one = item.sent[c/2][(c%2)*Z+k];
        int magnitude = $urandom_range(6, 1);
        item.llr[c][k] = byte'(one ? magnitude : -magnitude);
      end
      predict(item);
      return item;
    endfunction

    // Beat by beat, because a whole-array compare is unrolled by the compiler
    function bit same_codeword(const ref eu_cw_t first, const ref eu_cw_t second);
      for (int b = 0; b < CW_BEATS; b++) if (first[b] != second[b]) return 1'b0;
      return 1'b1;
    endfunction

    function eu_ms_cfg_t make_cfg(int max_iter, int offset);
      eu_ms_cfg_t cfg;
      cfg.max_iter = ITER_W'(max_iter);
      cfg.offset   = MSG_MAG_W'(offset);
      return cfg;
    endfunction

    function void sweep(ref ms_item items[$], input string kind, input real sigmas[],
                        input int each, input eu_ms_cfg_t cfg);
      foreach (sigmas[s]) begin
        for (int n = 0; n < each; n++) items.push_back(noisy(kind, sigmas[s], cfg));
      end
    endfunction

    // Codewords whose model iteration count is exactly wanted
    function int exact_iterations(ref ms_item items[$], input int wanted, input int count,
                                  input real sigma, input eu_ms_cfg_t cfg);
      int tried = 0;
      while (items.size() < count && tried < 12 * count) begin
        ms_item item = noisy($sformatf("%0d iterations", wanted), sigma, cfg);
        tried++;
        if (item.iterations == wanted) items.push_back(item);
      end
      return tried;
    endfunction

    // Case list, built one case at a time
    function ms_case build(int index);
      ms_case     next = new();
      int         scale = long_run ? 4 : 1;
      eu_ms_cfg_t cfg = make_cfg(20, 1);
      case (index)
        0: begin
          next.name = "low noise";
          sweep(next.items, "low noise", '{0.30, 0.35}, 2 * scale, cfg);
        end
        1: begin
          next.name      = "noise sweep";
          next.gap_max   = 6;
          next.ready_pct = 70;
          sweep(next.items, "sweep", '{0.38, 0.43, 0.46, 0.47, 0.48, 0.49, 0.51, 0.54}, scale, cfg);
          next.items.shuffle();
        end
        2: begin
          next.name = "offset 0";
          sweep(next.items, "offset 0", '{0.40, 0.46, 0.50}, scale, make_cfg(20, 0));
        end
        3: begin
          next.name = "offset 2";
          sweep(next.items, "offset 2", '{0.38, 0.44, 0.48}, scale, make_cfg(20, 2));
        end
        4: begin
          next.name = "offset 3";
          sweep(next.items, "offset 3", '{0.36, 0.42, 0.46}, scale, make_cfg(20, 3));
        end
        5: begin
          next.name = "limit 0";
          sweep(next.items, "limit 0", '{0.30, 0.45}, scale, make_cfg(0, 1));
        end
        6: begin
          next.name = "limit 1";
          sweep(next.items, "limit 1", '{0.33, 0.38, 0.43}, scale, make_cfg(1, 1));
        end
        7: begin
          next.name = "limit 63";
          sweep(next.items, "limit 63", '{0.49, 0.53}, scale, make_cfg(63, 1));
        end
        8: begin
          next.name = "limit 7";
          sweep(next.items, "limit 7", '{0.47, 0.49}, scale, make_cfg(7, 2));
        end
        9: begin
          next.name = "r8 columns";
          for (int n = 0; n < 4 * scale; n++) next.items.push_back(r8_item(cfg, 300 + 400 * n));
        end
        10: begin
          next.name      = "back to back";
          next.gap_max   = 0;
          next.ready_pct = 100;
          sweep(next.items, "back to back", '{0.35, 0.45, 0.47, 0.52}, 2 * scale, cfg);
          next.items.shuffle();
        end
        11: begin
          next.name      = "backpressure";
          next.gap_max   = 2;
          next.ready_pct = 25;
          sweep(next.items, "backpressure", '{0.36, 0.46, 0.53}, scale, make_cfg(20, 1));
        end
        12: begin
          next.name       = "reset decode";
          next.reset_mode = RESET_DECODE;
          sweep(next.items, "reset decode", '{0.48, 0.48}, 1, cfg);
        end
        13: begin
          next.name = "after reset";
          sweep(next.items, "after reset", '{0.35, 0.46}, 2, make_cfg(20, 2));
        end
        14: begin
          next.name       = "reset stream";
          next.reset_mode = RESET_STREAM;
          next.gap_max    = 2;
          sweep(next.items, "reset stream", '{0.48, 0.48}, 1, cfg);
        end
        15: begin
          next.name = "after reset";
          sweep(next.items, "after reset", '{0.35, 0.46}, 2, cfg);
        end
        16: begin
          next.name      = "timed 5";
          next.timed     = 1'b1;
          next.isolated  = 1'b1;
          next.gap_max   = 0;
          next.ready_pct = 100;
          void'(exact_iterations(next.items, 5, 4 * scale, 0.47, cfg));
        end
        17: begin
          next.name      = "timed 20";
          next.timed     = 1'b1;
          next.isolated  = 1'b1;
          next.gap_max   = 0;
          next.ready_pct = 100;
          void'(exact_iterations(next.items, 20, 2 * scale, 0.53, cfg));
        end
        18: begin
          int late = $urandom_range(19, 7);
          next.name         = "ended jobs";
          next.others_ended = 1'b1;
          next.items.push_back(ended_item(END_DECODE, 1, 0.56, cfg));
          next.items.push_back(noisy("after ended", 0.45, cfg));
          next.items.push_back(ended_item(END_DECODE, $urandom_range(6, 2), 0.56, cfg));
          next.items.push_back(ended_item(END_BEFORE, 0, 0.40, cfg));
          next.items.push_back(noisy("after ended", 0.46, cfg));
          next.items.push_back(ended_item(END_LOAD, 0, 0.40, cfg));
          next.items[$].end_beat = $urandom_range(CW_BEATS - 8, 1);
          next.items.push_back(ended_item(END_DECODE, 3, 0.49, cfg));
          next.items.push_back(ended_item(END_DECODE, late, 0.56, cfg));
          next.items.push_back(noisy("after ended", 0.47, cfg));
        end
        19: begin
          next.name        = "shared columns";
          next.gap_max     = 0;
          next.ready_pct   = 100;
          next.two_pending = 1'b1;
          for (int n = 0; n < 4 * scale; n++)
          next.items.push_back(column_item("shared columns", shared_list, cfg, 200 + 300 * n));
        end
        default: return null;
      endcase
      return next;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  // Line 1 holds the LLR table and MS_LIMITS, and every later line one codeword as
  // soft codes (one character a bit) and the sent bits in hex, four bits a character.
  class ms_case_file;
    string         path;
    eu_llr_table_t table_entries;
    int            offset;
    int            max_iter;

    function new(string file_path);
      path = file_path;
    endfunction

    static function int hex_value(byte character);
      int value = int'(character);
      if (value >= int'("0") && value <= int'("9")) return value - int'("0");
      if (value >= int'("a") && value <= int'("f")) return value - int'("a") + 10;
      if (value >= int'("A") && value <= int'("F")) return value - int'("A") + 10;
      return -1;
    endfunction

    function string load(ms_stimulus stimulus, ref ms_item items[$]);
      int    fd;
      string line;
      int    count;
      fd = $fopen(path, "r");
      if (fd == 0) return $sformatf("cannot open case file %s", path);
      if ($fgets(line, fd) == 0) return "case file is empty";
      count = $sscanf(
          line,
          "table %d %d %d %d %d %d %d %d offset %d max_iter %d",
          table_entries[0],
          table_entries[1],
          table_entries[2],
          table_entries[3],
          table_entries[4],
          table_entries[5],
          table_entries[6],
          table_entries[7],
          offset,
          max_iter
      );
      if (count != 10) return $sformatf("case file header has %0d fields: %s", count, line);

      forever begin
        string  tag;
        string  codes;
        string  sent;
        int     number;
        ms_item item;
        eu_cw_t planes [3];
        if ($fscanf(fd, "%s", tag) != 1) break;
        if (tag != "cw") return $sformatf("case file line starts with %s", tag);
        if ($fscanf(fd, "%d %s %s", number, codes, sent) != 3)
          return "case file codeword line is short";
        if (codes.len() != N_BITS || sent.len() != N_BITS / 4)
          return $sformatf(
              "codeword %0d has %0d codes and %0d hex characters", number, codes.len(), sent.len()
          );
        item      = new();
        item.kind = $sformatf("case %0d", number);
        item.cfg  = stimulus.make_cfg(max_iter, offset);
        foreach (planes[p]) foreach (planes[p][b]) planes[p][b] = '0;
        for (int i = 0; i < N_BITS; i++) begin
          int code = int'(codes[i]) - int'("0");
          if (code < 0 || code > 7) return $sformatf("codeword %0d bad code at %0d", number, i);
          for (int p = 0; p < 3; p++) planes[p][i/BEAT_W][i%BEAT_W] = code[p];
        end
        foreach (item.sent[b]) item.sent[b] = '0;
        for (int j = 0; j < N_BITS / 4; j++) begin
          int nibble = hex_value(sent[j]);
          if (nibble < 0) return $sformatf("codeword %0d bad hex at %0d", number, j);
          for (int q = 0; q < 4; q++) item.sent[(4*j+q)/BEAT_W][(4*j+q)%BEAT_W] = nibble[q];
        end
        eu_ref_llr::llrs_of(planes[0], planes[1], planes[2], table_entries, item.llr);
        stimulus.predict(item);
        items.push_back(item);
      end
      $fclose(fd);
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bench: LLR source, result monitor and case runner
  // ---------------------------------------------------------------------------
  // Kept in a class so that the timed tasks are compiled apart rather than inlined
  // into one coroutine, which the C++ compiler takes minutes and gigabytes to build.
  class ms_bench;
    virtual tb_ms_clk_if                 clock;
    virtual eu_llr_if                    llr;
    virtual eu_dec_res_if                res;

    int                                  passed;
    int                                  failed;
    eu_ref_ms                            model;
    ms_stimulus                          stimulus;
    ms_item                              pending    [$];
    int                                  next_job;
    int                                  completed;
    int                                  ready_pct;
    bit                                  aborted;
    logic                 [MAX_JOBS-1:0] ended_jobs;

    function new(virtual tb_ms_clk_if clock_vif, virtual eu_llr_if llr_vif,
                 virtual eu_dec_res_if res_vif);
      clock = clock_vif;
      llr   = llr_vif;
      res   = res_vif;
    endfunction

    function void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= PRINT_MAX) $display("FAIL cycle %0d: %s", clock.cycle, what);
      end
    endfunction

    function void summary();
      $display("%0d passed, %0d failed", passed, failed);
    endfunction

    function string describe(ms_item item);
      return $sformatf(
          "job %0d (%s, sigma %0.2f, max_iter %0d, offset %0d)",
          item.job,
          item.kind,
          item.sigma,
          item.cfg.max_iter,
          item.cfg.offset
      );
    endfunction

    // ---------------------------------------------------------------------------
    // LLR source
    // ---------------------------------------------------------------------------
    function logic [BEAT_W-1:0][LLR_W-1:0] beat_of(ms_item item, int beat);
      logic [BEAT_W-1:0][LLR_W-1:0] lanes = '0;
      for (int half = 0; half < 2; half++) begin
        int c = 2 * beat + half;
        if (c < COLS) begin
          for (int k = 0; k < Z; k++) lanes[half*Z+k] = LLR_W'(item.llr[c][k]);
        end
      end
      return lanes;
    endfunction

    task end_job(ms_item item);
      ended_jobs[item.job] = 1'b1;
      clock.ended <= ended_jobs;
      item.ended_cycle = clock.cycle;
    endtask

    // The decode starts in the cycle after the last beat, and the last write of
    // iteration K follows by MS_CYCLES_K. The end is placed half an iteration
    // from both boundaries, so stall counts that vary by iteration cannot move it.
    task end_in_decode(ms_item item);
      int boundary = eu_code_pkg::MS_CYCLES_1 + (item.end_iteration - 1) * ITER_CYCLES;
      repeat (boundary - ITER_CYCLES / 2) @(posedge clock.clk);
      if (!aborted) end_job(item);
    endtask

    // Returns early when reset is asserted in mid-stream
    task send(ms_item item, int gap_max, int gap_pct);
      int     beat = 0;
      longint start = clock.cycle;
      do begin
        @(posedge clock.clk);
        if (clock.cycle - start > RESULT_WAIT) begin
          check(1'b0, $sformatf("%s: llr idle not seen", describe(item)));
          summary();
          $fatal(1, "llr idle not seen");
        end
      end while (!(clock.rst_n && llr.idle === 1'b1) && !aborted);
      if (aborted) return;
      pending.push_back(item);

      llr.valid <= 1'b1;
      llr.job   <= JOB_W'(item.job);
      llr.beat  <= BEAT_IDX_W'(0);
      llr.last  <= 1'b0;
      llr.llr   <= beat_of(item, 0);
      forever begin
        int gap;
        @(posedge clock.clk);
        if (aborted || !clock.rst_n) begin
          llr.valid <= 1'b0;
          return;
        end
        if (llr.ready !== 1'b1) continue;

        if (beat == 0) item.first_cycle = clock.cycle;
        if (item.end_mode == END_LOAD && beat == item.end_beat) end_job(item);
        beat++;
        if (beat == CW_BEATS) begin
          item.last_cycle = clock.cycle;
          llr.valid <= 1'b0;
          if (item.end_mode == END_DECODE) begin
            fork
              end_in_decode(item);
            join_none
          end
          return;
        end
        gap = (gap_max > 0 && $urandom_range(99) < gap_pct) ? $urandom_range(gap_max, 1) : 0;
        if (gap > 0) begin
          llr.valid <= 1'b0;
          repeat (gap) @(posedge clock.clk);
          if (aborted || !clock.rst_n) return;
        end
        llr.valid <= 1'b1;
        llr.beat  <= BEAT_IDX_W'(beat);
        llr.last  <= beat == CW_BEATS - 1;
        llr.llr   <= beat_of(item, beat);
      end
    endtask

    // ---------------------------------------------------------------------------
    // Result monitor with backpressure
    // ---------------------------------------------------------------------------
    task result_loop();
      bit                  held;
      logic                held_hdr;
      logic   [ JOB_W-1:0] held_job;
      logic                held_ok;
      path_e               held_path;
      logic   [ITER_W-1:0] held_iterations;
      logic   [CORR_W-1:0] held_corrected;
      logic   [BEAT_W-1:0] held_data;
      logic                held_last;
      ms_item              current;
      int                  beat;

      held    = 1'b0;
      current = null;
      beat    = 0;
      forever begin
        @(posedge clock.clk);
        if (!clock.rst_n) begin
          held    = 1'b0;
          current = null;
          res.ready <= 1'b0;
          continue;
        end

        if ($isunknown({res.valid, llr.ready, llr.idle}))
          check(1'b0, "res valid, llr ready or llr idle unknown out of reset");

        // Valid and payload held until ready
        if (held) begin
          check(res.valid === 1'b1, "res valid dropped before ready");
          if (res.valid === 1'b1) begin
            check(
                res.hdr === held_hdr && res.job === held_job && res.last === held_last
                  && (held_hdr ? (res.ok === held_ok && res.path === held_path &&
                                  res.iterations === held_iterations &&
                                  res.corrected === held_corrected)
                               : res.data === held_data),
                "res payload changed while stalled");
          end
        end

        if (res.valid === 1'b1 && res.ready === 1'b1) begin
          if (current == null) begin
            check(res.hdr === 1'b1, "result begins with a data beat");
            if (pending.size() == 0) begin
              check(1'b0, $sformatf("result for job %0d with no codeword outstanding", res.job));
            end else if (res.hdr === 1'b1) begin
              ms_item item = pending[0];
              check(int'(res.job) == item.job, $sformatf(
                    "%s: header job %0d", describe(item), res.job));
              check(res.path == PATH_MS, $sformatf("%s: header path %0d", describe(item), res.path
                    ));
              check(
                  res.ok === item.ok && int'(res.iterations) == item.iterations &&
                    int'(res.corrected) == item.corrected,
                  $sformatf(
                  "%s: header ok %0d iterations %0d corrected %0d, model %0d %0d %0d",
                  describe(
                      item
                  ),
                  res.ok,
                  res.iterations,
                  res.corrected,
                  item.ok,
                  item.iterations,
                  item.corrected
                  ));
              check(res.last === !res.ok, $sformatf(
                    "%s: header last %0d with ok %0d", describe(item), res.last, res.ok));
              if (item.end_mode != END_NONE) begin
                longint late = clock.cycle - item.last_cycle;
                if (item.ended_cycle > item.last_cycle) late = clock.cycle - item.ended_cycle;
                check(item.ended_cycle != 0 || (item.end_mode == END_DECODE && res.ok === 1'b1),
                      $sformatf("%s: result before the job ended", describe(item)));
                check(late <= STOP_WAIT, $sformatf(
                      "%s: result %0d cycles after the job ended", describe(item), late));
                $display("%s: ok %0d, %0d iterations, header %0d cycles after the end", describe(
                         item), res.ok, res.iterations, late);
              end
              if (res.ok === 1'b1 && res.last !== 1'b1) begin
                current = item;
                beat    = 0;
              end else begin
                item.end_cycle = clock.cycle;
                completed++;
                void'(pending.pop_front());
              end
            end
          end else begin
            eu_beat_t expected = beat < USER_BEATS ? current.decisions[beat]
                                                   : {{Z{1'b0}}, current.decisions[META_BEAT][Z-1:0]};
            check(res.hdr === 1'b0, $sformatf("%s: header inside a result", describe(current)));
            check(res.data === expected, $sformatf(
                  "%s: data beat %0d differs in %0d bits",
                  describe(
                      current
                  ),
                  beat,
                  $countones(
                      res.data ^ expected
                  )
                  ));
            check(res.last === (beat == HOST_BEATS - 1), $sformatf(
                  "%s: last %0d on data beat %0d", describe(current), res.last, beat));
            beat++;
            if (res.last === 1'b1 || beat == HOST_BEATS) begin
              current.end_cycle = clock.cycle;
              completed++;
              void'(pending.pop_front());
              current = null;
            end
          end
        end

        held            = res.valid === 1'b1 && res.ready !== 1'b1;
        held_hdr        = res.hdr;
        held_job        = res.job;
        held_ok         = res.ok;
        held_path       = res.path;
        held_iterations = res.iterations;
        held_corrected  = res.corrected;
        held_data       = res.data;
        held_last       = res.last;
        res.ready <= ($urandom_range(99) < ready_pct);
      end
    endtask

    // ---------------------------------------------------------------------------
    // Case runner
    // ---------------------------------------------------------------------------
    task wait_results(string name);
      longint start = clock.cycle;
      while (pending.size() != 0) begin
        @(posedge clock.clk);
        if (clock.cycle - start > RESULT_WAIT) begin
          foreach (pending[n]) $display("missing result: %s", describe(pending[n]));
          check(1'b0, $sformatf("%s: %0d results missing", name, pending.size()));
          summary();
          $fatal(1, "%s: results missing", name);
        end
      end
    endtask

    task pulse_reset(int length);
      aborted = 1'b1;
      clock.rst_n <= 1'b0;
      repeat (length) @(posedge clock.clk);
      pending.delete();
      llr.valid   <= 1'b0;
      clock.rst_n <= 1'b1;
      @(posedge clock.clk);
      aborted = 1'b0;
    endtask

    task run_case(ms_case next);
      int ok_count = 0;
      int iteration_sum = 0;
      int done_before = completed;
      int two_before = clock.two_pending;
      int forwarded_before = clock.forwarded;

      // Configuration changes only while the decoder is empty
      if (next.items.size() == 0) begin
        check(1'b0, $sformatf("%s: no codewords", next.name));
        return;
      end
      clock.cfg <= next.items[0].cfg;
      ready_pct  = next.ready_pct;

      // Every job outside the case is marked ended, so only the decoder's own bit counts
      ended_jobs = next.others_ended ? '1 : '0;
      foreach (next.items[n]) ended_jobs[(next_job+n)%MAX_JOBS] = 1'b0;
      clock.ended <= ended_jobs;
      repeat (4) @(posedge clock.clk);

      foreach (next.items[n]) begin
        ms_item item = next.items[n];
        bit     final_item = n == next.items.size() - 1;
        ok_count += item.ok;
        iteration_sum += item.iterations;
        item.job = next_job;
        next_job = (next_job + 1) % MAX_JOBS;
        if (item.end_mode == END_BEFORE) end_job(item);
        if (final_item && next.reset_mode == RESET_STREAM) begin
          int delay = $urandom_range(60, 8);
          fork
            send(item, next.gap_max, next.gap_pct);
          join_none
          repeat (delay) @(posedge clock.clk);
          $display("reset %0d cycles into a stream with %0d codewords outstanding", delay,
                   pending.size());
          pulse_reset(6);
        end else begin
          send(item, next.gap_max, next.gap_pct);
        end
        if (next.isolated) wait_results(next.name);
      end

      // Nothing may come out for the codewords dropped by a reset
      if (next.reset_mode == RESET_DECODE) begin
        int delay = $urandom_range(400, 10);
        repeat (delay) @(posedge clock.clk);
        check(pending.size() != 0, $sformatf("%s: decode still running at the reset", next.name));
        $display("reset %0d cycles after the last beat with %0d codewords outstanding", delay,
                 pending.size());
        pulse_reset(6);
      end
      if (next.reset_mode != RESET_NONE) begin
        done_before = completed;
        repeat (400) @(posedge clock.clk);
        check(completed == done_before && pending.size() == 0, $sformatf(
              "%s: no result after the reset", next.name));
      end else begin
        wait_results(next.name);
      end
      repeat (10) @(posedge clock.clk);
      ended_jobs = '0;
      clock.ended <= ended_jobs;
      $display(
          "case %-13s %3d codewords, %3d ok, model average %5.2f iterations, %0d failed so far",
          next.name, next.items.size(), ok_count, real'(iteration_sum) / next.items.size(), failed);

      if (next.two_pending) begin
        $display(
            "%s: %0d reads left the writes of two layers owed on their column, %0d reads forwarded",
            next.name, clock.two_pending - two_before, clock.forwarded - forwarded_before);
        check(clock.two_pending > two_before, $sformatf(
              "%s: a read found the writes of two layers owed", next.name));
      end

      if (next.timed) begin
        longint total = 0;
        foreach (next.items[n]) total += next.items[n].end_cycle - next.items[n].first_cycle + 1;
        $display("cycles a codeword at %0d model iterations: %0.1f over %0d codewords (%0d ok)",
                 next.items[0].iterations, real'(total) / next.items.size(), next.items.size(),
                 ok_count);
      end
      $fflush();
    endtask

    // -------------------------------------------------------------------------
    // Main flow
    // -------------------------------------------------------------------------
    task run();
      ms_case next;
      ms_case cases     [$];
      string  case_path;
      bit     long_mode;
      int     seed;

      case_path = "";
      if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
      long_mode           = $test$plusargs("LONG");
      passed              = 0;
      failed              = 0;
      completed           = 0;
      next_job            = 0;
      ready_pct           = 100;
      aborted             = 1'b0;
      model               = new();
      stimulus            = new(model, long_mode);
      clock.cfg           = model.get_cfg();
      clock.stats_checked = 0;
      clock.stats_failed  = 0;
      clock.two_pending   = 0;
      clock.forwarded     = 0;
      clock.ends_zero     = 0;
      clock.ends_limit    = 0;
      clock.ends_ended    = 0;
      ended_jobs          = '0;
      clock.ended         = '0;

      llr.valid           = 1'b0;
      llr.job             = '0;
      llr.beat            = '0;
      llr.last            = 1'b0;
      llr.llr             = '0;
      res.ready           = 1'b0;
      clock.rst_n         = 1'b0;
      repeat (8) @(posedge clock.clk);
      clock.rst_n <= 1'b1;
      fork
        result_loop();
      join_none
      repeat (4) @(posedge clock.clk);

      $display("columns in layers p and p + 2 but not p + 1: %0d, %0d of them within one iteration",
               stimulus.r8_list.size(), stimulus.r8_inner);
      check(stimulus.r8_list.size() > 0, "two-layer-back columns exist");

      // Case file, or the built-in cases
      if ($value$plusargs("CASES=%s", case_path)) begin
        ms_case_file file;
        string       error;
        file      = new(case_path);
        next      = new();
        next.name = "case file";
        error     = file.load(stimulus, next.items);
        check(error == "", error);
        $display("case file %s: %0d codewords, offset %0d, max_iter %0d", case_path,
                 next.items.size(), file.offset, file.max_iter);
        cases.push_back(next);
      end else begin
        for (int index = 0;; index++) begin
          next = stimulus.build(index);
          if (next == null) break;
          if (next.reset_mode == RESET_DECODE) begin
            foreach (next.items[n]) begin
              check(!next.items[n].ok || next.items[n].iterations >= 3,
                    "reset codewords decode for several iterations");
            end
          end
          if (next.timed) check(next.items.size() > 0, $sformatf("%s: codewords found", next.name));
          foreach (next.items[n]) begin
            ms_item item = next.items[n];
            if (item.end_mode == END_DECODE)
              check(!item.ok && item.iterations == item.end_iteration, $sformatf(
                    "%s: codeword still undecoded at its end", item.kind));
          end
          if (next.name == "r8 columns") begin
            int longest = 0;
            foreach (next.items[n]) begin
              if (next.items[n].iterations > longest) longest = next.items[n].iterations;
            end
            check(longest >= 3, "r8 codewords decode for several iterations");
          end
          cases.push_back(next);
        end
      end

      foreach (cases[index]) run_case(cases[index]);

      if (case_path != "") begin
        int matched = 0;
        foreach (cases[0].items[n]) begin
          ms_item item = cases[0].items[n];
          matched += int'(item.ok && stimulus.same_codeword(item.decisions, item.sent));
        end
        $display("case file: model decodes %0d of %0d codewords to the sent bits", matched,
                 cases[0].items.size());
      end

      check(completed > 0, "results received");
      check(clock.stats_checked > 0, "decodes compared with the generator figures");
      check(clock.stats_failed == 0, $sformatf(
            "%0d of %0d decodes differ from the generator figures",
            clock.stats_failed,
            clock.stats_checked
            ));
      $display("%0d decodes of 1, 5 or 20 iterations compared with the generator figures",
               clock.stats_checked);
      $display("decode ends: %0d at a zero syndrome, %0d at the limit, %0d ended", clock.ends_zero,
               clock.ends_limit, clock.ends_ended);
      if (case_path == "")
        check(clock.ends_zero > 0 && clock.ends_limit > 0 && clock.ends_ended > 0,
              "decodes end at a zero syndrome, at the limit and by an ended job");
      summary();
      if (failed != 0) $fatal(1, "eu_ms test failed");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk;

  tb_ms_clk_if clock_bus (.clk(clk));
  eu_llr_if llr_bus ();
  eu_dec_res_if res_bus ();

  eu_ms u_dut (
      .clk  (clk),
      .rst_n(clock_bus.rst_n),
      .cfg  (clock_bus.cfg),
      .ended(clock_bus.ended),
      .llr  (llr_bus),
      .res  (res_bus)
  );

  // ---------------------------------------------------------------------------
  // Read stalls and forwarded reads of each decode
  // ---------------------------------------------------------------------------
  // Counted from the first read to the last read of each iteration and compared,
  // for decodes of 1, 5 and 20 iterations, with the figures of the generator.
  localparam int ITER_MAX = 64;

  int stall_count;
  int forward_count;
  int stall_at      [ITER_MAX];
  int forward_at    [ITER_MAX];

  function automatic void compare_figures(int iterations);
    int stalls_expected;
    int forwards_expected;
    case (iterations)
      1: begin
        stalls_expected   = eu_code_pkg::MS_STALLS_1;
        forwards_expected = eu_code_pkg::MS_FORWARDS_1;
      end
      5: begin
        stalls_expected   = eu_code_pkg::MS_STALLS_5;
        forwards_expected = eu_code_pkg::MS_FORWARDS_5;
      end
      20: begin
        stalls_expected   = eu_code_pkg::MS_STALLS_20;
        forwards_expected = eu_code_pkg::MS_FORWARDS_20;
      end
      default: return;
    endcase
    clock_bus.stats_checked++;
    if (stall_at[iterations] != stalls_expected || forward_at[iterations] != forwards_expected)
      clock_bus.stats_failed++;
    $display(
        "decode of job %0d, %0d iterations: %0d read stalls, %0d forwarded reads (generator %0d, %0d)%s",
        u_dut.dec_job, iterations, stall_at[iterations], forward_at[iterations], stalls_expected,
        forwards_expected,
        (stall_at[iterations] == stalls_expected && forward_at[iterations] == forwards_expected) ? "" : " DIFFERS");
  endfunction

  // The counters are read in the cycle they are updated, so they are blocking.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    int col;
    if (!clock_bus.rst_n || u_dut.dec_start) begin
      stall_count   = 0;
      forward_count = 0;
    end else begin
      if (u_dut.u_read.active && !u_dut.u_read.issue) stall_count++;
      if (u_dut.u_read.issue) begin
        col = int'(u_dut.u_read.head.col);
        if (u_dut.u_read.head_source != eu_ms_pkg::SRC_RAM) begin
          forward_count++;
          clock_bus.forwarded++;
        end
        if (u_dut.u_read.count[col] == 1 && !(u_dut.wr_post_we && int'(u_dut.wr_post_col) == col))
          clock_bus.two_pending++;
        if (u_dut.u_read.sidx == eu_ms_pkg::SIDX_W'(eu_code_pkg::SCHED_LEN - 1) &&
            int'(u_dut.u_read.iteration) + 1 < ITER_MAX) begin
          stall_at[int'(u_dut.u_read.iteration)+1]   = stall_count;
          forward_at[int'(u_dut.u_read.iteration)+1] = forward_count;
        end
      end
      // The decode-end assertions of the checker apply to each of these
      if (u_dut.dec_abort) begin
        compare_figures(int'(u_dut.iterations));
        if (u_dut.ok) clock_bus.ends_zero++;
        else if (u_dut.job_ended) clock_bus.ends_ended++;
        else clock_bus.ends_limit++;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  ms_bench bench;

  `EU_UNIT_CLOCK(clk)

  initial begin
    clock_bus.cycle = 0;
    forever begin
      @(posedge clk);
      clock_bus.cycle++;
      if (clock_bus.cycle > WATCHDOG) begin
        if (bench != null) bench.summary();
        $fatal(1, "watchdog: %0d cycles", clock_bus.cycle);
      end
    end
  end

  initial begin
    bench = new(clock_bus, llr_bus, res_bus);
    bench.run();
    $finish;
  end

endmodule
