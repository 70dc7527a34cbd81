// =============================================================================
// tb_bf_array.sv : eu_bf_array against the bit-flipping reference model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"
`include "dv/unit/lib/eu_unit_store.svh"

module tb_bf_array #(
    parameter int NUM_BF = 4
);
  import eu_pkg::*;
  import eu_model_pkg::*;

  localparam longint WATCHDOG = 64'd3_000_000;
  localparam longint STALL_LIMIT = 64'd400_000;
  localparam int SLOTS = 64;
  localparam int PRINT_MAX = 40;
  localparam int SMALL_LIMIT = 400;
  localparam int LARGE_LIMIT = 457;
  localparam int BIMODAL_EACH = 30;
  localparam int BIMODAL_TRIES = 400;
  localparam int BIMODAL_LOW = 1;
  localparam int BIMODAL_HIGH = 9;
  localparam int BIMODAL_BASES = 3;

  // Growth of error patterns to a slow decode
  localparam int GROW_START_ERRORS = 80;
  localparam int GROW_START_TRIES = 100;
  localparam int GROW_ROUNDS = 60;
  localparam int GROW_CANDIDATES = 48;
  localparam int GROW_STARTS = 8;

  // Configuration changes during decodes
  localparam int     CHANGE_LIMIT      = 12;
  localparam int     CHANGE_TRIES      = 200;
  localparam int     STALL_FIRST       = 6;
  localparam longint CHANGE_AFTER      = 16;
  localparam longint CHANGE_STEPS_LEFT = 256;

  // One decode, stimulus and predicted result
  class bf_item;
    int     job;
    int     slot;
    int     errors;
    int     flip_backs;
    string  kind;
    eu_cw_t hard;
    bit     ok;
    int     iterations;
    int     steps;
    bit     at_limit;
    int     corrected;
    eu_cw_t decisions;
    bit     released;
    bit     keep;
    bit     header_as_model;
  endclass

  // Decodes started under one configuration and dispatched after its change
  class bf_phase;
    string    name;
    eu_ref_bf old_settings;
    eu_ref_bf new_settings;
    bf_item   started [$];
    bf_item   later   [$];
    int       wanted;
  endclass

  // Traffic settings of one case
  class bf_case;
    string  name;
    bf_item items     [$];
    int     gap_max        = 5;
    int     gnt_pct        = 80;
    int     ready_pct      = 80;
    bit     stalls         = 1'b0;
    bit     throughput     = 1'b0;
    bit     bimodal        = 1'b0;
    int     bases;
    real    average;
    int     errors;
    bf_phase phases   [$];
  endclass

  // Hard planes of the slot store
  class bf_slot_store;
    eu_cw_t data[64];

    function void fill(int slot, const ref eu_cw_t cw);
      data[slot] = cw;
    endfunction

    function eu_beat_t beat(int slot, int index);
      return data[slot][index];
    endfunction
  endclass

  // Codewords, error patterns and model predictions, kept out of the timed tasks
  class bf_stimulus;
    eu_ref_bf   model;
    bf_stimulus stimulus;

    function new(eu_ref_bf reference);
      model = reference;
    endfunction

    function void random_codeword(ref eu_cw_t cw);
      eu_host_t host;
      for (int b = 0; b < HOST_BEATS; b++) begin
        for (int w = 0; w < BEAT_W / 32; w++) host[b][w*32+:32] = $urandom;
      end
      host[META_BEAT][BEAT_W-1:META_W] = '0;
      eu_ref_code::encode(host, cw);
    endfunction

    // Distinct error positions among codeword bits first to last
    function void add_errors(ref eu_cw_t cw, input int count, input int first, input int last);
      bit taken[int];
      while (taken.size() < count) begin
        int position = $urandom_range(last, first);
        if (!taken.exists(position)) begin
          taken[position] = 1'b1;
          cw[position/BEAT_W][position%BEAT_W] ^= 1'b1;
        end
      end
    endfunction

    function bf_item predict(const ref eu_cw_t hard, input string kind, input int errors);
      bf_item item = new();
      item.hard   = hard;
      item.kind   = kind;
      item.errors = errors;
      model.decode(item.hard, item.ok, item.iterations, item.corrected, item.decisions);
      item.flip_backs = model.flip_backs;
      item.steps      = model.steps_run;
      item.at_limit   = model.stop_rule == 2;
      return item;
    endfunction

    function bf_item with_errors(string kind, int errors, int first = 0, int last = N_BITS - 1);
      eu_cw_t cw;
      random_codeword(cw);
      add_errors(cw, errors, first, last);
      return predict(cw, kind, errors);
    endfunction

    // Valid codewords, sums of two and the all-zero word
    function void zero_syndrome(ref bf_item items[$]);
      eu_cw_t first;
      eu_cw_t second;
      for (int n = 0; n < 6; n++) begin
        random_codeword(first);
        items.push_back(predict(first, "valid", 0));
        random_codeword(second);
        for (int b = 0; b < CW_BEATS; b++) second[b] ^= first[b];
        items.push_back(predict(second, "sum of two", 0));
      end
      for (int b = 0; b < CW_BEATS; b++) first[b] = '0;
      items.push_back(predict(first, "all zeros", 0));
    endfunction

    function void weights(ref bf_item items[$]);
      int counts[] = '{1, 2, 3, 5, 8, 12, 20, 30, 40, 50, 60, 75, 90, 110, 140, 200, 300, 500};
      foreach (counts[w]) begin
        for (int n = 0; n < 3; n++) items.push_back(with_errors("random", counts[w]));
      end
      items.shuffle();
    endfunction

    function void parity_only(ref bf_item items[$]);
      for (int n = 0; n < 16; n++)
      items.push_back(with_errors("parity only", 1 + 4 * n, P0_COL * Z));
    endfunction

    // Patterns where the model flips a bit back to its loaded value
    function int flip_back(ref bf_item items[$], input int wanted);
      int tried = 0;
      while (items.size() < wanted && tried < 300) begin
        bf_item item = with_errors("flip back", $urandom_range(110, 35));
        tried++;
        if (item.flip_backs > 0) items.push_back(item);
      end
      return tried;
    endfunction

    function void uniform(ref bf_item items[$], input string kind, input int count, input int low,
                          input int high);
      for (int n = 0; n < count; n++) items.push_back(with_errors(kind, $urandom_range(high, low)));
    endfunction

    function void steps(ref bf_item items[$], input string kind, input int count, input int first,
                        input int step);
      for (int n = 0; n < count; n++) items.push_back(with_errors(kind, first + step * n));
    endfunction

    // Keep set on every item, or on a random half of them
    function void set_keep(ref bf_item items[$], input bit mixed);
      foreach (items[n]) items[n].keep = mixed ? 1'($urandom_range(1)) : 1'b1;
    endfunction

    // Fixed error count lowered until the model averages at most five iterations
    function real throughput(ref bf_item items[$], inout int errors);
      real average;
      do begin
        int sum = 0;
        items.delete();
        errors -= 4;
        for (int n = 0; n < 120; n++) items.push_back(with_errors("throughput", errors));
        foreach (items[n]) sum += items[n].iterations;
        average = real'(sum) / items.size();
      end while (average > 5.0);
      return average;
    endfunction

    // Bit k of column c sits in check (k - s) mod Z of each row it touches, and
    // that check covers bit (m + s') mod Z of every other column of the row
    function void neighbours(int position, ref int found[$]);
      int c = position / Z;
      int k = position % Z;
      found.delete();
      eu_ref_code::build();
      for (int e = 0; e < eu_ref_code::col_degree[c]; e++) begin
        int row = eu_ref_code::col_row[c][e];
        int check = (k - eu_ref_code::col_shift[c][e] + Z) % Z;
        for (int other = 0; other < COLS; other++) begin
          if (other == c) continue;
          for (int f = 0; f < eu_ref_code::col_degree[other]; f++) begin
            if (eu_ref_code::col_row[other][f] == row)
              found.push_back(other * Z + (check + eu_ref_code::col_shift[other][f]) % Z);
          end
        end
      end
    endfunction

    // The decode of a pattern on any codeword is that of the pattern alone
    function int pattern_iterations(const ref eu_cw_t flips);
      bit     ok;
      int     iterations;
      int     corrected;
      eu_cw_t decisions;
      model.decode(flips, ok, iterations, corrected, decisions);
      return ok ? iterations : -1;
    endfunction

    // From a random pattern that the model corrects, each round adds one error
    // beside an existing one. The first candidate that still converges in more
    // iterations (at most wanted) is kept, or else one that keeps the count, so
    // the pattern can cross a plateau.
    function bit grow(int wanted, ref eu_cw_t flips);
      for (int start = 0; start < GROW_STARTS; start++) begin
        int positions[$];
        int taken = -1;

        for (int tries = 0; tries < GROW_START_TRIES && taken < 0; tries++) begin
          foreach (flips[b]) flips[b] = '0;
          add_errors(flips, GROW_START_ERRORS, 0, N_BITS - 1);
          taken = pattern_iterations(flips);
        end
        if (taken < 0) continue;
        positions.delete();
        for (int position = 0; position < N_BITS; position++) begin
          if (flips[position/BEAT_W][position%BEAT_W]) positions.push_back(position);
        end

        for (int round = 0; round < GROW_ROUNDS && taken < wanted; round++) begin
          int level = -1;
          int added = -1;
          for (int n = 0; n < GROW_CANDIDATES && level <= taken; n++) begin
            int     near [$];
            int     position;
            int     seen;
            eu_cw_t trial;
            neighbours(positions[$urandom_range(positions.size() - 1)], near);
            position = near[$urandom_range(near.size() - 1)];
            if (flips[position/BEAT_W][position%BEAT_W]) continue;
            trial = flips;
            trial[position/BEAT_W][position%BEAT_W] = 1'b1;
            seen = pattern_iterations(trial);
            if (seen <= wanted && seen >= taken && seen > level) begin
              level = seen;
              added = position;
            end
          end
          if (added >= 0) begin
            flips[added/BEAT_W][added%BEAT_W] = 1'b1;
            positions.push_back(added);
            taken = level;
          end
        end
        if (taken == wanted) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Every column rotated by the same amount, which the quasi-cyclic code and
    // the column-wise decoder map onto the same decode
    function void rotate(const ref eu_cw_t flips, input int amount, ref eu_cw_t rotated);
      foreach (rotated[b]) rotated[b] = '0;
      for (int position = 0; position < N_BITS; position++) begin
        if (flips[position/BEAT_W][position%BEAT_W]) begin
          int moved = position - position % Z + (position % Z + amount) % Z;
          rotated[moved/BEAT_W][moved%BEAT_W] = 1'b1;
        end
      end
    endfunction

    // Codewords the model decodes in exactly one and exactly nine iterations,
    // in pairs of each. Few errors converge in the first iteration. The slow
    // ones are grown patterns, each rotated by a random amount onto a random
    // codeword. Two one-iteration decodes in a row leave the core waiting if a
    // buffer turns round slowly.
    function int bimodal(ref bf_item items[$], input int wanted);
      bf_item item;
      bf_item low      [$];
      bf_item high     [$];
      eu_cw_t bases    [BIMODAL_BASES];
      int     grown = 0;

      for (int n = 0; n < BIMODAL_BASES; n++) grown += grow(BIMODAL_HIGH, bases[grown]);

      for (int tried = 0; tried < BIMODAL_TRIES && low.size() < wanted; tried++) begin
        item = with_errors("one iteration", $urandom_range(12, 1));
        if (item.iterations == BIMODAL_LOW) low.push_back(item);
      end
      while (grown != 0 && high.size() < wanted) begin
        eu_cw_t cw;
        eu_cw_t rotated;
        int     errors = 0;
        random_codeword(cw);
        rotate(bases[$urandom_range(grown - 1)], $urandom_range(Z - 1), rotated);
        foreach (cw[b]) begin
          cw[b] ^= rotated[b];
          errors += $countones(rotated[b]);
        end
        high.push_back(predict(cw, "nine iterations", errors));
      end

      while (low.size() != 0 || high.size() != 0) begin
        repeat (2) if (low.size() != 0) items.push_back(low.pop_front());
        repeat (2) if (high.size() != 0) items.push_back(high.pop_front());
      end
      return grown;
    endfunction

    // A bound beyond the weight field of a reduced Z is held at the largest
    // value of the field, which no syndrome of that size reaches
    function int fit_weight(int bound);
      int largest = (1 << WEIGHT_W) - 1;
      return bound > largest ? largest : bound;
    endfunction

    // Reset values with the stall rule off and a short limit
    function eu_ref_bf change_base();
      eu_ref_bf settings = new();
      settings.max_iter     = CHANGE_LIMIT;
      settings.stall_limit  = 0;
      settings.weight_bound = '{fit_weight(32), fit_weight(256), fit_weight(1024)};
      return settings;
    endfunction

    // Decode of one codeword from its start under the given settings
    function bf_item decode_under(eu_ref_bf settings, const ref eu_cw_t hard, input string kind,
                                  input int errors);
      model.set_cfg(settings.get_cfg());
      return predict(hard, kind, errors);
    endfunction

    // An iteration from STALL_FIRST on that sets no new lowest weight, early
    // enough for a stall limit of 1 to end the decode before its limit
    function bit late_no_gain();
      int lowest = model.loaded_weight;
      for (int i = 0; i <= model.max_iter - 2; i++) begin
        if (i >= STALL_FIRST && model.iter_weight[i] >= lowest) return 1'b1;
        if (model.iter_weight[i] < lowest) lowest = model.iter_weight[i];
      end
      return 1'b0;
    endfunction

    // Each phase changes one field group, on codewords that decode differently
    // under the two settings. Thresholds of 7, and level 0 under bounds no
    // syndrome reaches, flip nothing until the limit, and the new settings
    // correct the word. The stall and limit phases take words that fail at
    // their limit.
    function bf_phase change_phase(int group, int count);
      bf_phase phase   = new();
      int      highest = (1 << WEIGHT_W) - 1;
      int      low;
      int      high;
      phase.old_settings = change_base();
      phase.new_settings = change_base();
      phase.wanted       = count;
      case (group)
        0: begin
          phase.name                = "thresholds";
          phase.old_settings.thresh = '{'{7, 7, 7}, '{7, 7, 7}, '{7, 7, 7}, '{7, 7, 7}};
          low                       = 20;
          high                      = 40;
        end
        1: begin
          phase.name                      = "weight bounds";
          phase.old_settings.thresh[0]    = '{7, 7, 7};
          phase.new_settings.thresh[0]    = '{7, 7, 7};
          phase.old_settings.weight_bound = '{highest, highest, highest};
          phase.new_settings.weight_bound = '{0, 0, 0};
          low                             = 20;
          high                            = 40;
        end
        2: begin
          phase.name                     = "stall limit";
          phase.new_settings.stall_limit = 1;
          low                            = 250;
          high                           = 400;
        end
        default: begin
          phase.name                  = "iteration limit";
          phase.old_settings.max_iter = 40;
          phase.new_settings.max_iter = 10;
          low                         = 250;
          high                        = 400;
        end
      endcase

      for (int tries = 0; tries < CHANGE_TRIES; tries++) begin
        eu_cw_t cw;
        bf_item first;
        bf_item second;
        bit     differs;
        int     errors = $urandom_range(high, low);
        bit     late;
        if (phase.started.size() == count && phase.later.size() == count) break;
        random_codeword(cw);
        add_errors(cw, errors, 0, N_BITS - 1);
        first  = decode_under(phase.old_settings, cw, {phase.name, ", started before the change"},
                              errors);
        late   = late_no_gain();
        second = decode_under(phase.new_settings, cw,
                              {phase.name, ", dispatched after the change"}, errors);
        case (group)
          0, 1:    differs = first.at_limit && !first.ok && second.ok && second.iterations <= 3;
          2:       differs = first.at_limit && !first.ok && late && !second.at_limit;
          default: differs = first.at_limit && !first.ok && first.iterations == 40;
        endcase
        if (!differs) continue;
        if (phase.started.size() < count) phase.started.push_back(first);
        else phase.later.push_back(second);
      end
      return phase;
    endfunction

    function void reset_config();
      model.max_iter     = 40;
      model.stall_limit  = 4;
      model.weight_bound = '{fit_weight(32), fit_weight(256), fit_weight(1024)};
      model.thresh       = '{'{3, 2, 2}, '{3, 2, 2}, '{4, 3, 2}, '{4, 3, 2}};
    endfunction

    // Case list, set up one at a time so that the model sees the case's configuration
    function bf_case build(int index, int num_bf);
      bf_case next = new();
      reset_config();
      case (index)
        0: begin
          next.name = "zero syndrome";
          zero_syndrome(next.items);
        end
        1: begin
          next.name    = "weights";
          next.gap_max = 20;
          weights(next.items);
        end
        2: begin
          next.name = "parity only";
          parity_only(next.items);
        end
        3: begin
          next.name = "flip back";
          void'(flip_back(next.items, 12));
        end
        4: begin
          next.name    = "stalled unload";
          next.gap_max = 0;
          next.gnt_pct = 100;
          next.stalls  = 1'b1;
          uniform(next.items, "stalled", 24, 1, 70);
        end
        5: begin
          next.name      = "burst";
          next.gap_max   = 0;
          next.gnt_pct   = 100;
          next.ready_pct = 75;
          uniform(next.items, "burst", 32, 0, 60);
        end
        6: begin
          next.name         = "limit 3";
          model.max_iter    = 3;
          model.stall_limit = 0;
          steps(next.items, "limit 3", 8, 20, 15);
        end
        7: begin
          next.name         = "stall 1";
          model.stall_limit = 1;
          steps(next.items, "stall 1", 8, 30, 15);
        end
        8: begin
          next.name      = "limit 0";
          model.max_iter = 0;
          steps(next.items, "limit 0", 4, 0, 1);
        end
        9: begin
          // Threshold 0 acts as 1, threshold 7 never flips, low weight bounds
          next.name          = "thresholds";
          model.thresh       = '{'{0, 1, 0}, '{3, 2, 2}, '{7, 3, 2}, '{4, 7, 7}};
          model.weight_bound = '{4, 24, 80};
          model.max_iter     = 30;
          model.stall_limit  = 6;
          steps(next.items, "thresholds", 10, 2, 12);
        end
        10: begin
          // Measured with one instance only. The empty case keeps its place so
          // that the cases after it run in both tests.
          next.name = "throughput";
          if (num_bf != 1) return next;
          next.gap_max    = 0;
          next.gnt_pct    = 100;
          next.ready_pct  = 100;
          next.throughput = 1'b1;
          next.errors     = 84;
          next.average    = throughput(next.items, next.errors);
        end
        11: begin
          next.name = "keep";
          uniform(next.items, "keep", 16, 0, 60);
          set_keep(next.items, 1'b0);
        end
        12: begin
          next.name      = "keep mixed";
          next.gap_max   = 0;
          next.gnt_pct   = 100;
          next.ready_pct = 75;
          uniform(next.items, "keep mixed", 32, 0, 60);
          set_keep(next.items, 1'b1);
        end
        13: begin
          // Measured with one instance only, as the throughput case. The stall
          // rule is off and the limit is nine iterations.
          next.name = "bimodal";
          if (num_bf != 1) return next;
          next.gap_max      = 0;
          next.gnt_pct      = 100;
          next.ready_pct    = 100;
          next.bimodal      = 1'b1;
          model.max_iter    = BIMODAL_HIGH;
          model.stall_limit = 0;
          next.bases        = bimodal(next.items, BIMODAL_EACH);
        end
        14: begin
          // One decode at a time, then one on every instance
          next.name = "config change";
          for (int group = 0; group < 4; group++) begin
            next.phases.push_back(change_phase(group, 1));
            if (num_bf > 1) next.phases.push_back(change_phase(group, num_bf));
          end
        end
        default: return null;
      endcase
      return next;
    endfunction
  endclass

  logic       clk;
  logic       rst_n;
  eu_bf_cfg_t cfg;

  eu_dispatch_if dispatch_bus ();
  eu_slot_rd_if bulk_bus ();
  eu_dec_res_if res_bus ();

  eu_bf_array #(
      .NUM_BF(NUM_BF)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .dispatch(dispatch_bus),
      .bulk_rd (bulk_bus),
      .res     (res_bus)
  );

  bind eu_bf tb_bf_timing u_timing (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_id   (job_id),
      .job_slot (job_slot),
      .rd_req   (rd_req),
      .rd_gnt   (rd_gnt),
      .rd_slot  (rd_slot),
      .rd_rvalid(rd_rvalid),
      .rd_rdata (rd_rdata),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_hdr  (res_hdr),
      .res_job  (res_job),
      .res_last (res_last)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  int                  passed;
  int                  failed;
  longint              cycle;
  eu_ref_bf            model;
  bf_stimulus          stimulus;
  bf_slot_store        store;

  bit                  slot_held       [SLOTS];
  bit                  slot_keep       [SLOTS];
  int                  kept_freed      [    $];
  bit           [72:0] slot_read       [SLOTS];
  int                  slot_job        [SLOTS];
  int                  free_slots      [    $];

  bf_item              outstanding     [int];
  int                  next_job;
  int                  completed;

  int                  gnt_pct;
  int                  ready_pct;
  bit                  ready_stalls;

  longint              header_cycles   [    $];
  longint              last_beat_cycle;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Model settings that the register fields of the configuration carry unchanged
  function automatic bit fits_fields(eu_ref_bf settings);
    eu_ref_bf copy = new();
    bit       same;
    copy.set_cfg(settings.get_cfg());
    same = copy.max_iter == settings.max_iter && copy.stall_limit == settings.stall_limit;
    for (int b = 0; b < 3; b++) same &= copy.weight_bound[b] == settings.weight_bound[b];
    for (int level = 0; level < 4; level++) begin
      for (int cls = 0; cls < 3; cls++) begin
        same &= copy.thresh[level][cls] == settings.thresh[level][cls];
      end
    end
    return same;
  endfunction

  // Decode cycle checks of the instances
  function automatic void fold_timing();
    passed += tb_bf_timing_pkg::passed;
    failed += tb_bf_timing_pkg::failed;
    tb_bf_timing_pkg::passed = 0;
    tb_bf_timing_pkg::failed = 0;
  endfunction

  function automatic void summary();
    fold_timing();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

  // Four decodes at the largest iteration limit end well within this
  function automatic void stall_check(input string name, input string what, input longint since);
    if (cycle - since > STALL_LIMIT) begin
      check(1'b0, $sformatf("%s: no %s for %0d cycles", name, what, STALL_LIMIT));
      summary();
      $fatal(1, "%s: dispatch stalled", name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  `EU_UNIT_CLOCK(clk)

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        summary();
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read return latency
  // ---------------------------------------------------------------------------
  // The array's read core passes a returned beat to its instance through one
  // register. Beats are recorded at the rising edge, as the instance monitors
  // record theirs, and matched at the falling edge.
  always @(posedge clk) begin
    if (rst_n && bulk_bus.rvalid) tb_bf_timing_pkg::port_return(bulk_bus.rdata);
  end

  always @(negedge clk) tb_bf_timing_pkg::match_returns(rst_n, cycle);

  // ---------------------------------------------------------------------------
  // Slot store on the bulk port
  // ---------------------------------------------------------------------------
  `EU_UNIT_STORE_PORT(bulk_bus)

  // The model steps inside this loop, so its random draws keep their place
  // among those of the other bench processes. A freed slot returns to the free
  // list a cycle later.
  task automatic store_loop();
    int slot;
    int beat;
    int released[$];
    forever begin
      @(posedge clk);
      while (released.size() != 0) free_slots.push_back(released.pop_front());
      while (kept_freed.size() != 0) free_slots.push_back(kept_freed.pop_front());
      slot = int'(bulk_bus.slot);
      beat = int'(bulk_bus.beat);

      if (rst_n && bulk_bus.req) begin
        if (bulk_bus.rel) check(bulk_bus.last, "bulk read with rel but not last");
        if (!slot_held[slot] || bulk_bus.plane != PLANE_HARD || beat >= CW_BEATS) begin
          check(1'b0, $sformatf(
                "bulk read of slot %0d plane %0d beat %0d that holds no plane",
                slot,
                bulk_bus.plane,
                beat
                ));
        end
      end

      `EU_UNIT_STORE_STEP(rst_n, bulk_bus, gnt_pct, store.beat(slot, beat))

      if (rst_n && bulk_bus.req && bulk_bus.gnt) begin
        slot_read[slot][beat] = 1'b1;
        if (bulk_bus.last) begin
          check(bulk_bus.rel == !slot_keep[slot], $sformatf(
                "last bulk read of slot %0d with rel %0d, dispatched with keep %0d",
                slot,
                bulk_bus.rel,
                slot_keep[slot]
                ));
          check(&slot_read[slot], $sformatf("slot %0d last read before every beat was read", slot));
        end
        if (bulk_bus.rel) begin
          if (outstanding.exists(slot_job[slot])) outstanding[slot_job[slot]].released = 1'b1;
          slot_held[slot] <= 1'b0;
          released.push_back(slot);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Result monitor with backpressure
  // ---------------------------------------------------------------------------
  // A slot dispatched with keep stays held by the decoder, so the bench frees it
  // once the result is complete, as the sequencer would after the soft read.
  function automatic void finish_item(bf_item item);
    if (item.keep) begin
      slot_held[item.slot] <= 1'b0;
      kept_freed.push_back(item.slot);
    end
    outstanding.delete(item.job);
    completed++;
    last_beat_cycle = cycle;
  endfunction

  task automatic result_loop();
    bit                  held;
    logic                held_hdr;
    logic   [ JOB_W-1:0] held_job;
    logic                held_ok;
    path_e               held_path;
    logic   [ITER_W-1:0] held_iterations;
    logic   [CORR_W-1:0] held_corrected;
    logic   [BEAT_W-1:0] held_data;
    logic                held_last;
    bf_item              current;
    int                  beat;
    int                  stall_left;

    held       = 1'b0;
    current    = null;
    beat       = 0;
    stall_left = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        held = 1'b0;
        continue;
      end

      // Payload held while valid and not ready
      if (held) begin
        check(res_bus.valid, "res valid dropped before ready");
        if (res_bus.valid) begin
          check(
              res_bus.hdr == held_hdr && res_bus.job == held_job && res_bus.ok == held_ok &&
                res_bus.path == held_path && res_bus.iterations == held_iterations &&
                res_bus.corrected == held_corrected && res_bus.last == held_last &&
                (held_hdr || res_bus.data == held_data),
              "res payload changed while stalled");
        end
      end

      if (res_bus.valid && res_bus.ready) begin
        if (current == null) begin
          check(res_bus.hdr, "result begins with a data beat");
          if (res_bus.hdr) begin
            int job = int'(res_bus.job);
            header_cycles.push_back(cycle);
            if (!outstanding.exists(job)) begin
              check(1'b0, $sformatf("result header for job %0d that is not decoding", job));
            end else begin
              bf_item item = outstanding[job];
              item.header_as_model = res_bus.ok == item.ok &&
                  int'(res_bus.iterations) == item.iterations &&
                  int'(res_bus.corrected) == item.corrected;
              check(res_bus.path == PATH_BF, $sformatf("job %0d path %0d", job, res_bus.path));
              if (item.keep) begin
                check(!item.released && slot_held[item.slot], $sformatf(
                      "job %0d dispatched with keep, slot %0d released by the decoder",
                      job,
                      item.slot
                      ));
                check(&slot_read[item.slot], $sformatf(
                      "job %0d result before every beat of slot %0d was read", job, item.slot));
              end else begin
                check(item.released, $sformatf("job %0d result before its slot was released", job));
              end
              check(
                  res_bus.ok == item.ok && int'(res_bus.iterations) == item.iterations &&
                    int'(res_bus.corrected) == item.corrected,
                  $sformatf(
                  {
                    "job %0d (%s, %0d errors) header ok %0d iterations %0d corrected %0d,",
                    " model ok %0d iterations %0d corrected %0d"
                  },
                  job,
                  item.kind,
                  item.errors,
                  res_bus.ok,
                  res_bus.iterations,
                  res_bus.corrected,
                  item.ok,
                  item.iterations,
                  item.corrected
                  ));
              check(res_bus.last == !res_bus.ok, $sformatf(
                    "job %0d header last %0d with ok %0d", job, res_bus.last, res_bus.ok));
              if (res_bus.ok && !res_bus.last) begin
                current = item;
                beat    = 0;
              end else begin
                finish_item(item);
              end
            end
          end
        end else begin
          eu_beat_t expected = beat < 64 ? current.decisions[beat]
                                         : {{Z{1'b0}}, current.decisions[META_BEAT][Z-1:0]};
          check(!res_bus.hdr, $sformatf("job %0d header inside a result", current.job));
          check(res_bus.data == expected, $sformatf(
                "job %0d (%s, %0d errors) data beat %0d",
                current.job,
                current.kind,
                current.errors,
                beat
                ));
          check(res_bus.last == (beat == 64), $sformatf(
                "job %0d last %0d on data beat %0d", current.job, res_bus.last, beat));
          beat++;
          if (res_bus.last || res_bus.hdr || beat == 65) begin
            finish_item(current);
            current = null;
          end
        end
      end

      held            = res_bus.valid && !res_bus.ready;
      held_hdr        = res_bus.hdr;
      held_job        = res_bus.job;
      held_ok         = res_bus.ok;
      held_path       = res_bus.path;
      held_iterations = res_bus.iterations;
      held_corrected  = res_bus.corrected;
      held_data       = res_bus.data;
      held_last       = res_bus.last;

      // Random ready, or long stalls at any beat
      if (ready_stalls) begin
        if (stall_left > 0) begin
          stall_left--;
          res_bus.ready <= 1'b0;
        end else if ($urandom_range(99) < 3) begin
          stall_left = $urandom_range(400, 50);
          res_bus.ready <= 1'b0;
        end else begin
          res_bus.ready <= 1'b1;
        end
      end else begin
        res_bus.ready <= ($urandom_range(99) < ready_pct);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch and case runner
  // ---------------------------------------------------------------------------
  // Job numbers still decoding are skipped
  function automatic int take_job();
    while (outstanding.exists(next_job)) next_job = (next_job + 1) % MAX_JOBS;
    take_job = next_job;
    next_job = (next_job + 1) % MAX_JOBS;
  endfunction

  // A free slot filled with the item's plane and offered on the dispatch port
  // until it is taken, with valid left high
  task automatic offer(input bf_item item, input string name);
    longint waited = cycle;
    while (free_slots.size() == 0) begin
      @(posedge clk);
      stall_check(name, "free slot", waited);
    end
    item.slot = free_slots.pop_front();
    item.job  = take_job();
    store.fill(item.slot, item.hard);
    slot_read[item.slot] = '0;
    slot_job[item.slot]  = item.job;
    slot_keep[item.slot] = item.keep;
    slot_held[item.slot] <= 1'b1;
    outstanding[item.job] = item;
    tb_bf_timing_pkg::steps[item.job]    = item.steps;
    tb_bf_timing_pkg::at_limit[item.job] = item.at_limit;
    tb_bf_timing_pkg::loaded_at.delete(item.job);
    tb_bf_timing_pkg::started_by.delete(item.job);

    dispatch_bus.valid <= 1'b1;
    dispatch_bus.job   <= JOB_W'(item.job);
    dispatch_bus.slot  <= SLOT_W'(item.slot);
    dispatch_bus.keep  <= item.keep;
    waited = cycle;
    do begin
      @(posedge clk);
      stall_check(name, "dispatch ready", waited);
    end while (!dispatch_bus.ready);
  endtask

  // Every result in, every slot released and every decode's cycles checked
  task automatic finish_results(input string name, input int decodes);
    longint waited = cycle;
    while (outstanding.size() != 0) begin
      @(posedge clk);
      if (cycle - waited > STALL_LIMIT) begin
        foreach (outstanding[job]) begin
          $display("missing result: job %0d slot %0d (%s, %0d errors), slot released %0d", job,
                   outstanding[job].slot, outstanding[job].kind, outstanding[job].errors,
                   outstanding[job].released);
        end
        check(1'b0, $sformatf("%s: %0d results missing", name, outstanding.size()));
        summary();
        $fatal(1, "%s: results missing", name);
      end
    end
    repeat (20) @(posedge clk);
    check(free_slots.size() == SLOTS, $sformatf(
          "%s: %0d slots not released", name, SLOTS - free_slots.size()));
    check(tb_bf_timing_pkg::checked == decodes, $sformatf(
          "%s: cycles of %0d of %0d decodes checked", name, tb_bf_timing_pkg::checked, decodes));
    fold_timing();
  endtask

  task automatic run_case(input bf_case next);
    int     ok_count = 0;
    int     iteration_sum = 0;
    longint start;
    int     gap;
    real    steady;
    real    overall;

    // Configuration changes only while every instance is idle
    check(fits_fields(model), $sformatf("%s: settings fit the configuration fields", next.name));
    cfg <= model.get_cfg();
    gnt_pct      = next.gnt_pct;
    ready_pct    = next.ready_pct;
    ready_stalls = next.stalls;
    header_cycles.delete();
    tb_bf_timing_pkg::checked = 0;
    repeat (4) @(posedge clk);
    start = cycle;

    foreach (next.items[n]) begin
      bf_item item = next.items[n];
      ok_count += item.ok;
      iteration_sum += item.iterations;
      offer(item, next.name);

      // Valid stays high into a back-to-back dispatch, because a second nonblocking
      // write of valid in the same time step was seen to be lost.
      gap = next.gap_max > 0 ? $urandom_range(next.gap_max) : 0;
      if (gap > 0 || n == next.items.size() - 1) dispatch_bus.valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end

    finish_results(next.name, next.items.size());
    $display("case %-14s %3d decodes, %3d ok, model average %0.2f iterations, %0d failed so far",
             next.name, next.items.size(), ok_count, real'(iteration_sum) / next.items.size(),
             failed);

    // Continuous dispatch at an error count where the model averages at most five iterations
    if (next.throughput) begin
      steady  = real'(header_cycles[$] - header_cycles[0]) / (header_cycles.size() - 1);
      overall = real'(last_beat_cycle - start) / next.items.size();
      $display("throughput: %0d errors a codeword, model average %0.2f iterations", next.errors,
               next.average);
      $display("throughput: %0.1f cycles a codeword between headers, %0.1f from first dispatch",
               steady, overall);
      $display("throughput: limit %0d cycles in the small build, %0d in the large build",
               SMALL_LIMIT, LARGE_LIMIT);
      check(next.average <= 5.0, "throughput traffic averages at most five iterations");
      check(header_cycles.size() == next.items.size(), "throughput results counted");
      check(steady <= real'(SMALL_LIMIT), $sformatf("throughput %0.1f cycles a codeword", steady));
    end

    // Continuous dispatch, half the codewords at one model iteration and half at nine
    if (next.bimodal) begin
      int low = 0;
      int high = 0;
      int high_ok = 0;
      foreach (next.items[n]) begin
        low += (next.items[n].iterations == BIMODAL_LOW);
        high += (next.items[n].iterations == BIMODAL_HIGH);
        high_ok += (next.items[n].iterations == BIMODAL_HIGH && next.items[n].ok);
      end
      steady  = real'(header_cycles[$] - header_cycles[0]) / (header_cycles.size() - 1);
      overall = real'(last_beat_cycle - start) / next.items.size();
      $display("bimodal: %0d codewords at %0d model iteration, %0d at %0d (%0d of them ok)", low,
               BIMODAL_LOW, high, BIMODAL_HIGH, high_ok);
      $display("bimodal: model average %0.2f iterations", real'(iteration_sum) / next.items.size());
      $display("bimodal: %0.1f cycles a codeword between headers, %0.1f from first dispatch",
               steady, overall);
      $display("bimodal: limit %0d cycles in the small build, %0d in the large build",
               SMALL_LIMIT, LARGE_LIMIT);
      $display("bimodal: %0d patterns of %0d model iterations grown", next.bases, BIMODAL_HIGH);
      check(next.bases == BIMODAL_BASES, "bimodal patterns grown");
      check(low == BIMODAL_EACH && high == BIMODAL_EACH, "bimodal codewords found");
      check(high_ok == BIMODAL_EACH, "bimodal nine-iteration codewords corrected");
      check(header_cycles.size() == next.items.size(), "bimodal results counted");
      check(steady <= real'(SMALL_LIMIT), $sformatf("bimodal %0.1f cycles a codeword", steady));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration changes during decodes
  // ---------------------------------------------------------------------------
  // One dispatch, with valid dropped once it is taken
  task automatic send(input bf_item item, input string name);
    offer(item, name);
    dispatch_bus.valid <= 1'b0;
    @(posedge clk);
  endtask

  // A decode has started by the cycle its instance monitor gives, because its
  // header is due t steps after that cycle and the core runs a step a cycle.
  // It cannot take its first step before its last beat has arrived, so its
  // last step is at its load cycle + t or later. The change is placed
  // CHANGE_AFTER cycles after the latest start of the old decodes and must
  // leave each of them CHANGE_STEPS_LEFT steps and its result still to come.
  // Decodes dispatched after the change start after it.
  task automatic run_phase(input bf_phase phase, input string name);
    string  title = $sformatf("%s, %s, %0d at a time", name, phase.name, phase.wanted);
    int     total = phase.started.size() + phase.later.size();
    longint waited;
    longint latest;
    longint changed;
    longint left;
    bit     loaded;
    int     as_model[2] = '{0, 0};

    check(phase.started.size() == phase.wanted && phase.later.size() == phase.wanted, $sformatf(
          "%s: %0d and %0d of %0d codewords found", title, phase.started.size(),
          phase.later.size(), phase.wanted));
    check(fits_fields(phase.old_settings) && fits_fields(phase.new_settings), $sformatf(
          "%s: settings fit the configuration fields", title));

    // Old settings while every instance is idle
    cfg <= phase.old_settings.get_cfg();
    tb_bf_timing_pkg::checked = 0;
    repeat (4) @(posedge clk);
    foreach (phase.started[n]) send(phase.started[n], title);

    // Every old decode loaded
    waited = cycle;
    do begin
      @(posedge clk);
      stall_check(title, "load of the old decodes", waited);
      loaded = 1'b1;
      latest = 0;
      foreach (phase.started[n]) begin
        int job = phase.started[n].job;
        if (!tb_bf_timing_pkg::started_by.exists(job)) loaded = 1'b0;
        else if (tb_bf_timing_pkg::started_by[job] > latest)
          latest = tb_bf_timing_pkg::started_by[job];
      end
    end while (!loaded);
    while (cycle < latest + CHANGE_AFTER) @(posedge clk);

    // Change and its place in every old decode
    cfg <= phase.new_settings.get_cfg();
    changed = cycle;
    left    = -1;
    foreach (phase.started[n]) begin
      bf_item item = phase.started[n];
      longint start_by = tb_bf_timing_pkg::started_by[item.job];
      longint last_step = tb_bf_timing_pkg::loaded_at[item.job] + longint'(item.steps);
      check(outstanding.exists(item.job) && changed + CHANGE_STEPS_LEFT <= last_step, $sformatf(
            "%s: change at cycle %0d inside job %0d, started by %0d, steps until %0d", title,
            changed, item.job, start_by, last_step));
      if (left < 0 || last_step - changed < left) left = last_step - changed;
    end

    foreach (phase.later[n]) send(phase.later[n], title);

    finish_results(title, total);
    foreach (phase.started[n]) as_model[0] += phase.started[n].header_as_model;
    foreach (phase.later[n]) as_model[1] += phase.later[n].header_as_model;
    $display("%s", $sformatf(
             {
               "case %s: change %0d cycles after the latest start, %0d steps or more left,",
               " headers as the model %0d of %0d before and %0d of %0d after, %0d failed so far"
             },
             title,
             changed - latest,
             left,
             as_model[0],
             phase.started.size(),
             as_model[1],
             phase.later.size(),
             failed
             ));
  endtask

  task automatic run_changes(input bf_case next);
    gnt_pct      = 100;
    ready_pct    = 100;
    ready_stalls = 1'b0;
    foreach (next.phases[n]) run_phase(next.phases[n], next.name);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    bf_case next;

    passed       = 0;
    failed       = 0;
    completed    = 0;
    next_job     = 0;
    gnt_pct      = 100;
    ready_pct    = 100;
    ready_stalls = 1'b0;

    gnt_roll       = 1'b0;
    rvalid_q       = 1'b0;
    rdata_q        = '0;
    store_cycle    = 0;
    store_last_due = 0;

    for (int s = 0; s < SLOTS; s++) begin
      slot_held[s] = 1'b0;
      slot_keep[s] = 1'b0;
      slot_read[s] = '0;
      slot_job[s]  = -1;
      free_slots.push_back(s);
    end
    model              = new();
    stimulus           = new(model);
    store              = new();
    cfg                = model.get_cfg();
    dispatch_bus.valid = 1'b0;
    dispatch_bus.job   = '0;
    dispatch_bus.slot  = '0;
    dispatch_bus.keep  = 1'b0;
    res_bus.ready      = 1'b0;

    rst_n              = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    fork
      store_loop();
      result_loop();
    join_none
    repeat (4) @(posedge clk);

    $display("eu_bf_array with NUM_BF = %0d", NUM_BF);
    for (int index = 0;; index++) begin
      next = stimulus.build(index, NUM_BF);
      if (next == null) break;
      if (index == 0) begin
        foreach (next.items[n]) begin
          check(next.items[n].ok && next.items[n].iterations == 0 && next.items[n].corrected == 0,
                "model gives zero iterations for a zero syndrome");
        end
      end
      if (index == 3) check(next.items.size() == 12, "flip-back patterns found");
      if (index == 12) begin
        int kept = 0;
        foreach (next.items[n]) kept += next.items[n].keep;
        check(kept != 0 && kept != next.items.size(), "keep mixed case holds both kinds");
      end
      if (next.items.size() != 0) run_case(next);
      if (next.phases.size() != 0) run_changes(next);
    end

    // Every instance must have decodes checked at their own figure
    check(tb_bf_timing_pkg::instances == NUM_BF, "one cycle monitor an instance");
    for (int i = 0; i < tb_bf_timing_pkg::instances; i++) begin
      $display("decode cycles: instance %0d, %0d decodes at their own figure, %0d behind a result",
               i, tb_bf_timing_pkg::on_time[i], tb_bf_timing_pkg::behind[i]);
      check(tb_bf_timing_pkg::on_time[i] > 0, $sformatf(
            "instance %0d has decodes at their own figure", i));
    end

    // Every returned beat reached its instance a cycle after the array port
    $display("read returns: %0d beats passed to an instance a cycle after the array port",
             tb_bf_timing_pkg::returns_checked);
    check(tb_bf_timing_pkg::returns_checked == CW_BEATS * completed, $sformatf(
          "%0d read returns checked for %0d decodes", tb_bf_timing_pkg::returns_checked,
          completed));

    check(completed > 0, "results received");
    summary();
    if (failed != 0) $fatal(1, "eu_bf_array test failed");
    $finish;
  end

endmodule
