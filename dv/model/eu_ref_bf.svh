// =============================================================================
// eu_ref_bf.svh : bit-flipping decoder, step by step
// =============================================================================

class eu_ref_bf;

  localparam int LAG = 4;
  localparam int MAX_ITER = 40;
  localparam int STALL_DELAY = 8;
  localparam int STEPS = CW_BEATS;

  // ---------------------------------------------------------------------------
  // Configuration, reset values of the registers
  // ---------------------------------------------------------------------------
  int max_iter                     = 40;
  int stall_limit                  = 4;
  int weight_bound  [       3]     = '{32, 256, 1024};
  int thresh        [       4] [3] = '{'{3, 2, 2}, '{3, 2, 2}, '{4, 3, 2}, '{4, 3, 2}};

  // ---------------------------------------------------------------------------
  // Figures of the last decode
  // ---------------------------------------------------------------------------
  int loaded_weight;
  int steps_run;
  int flips;
  int flip_backs;
  int stop_rule;
  int iter_weight   [MAX_ITER];

  function void set_cfg(eu_pkg::eu_bf_cfg_t cfg);
    max_iter    = int'(cfg.max_iter);
    stall_limit = int'(cfg.stall_limit);
    for (int b = 0; b < 3; b++) weight_bound[b] = int'(cfg.weight_bound[b]);
    for (int level = 0; level < 4; level++) begin
      for (int cls = 0; cls < 3; cls++) thresh[level][cls] = int'(cfg.thresh[level][cls]);
    end
  endfunction

  function eu_pkg::eu_bf_cfg_t get_cfg();
    eu_pkg::eu_bf_cfg_t cfg;
    cfg.max_iter    = eu_pkg::ITER_W'(max_iter);
    cfg.stall_limit = eu_pkg::ITER_W'(stall_limit);
    for (int b = 0; b < 3; b++) cfg.weight_bound[b] = eu_pkg::WEIGHT_W'(weight_bound[b]);
    for (int level = 0; level < 4; level++) begin
      for (int cls = 0; cls < 3; cls++)
      cfg.thresh[level][cls] = eu_pkg::THRESH_W'(thresh[level][cls]);
    end
    return cfg;
  endfunction

  function int level_of(int weight);
    int level = 0;
    for (int b = 0; b < 3; b++) if (weight >= weight_bound[b]) level++;
    return level;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  function void decode(const ref eu_cw_t hard, output bit ok, output int iterations,
                       output int corrected, ref eu_cw_t decisions);
    eu_cols_t loaded;
    eu_cols_t current;
    eu_syn_t  actual;
    eu_syn_t  seen;
    eu_col_t  pending    [LAG] [2];
    int       pending_col[LAG] [2];
    bit       pending_any[LAG];
    int       limit;
    int       lowest;
    int       no_gain;
    int       level;
    int       t;

    eu_ref_code::build();
    eu_ref_code::to_cols(hard, loaded);
    current = loaded;
    eu_ref_code::syndrome_cols(loaded, actual);
    seen          = actual;
    loaded_weight = eu_ref_code::syn_weight(actual);
    lowest        = loaded_weight;
    no_gain       = 0;
    level         = 0;
    flips         = 0;
    flip_backs    = 0;
    limit         = max_iter < MAX_ITER ? max_iter : MAX_ITER;
    for (int k = 0; k < LAG; k++) pending_any[k] = 1'b0;
    foreach (iter_weight[i]) iter_weight[i] = 0;
    ok         = 1'b0;
    iterations = 0;
    t          = 0;

    forever begin
      int slot;
      bit recent;
      int beat;
      int iteration;

      // Flips of step t - LAG reach the seen syndrome
      slot = t % LAG;
      if (pending_any[slot]) begin
        for (int k = 0; k < 2; k++) apply(seen, pending_col[slot][k], pending[slot][k]);
      end
      pending_any[slot] = 1'b0;
      recent = 1'b0;
      for (int k = 0; k < LAG; k++) recent |= pending_any[k];

      // Stop rules in order
      if (!recent && all_zero(seen)) begin
        ok         = 1'b1;
        iterations = (t + STEPS - 1) / STEPS;
        stop_rule  = 1;
        break;
      end
      if (t == STEPS * limit) begin
        ok         = all_zero(actual);
        iterations = limit;
        stop_rule  = 2;
        break;
      end
      if (stall_limit != 0 && t >= STEPS + STALL_DELAY && (t - STALL_DELAY) % STEPS == 0 &&
          no_gain >= stall_limit) begin
        ok         = 1'b0;
        iterations = (t - STALL_DELAY) / STEPS;
        stop_rule  = 3;
        break;
      end

      // Step t
      iteration = t / STEPS;
      beat      = t % STEPS;
      if (beat == 0) level = level_of(iteration < 2 ? loaded_weight : iter_weight[iteration-2]);
      for (int k = 0; k < 2; k++) begin
        int      c;
        eu_col_t flip;
        c                    = 2 * beat + k;
        pending_col[slot][k] = c;
        pending[slot][k]     = '0;
        if (c < COLS) begin
          flip = flip_of(seen, c, threshold(level, c));
          flips += $countones(flip);
          flip_backs += $countones(flip & (current[c] ^ loaded[c]));
          current[c] ^= flip;
          apply(actual, c, flip);
          pending[slot][k] = flip;
          if (flip != '0) pending_any[slot] = 1'b1;
        end
      end

      // Iteration end
      if (beat == STEPS - 1) begin
        iter_weight[iteration] = eu_ref_code::syn_weight(actual);
        if (iter_weight[iteration] < lowest) begin
          lowest  = iter_weight[iteration];
          no_gain = 0;
        end else begin
          no_gain++;
        end
      end
      t++;
    end

    steps_run = t;
    corrected = 0;
    for (int c = 0; c < COLS; c++) corrected += $countones(current[c] ^ loaded[c]);
    eu_ref_code::from_cols(current, decisions);
  endfunction

  // ---------------------------------------------------------------------------
  // Step helpers
  // ---------------------------------------------------------------------------
  function int threshold(int level, int c);
    int value = thresh[level][eu_ref_code::col_class(c)];
    return value < 1 ? 1 : value;
  endfunction

  // Bits of column c whose unsatisfied count reaches the threshold
  static function eu_col_t flip_of(const ref eu_syn_t seen, input int c, input int limit);
    eu_col_t at_least[5];
    for (int n = 0; n < 5; n++) at_least[n] = '0;
    at_least[0] = '1;
    for (int e = 0; e < eu_ref_code::col_degree[c]; e++) begin
      eu_col_t unsat;
      unsat = eu_ref_code::rot_up(seen[eu_ref_code::col_row[c][e]], eu_ref_code::col_shift[c][e]);
      for (int n = 4; n >= 1; n--) at_least[n] |= at_least[n-1] & unsat;
    end
    return limit > 4 ? '0 : at_least[limit];
  endfunction

  static function void apply(ref eu_syn_t syn, input int c, input eu_col_t flip);
    if (c >= COLS || flip == '0) return;
    for (int e = 0; e < eu_ref_code::col_degree[c]; e++) begin
      syn[eu_ref_code::col_row[c][e]] ^= eu_ref_code::rot_down(flip, eu_ref_code::col_shift[c][e]);
    end
  endfunction

  static function bit all_zero(const ref eu_syn_t syn);
    for (int r = 0; r < ROWS; r++) if (syn[r] != '0) return 1'b0;
    return 1'b1;
  endfunction

endclass
