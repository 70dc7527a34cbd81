// =============================================================================
// eu_ref_code.svh : encoder, syndrome and precheck verdict
// =============================================================================

class eu_ref_code;

  // ---------------------------------------------------------------------------
  // Circulants of each column, taken from the base matrix
  // ---------------------------------------------------------------------------
  static bit built;
  static int col_degree[COLS];
  static int col_row[COLS][4];
  static int col_shift[COLS][4];

  static function void build();
    if (built) return;
    for (int c = 0; c < COLS; c++) begin
      col_degree[c] = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          col_row[c][col_degree[c]]   = r;
          col_shift[c][col_degree[c]] = int'(eu_code_pkg::BASE_SHIFT[r][c]);
          col_degree[c]++;
        end
      end
    end
    built = 1'b1;
  endfunction

  // Degree class: 0 for weight 4, 1 for column 129, 2 for columns 130 to 144
  static function int col_class(int c);
    if (c < P0_COL) return 0;
    if (c == P0_COL) return 1;
    return 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Circulant products
  // ---------------------------------------------------------------------------
  // P^s x, bit m = x[(m + s) mod Z]
  static function eu_col_t rot_down(eu_col_t x, int s);
    bit [2*Z-1:0] twice = {x, x};
    twice = twice >> s;
    return twice[Z-1:0];
  endfunction

  // Transpose of P^s applied to x, bit k = x[(k - s) mod Z]
  static function eu_col_t rot_up(eu_col_t x, int s);
    bit [2*Z-1:0] twice = {x, x};
    twice = twice << s;
    return twice[2*Z-1:Z];
  endfunction

  // ---------------------------------------------------------------------------
  // Beat and column views
  // ---------------------------------------------------------------------------
  static function void to_cols(const ref eu_cw_t cw, ref eu_cols_t cols);
    for (int c = 0; c < COLS; c++) cols[c] = cw[c/2][(c%2)*Z+:Z];
  endfunction

  static function void from_cols(const ref eu_cols_t cols, ref eu_cw_t cw);
    for (int b = 0; b < CW_BEATS; b++) cw[b] = '0;
    for (int c = 0; c < COLS; c++) cw[c/2][(c%2)*Z+:Z] = cols[c];
  endfunction

  static function void host_of(const ref eu_cw_t cw, ref eu_host_t host);
    for (int b = 0; b < 64; b++) host[b] = cw[b];
    host[64] = '0;
    host[META_BEAT][META_W-1:0] = cw[META_BEAT][META_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  static function void syndrome_cols(const ref eu_cols_t cols, ref eu_syn_t syn);
    build();
    for (int r = 0; r < ROWS; r++) syn[r] = '0;
    for (int c = 0; c < COLS; c++) begin
      for (int e = 0; e < col_degree[c]; e++) begin
        syn[col_row[c][e]] ^= rot_down(cols[c], col_shift[c][e]);
      end
    end
  endfunction

  static function void syndrome(const ref eu_cw_t cw, ref bit [Z-1:0] syn[ROWS]);
    eu_cols_t cols;
    to_cols(cw, cols);
    syndrome_cols(cols, syn);
  endfunction

  static function int syn_weight(const ref bit [Z-1:0] syn[ROWS]);
    int total = 0;
    for (int r = 0; r < ROWS; r++) total += $countones(syn[r]);
    return total;
  endfunction

  static function int weight(const ref bit [Z-1:0] syn[ROWS]);
    return syn_weight(syn);
  endfunction

  static function int zero_count(const ref eu_cw_t cw);
    int ones = 0;
    for (int b = 0; b < CW_BEATS - 1; b++) ones += $countones(cw[b]);
    ones += $countones(cw[CW_BEATS-1][Z-1:0]);
    return N_BITS - ones;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  static function void encode(const ref eu_host_t host, ref eu_cw_t cw);
    eu_cols_t cols;
    eu_col_t  lambda[ROWS];
    build();

    // Systematic part and CRC fields
    for (int b = 0; b < CW_BEATS; b++) cw[b] = '0;
    for (int b = 0; b < 64; b++) cw[b] = host[b];
    cw[META_BEAT][META_W-1:0] = host[META_BEAT][META_W-1:0];
    cw[META_BEAT][CRC_A_LSB+:16] = eu_ref_crc::crc_a(cw);
    cw[META_BEAT][CRC_B_LSB+:16] = eu_ref_crc::crc_b(cw);
    to_cols(cw, cols);

    // Contribution of columns 0 to 128
    for (int r = 0; r < ROWS; r++) lambda[r] = '0;
    for (int c = 0; c <= META_COL; c++) begin
      for (int e = 0; e < col_degree[c]; e++) begin
        lambda[col_row[c][e]] ^= rot_down(cols[c], col_shift[c][e]);
      end
    end

    // Dual-diagonal parity
    cols[P0_COL] = '0;
    for (int r = 0; r < ROWS; r++) cols[P0_COL] ^= lambda[r];
    cols[P0_COL+1] = lambda[0] ^ rot_down(cols[P0_COL], 1);
    for (int i = 1; i <= 14; i++) begin
      cols[P0_COL+1+i] = lambda[i] ^ cols[P0_COL+i] ^ (i == 7 ? cols[P0_COL] : '0);
    end
    from_cols(cols, cw);
  endfunction

  // ---------------------------------------------------------------------------
  // Precheck verdict
  // ---------------------------------------------------------------------------
  /* verilator lint_off VARHIDDEN */
  static function eu_pkg::verdict_e verdict(const ref eu_cw_t cw, input int erased_zeros,
                                            output bit crc_ok, output int weight, output int zeros);
    eu_syn_t syn;
    syndrome(cw, syn);
    weight = syn_weight(syn);
    zeros  = zero_count(cw);
    crc_ok = eu_ref_crc::fields_ok(cw);
    if (zeros <= erased_zeros) return eu_pkg::VERDICT_ERASED;
    if (weight == 0 && crc_ok) return eu_pkg::VERDICT_CLEAN;
    return eu_pkg::VERDICT_DECODE;
  endfunction
  /* verilator lint_on VARHIDDEN */

endclass
