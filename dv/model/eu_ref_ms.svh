// =============================================================================
// eu_ref_ms.svh : layered offset min-sum decoder, fixed point
// =============================================================================

typedef byte eu_llrs_t[COLS][Z];

class eu_ref_ms;

  localparam int MAX_ITER = 20;

  int max_iter = 20;
  int offset = 1;

  // ---------------------------------------------------------------------------
  // Circulants of each layer
  // ---------------------------------------------------------------------------
  static bit built;
  static int row_degree[ROWS];
  static int row_col[ROWS][40];
  static int row_shift[ROWS][40];

  static function void build();
    if (built) return;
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

  static function int saturate(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  // Channel LLRs are -15 to 15, positive for a zero. Corrected bits are counted
  // against the sign of the channel LLR (a zero LLR counts as a zero bit).
  function void decode(const ref eu_llrs_t llr, output bit ok, output int iterations,
                       output int corrected, ref eu_cw_t decisions);
    int       posterior                                         [COLS][ Z];
    byte      check_msg                                         [ROWS][40] [Z];
    eu_cols_t hard;
    eu_syn_t  syn;
    int       limit = max_iter < MAX_ITER ? max_iter : MAX_ITER;

    build();
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) begin
        posterior[c][k] = saturate(int'(llr[c][k]), 15);
        hard[c][k]      = posterior[c][k] < 0;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int e = 0; e < 40; e++) begin
        for (int m = 0; m < Z; m++) check_msg[r][e][m] = 8'sd0;
      end
    end

    ok         = 1'b0;
    iterations = 0;
    while (iterations < limit && !ok) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int m = 0; m < Z; m++) begin
          int q[40];
          int min1 = 32;
          int min2 = 32;
          int where = 0;
          bit parity = 1'b0;
          for (int e = 0; e < row_degree[r]; e++) begin
            int k = (m + row_shift[r][e]) % Z;
            int magnitude;
            q[e] = saturate(posterior[row_col[r][e]][k] - int'(check_msg[r][e][m]), 31);
            magnitude = q[e] < 0 ? -q[e] : q[e];
            parity ^= q[e] < 0;
            if (magnitude < min1) begin
              min2  = min1;
              min1  = magnitude;
              where = e;
            end else if (magnitude < min2) begin
              min2 = magnitude;
            end
          end
          for (int e = 0; e < row_degree[r]; e++) begin
            int k = (m + row_shift[r][e]) % Z;
            int others = (e == where ? min2 : min1) - offset;
            bit negative = parity ^ (q[e] < 0);
            int message;
            if (others < 0) others = 0;
            message = negative ? -others : others;
            check_msg[r][e][m] = 8'(message);
            posterior[row_col[r][e]][k] = saturate(q[e] + message, 127);
          end
        end
      end
      iterations++;

      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) hard[c][k] = posterior[c][k] < 0;
      end
      eu_ref_code::syndrome_cols(hard, syn);
      ok = eu_ref_bf::all_zero(syn);
    end

    corrected = 0;
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) corrected += int'(hard[c][k] != (llr[c][k] < 0));
    end
    eu_ref_code::from_cols(hard, decisions);
  endfunction

endclass
