// =============================================================================
// eu_ref_ms.svh : layered log-sum min-sum decoder, fixed point
// =============================================================================

typedef byte eu_llrs_t[COLS][Z];

class eu_ref_ms;

  localparam int MAX_ITER = 20;
  localparam int MAX_DEGREE = 40;
  localparam int MSG_MAX = 31;
  localparam int POST_MAX = 127;
  localparam int SUM_BASE = 39;

  // Check weights round(2^((39 - a) / 2)) of an input magnitude a
  localparam int WEIGHT[MSG_MAX+1] = '{
    741455, 524288, 370728, 262144, 185364, 131072, 92682, 65536,
    46341,  32768,  23170,  16384,  11585,  8192,   5793,  4096,
    2896,   2048,   1448,   1024,   724,    512,    362,   256,
    181,    128,    91,     64,     45,     32,     23,    16
  };

  // ---------------------------------------------------------------------------
  // Configuration, reset values of MS_LIMITS
  // ---------------------------------------------------------------------------
  int max_iter = 20;
  int offset = 0;

  // ---------------------------------------------------------------------------
  // Figures of the last decode
  // ---------------------------------------------------------------------------
  int limit_used;
  int iter_weight[MAX_ITER];
  int posterior[COLS][Z];

  function void set_cfg(eu_pkg::eu_ms_cfg_t cfg);
    max_iter = int'(cfg.max_iter);
    offset   = int'(cfg.offset);
  endfunction

  function eu_pkg::eu_ms_cfg_t get_cfg();
    eu_pkg::eu_ms_cfg_t cfg;
    cfg.max_iter = eu_pkg::ITER_W'(max_iter);
    cfg.offset   = eu_pkg::MSG_MAG_W'(offset);
    return cfg;
  endfunction

  function int limit();
    return max_iter < MAX_ITER ? max_iter : MAX_ITER;
  endfunction

  // ---------------------------------------------------------------------------
  // Circulants of each layer
  // ---------------------------------------------------------------------------
  static bit built;
  static int row_degree[ROWS];
  static int row_col[ROWS][MAX_DEGREE];
  static int row_shift[ROWS][MAX_DEGREE];

  static function void build();
    int taken[ROWS];
    if (built) return;

    // Schedule order must take every row once
    foreach (taken[r]) taken[r] = 0;
    for (int p = 0; p < ROWS; p++) begin
      if (eu_code_pkg::LAYER_ORDER[p] < ROWS) taken[eu_code_pkg::LAYER_ORDER[p]]++;
    end
    foreach (taken[r]) begin
      if (taken[r] != 1) $fatal(1, "LAYER_ORDER takes row %0d %0d times", r, taken[r]);
    end

    for (int r = 0; r < ROWS; r++) begin
      row_degree[r] = 0;
      for (int c = 0; c < COLS; c++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          row_col[r][row_degree[r]]   = c;
          row_shift[r][row_degree[r]] = int'(eu_code_pkg::BASE_SHIFT[r][c]);
          row_degree[r]++;
        end
      end
    end
    built = 1'b1;
  endfunction

  static function int saturate(int value, int bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  // round(2 log2(sum)) from the leading one and the four bits below it
  static function int half_log(int sum);
    int lead = 0;
    int fraction;
    for (int k = 1; k < 31; k++) if (sum >= (1 << k)) lead = k;
    fraction = lead >= 4 ? (sum >> (lead - 4)) & 15 : (sum << (4 - lead)) & 15;
    return 2 * lead + int'(fraction >= 3) + int'(fraction >= 11);
  endfunction

  function int check_magnitude(int sum);
    int value = SUM_BASE - half_log(sum) - offset;
    if (value < 0) return 0;
    return value > MSG_MAX ? MSG_MAX : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  // Channel LLRs are -15 to 15, positive for a zero. Corrected bits are counted
  // against the sign of the channel LLR (a zero LLR counts as a zero bit), and
  // only for a successful decode.
  function void decode(const ref eu_llrs_t llr, output bit ok, output int iterations,
                       output int corrected, ref eu_cw_t decisions);
    byte      check_msg[ROWS][MAX_DEGREE][Z];
    eu_cols_t hard;
    eu_syn_t  syn;

    build();
    limit_used = limit();
    foreach (iter_weight[i]) iter_weight[i] = 0;

    // Posteriors from the channel, messages at zero
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) begin
        posterior[c][k] = int'(llr[c][k]);
        hard[c][k]      = posterior[c][k] < 0;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int e = 0; e < MAX_DEGREE; e++) begin
        for (int m = 0; m < Z; m++) check_msg[r][e][m] = 8'sd0;
      end
    end

    // Layers in schedule order, then the parity check
    ok         = 1'b0;
    iterations = 0;
    while (iterations < limit_used && !ok) begin
      for (int p = 0; p < ROWS; p++) begin
        int r = int'(eu_code_pkg::LAYER_ORDER[p]);
        for (int m = 0; m < Z; m++) begin
          int extrinsic[MAX_DEGREE];
          int q[MAX_DEGREE];
          int min1 = MSG_MAX + 1;
          int min2 = MSG_MAX + 1;
          int first = 0;
          int second = 0;
          int sum = 0;
          int far;
          int near1;
          int near2;
          bit parity = 1'b0;

          // Minima, their edges and the weight sum
          for (int e = 0; e < row_degree[r]; e++) begin
            int k = (m + row_shift[r][e]) % Z;
            int magnitude;
            extrinsic[e] = saturate(posterior[row_col[r][e]][k] - int'(check_msg[r][e][m]), POST_MAX);
            q[e] = saturate(extrinsic[e], MSG_MAX);
            magnitude = q[e] < 0 ? -q[e] : q[e];
            parity ^= q[e] < 0;
            sum += WEIGHT[magnitude];
            if (magnitude < min1) begin
              min2   = min1;
              second = first;
              min1   = magnitude;
              first  = e;
            end else if (magnitude < min2) begin
              min2   = magnitude;
              second = e;
            end
          end
          far   = check_magnitude(sum);
          near1 = check_magnitude(sum - WEIGHT[min1]);
          near2 = check_magnitude(sum - WEIGHT[min2]);

          // New messages and posteriors
          for (int e = 0; e < row_degree[r]; e++) begin
            int k = (m + row_shift[r][e]) % Z;
            int others = e == first ? near1 : (e == second ? near2 : far);
            bit negative = parity ^ (q[e] < 0);
            int message = negative ? -others : others;
            check_msg[r][e][m] = 8'(message);
            posterior[row_col[r][e]][k] = saturate(extrinsic[e] + message, POST_MAX);
          end
        end
      end

      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) hard[c][k] = posterior[c][k] < 0;
      end
      eu_ref_code::syndrome_cols(hard, syn);
      iter_weight[iterations] = eu_ref_code::syn_weight(syn);
      iterations++;
      ok = eu_ref_bf::all_zero(syn);
    end

    // Corrected bits of a success only
    corrected = 0;
    if (ok) begin
      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) corrected += int'(hard[c][k] != (llr[c][k] < 0));
      end
    end
    eu_ref_code::from_cols(hard, decisions);
  endfunction

endclass
