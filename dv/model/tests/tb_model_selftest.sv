// =============================================================================
// tb_model_selftest.sv : CRC, code, decoder and die model self-checks
// =============================================================================

module tb_model_selftest;
  import eu_model_pkg::*;

  int passed;
  int failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  function automatic void random_host(ref eu_host_t host);
    for (int b = 0; b < HOST_BEATS; b++) begin
      for (int w = 0; w < BEAT_W / 32; w++) host[b][w*32+:32] = $urandom;
    end
    host[META_BEAT][BEAT_W-1:META_W] = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Bit-serial bit-flipping decoder for cross-checking eu_ref_bf
  // ---------------------------------------------------------------------------
  // Plain loops over single bits, sharing no helper with the model.
  function automatic void serial_bf(const ref eu_cw_t hard, input eu_ref_bf cfg, output bit ok,
                                    output int iterations, output int corrected,
                                    ref eu_cw_t decisions);
    bit loaded  [N_BITS];
    bit current [N_BITS];
    bit actual  [  ROWS] [Z];
    bit seen    [  ROWS] [Z];
    int flipped [     $] [$];
    int weights [     $];
    int limit;
    int lowest;
    int no_gain;
    int level;
    int t;

    for (int i = 0; i < N_BITS; i++) loaded[i] = hard[i/BEAT_W][i%BEAT_W];
    current = loaded;
    foreach (actual[r, m]) actual[r][m] = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          for (int m = 0; m < Z; m++) begin
            actual[r][m] ^= loaded[c*Z+(m+int'(eu_code_pkg::BASE_SHIFT[r][c]))%Z];
          end
        end
      end
    end
    seen = actual;
    weights.push_back(0);
    foreach (actual[r, m]) weights[0] += actual[r][m];
    lowest  = weights[0];
    no_gain = 0;
    limit   = cfg.max_iter < 40 ? cfg.max_iter : 40;
    t       = 0;
    forever begin
      int flips_now[$];
      bit quiet;
      bit zero_seen;
      bit zero_actual;

      if (t >= 4) begin
        foreach (flipped[t-4][n]) begin
          int bit_index = flipped[t-4][n];
          int c = bit_index / Z;
          int k = bit_index % Z;
          for (int r = 0; r < ROWS; r++) begin
            if (eu_code_pkg::BASE_NZ[r][c])
              seen[r][(k-int'(eu_code_pkg::BASE_SHIFT[r][c])+Z)%Z] ^= 1'b1;
          end
        end
      end
      quiet = 1'b1;
      for (int back = 1; back <= 3; back++)
      if (t - back >= 0 && flipped[t-back].size() != 0) quiet = 1'b0;
      zero_seen   = 1'b1;
      zero_actual = 1'b1;
      foreach (seen[r, m]) begin
        if (seen[r][m]) zero_seen = 1'b0;
        if (actual[r][m]) zero_actual = 1'b0;
      end
      if (zero_seen && quiet) begin
        ok = 1'b1;
        iterations = (t + 72) / 73;
        break;
      end
      if (t == 73 * limit) begin
        ok = zero_actual;
        iterations = limit;
        break;
      end
      if (cfg.stall_limit > 0 && t > 73 && t % 73 == 8 && no_gain >= cfg.stall_limit) begin
        ok = 1'b0;
        iterations = t / 73;
        break;
      end

      if (t % 73 == 0) begin
        int w = t / 73 < 2 ? weights[0] : weights[t/73-1];
        level = 0;
        for (int b = 0; b < 3; b++) if (w >= cfg.weight_bound[b]) level++;
      end
      for (int c = 2 * (t % 73); c <= 2 * (t % 73) + 1 && c < COLS; c++) begin
        int cls = c < 129 ? 0 : (c == 129 ? 1 : 2);
        int limit_u = cfg.thresh[level][cls] < 1 ? 1 : cfg.thresh[level][cls];
        for (int k = 0; k < Z; k++) begin
          int u = 0;
          for (int r = 0; r < ROWS; r++) begin
            if (eu_code_pkg::BASE_NZ[r][c])
              u += seen[r][(k-int'(eu_code_pkg::BASE_SHIFT[r][c])+Z)%Z];
          end
          if (u >= limit_u) flips_now.push_back(c * Z + k);
        end
      end
      foreach (flips_now[n]) begin
        int c = flips_now[n] / Z;
        int k = flips_now[n] % Z;
        current[flips_now[n]] ^= 1'b1;
        for (int r = 0; r < ROWS; r++) begin
          if (eu_code_pkg::BASE_NZ[r][c])
            actual[r][(k-int'(eu_code_pkg::BASE_SHIFT[r][c])+Z)%Z] ^= 1'b1;
        end
      end
      flipped.push_back(flips_now);

      if (t % 73 == 72) begin
        int w = 0;
        foreach (actual[r, m]) w += actual[r][m];
        weights.push_back(w);
        if (w < lowest) begin
          lowest  = w;
          no_gain = 0;
        end else begin
          no_gain++;
        end
      end
      t++;
    end

    corrected = 0;
    for (int i = 0; i < N_BITS; i++) corrected += int'(current[i] ^ loaded[i]);
    for (int b = 0; b < CW_BEATS; b++) decisions[b] = '0;
    for (int i = 0; i < N_BITS; i++) decisions[i/BEAT_W][i%BEAT_W] = current[i];
  endfunction

  // ---------------------------------------------------------------------------
  // CRC check values
  // ---------------------------------------------------------------------------
  task automatic test_crc();
    bit        message[$];
    bit [15:0] empty;
    bit [15:0] byte31;
    bit [15:0] konst;
    bit [15:0] serial;

    empty = eu_ref_crc::crc_bits(message);
    for (int i = 0; i < 8; i++) message.push_back(bit'(8'h31 >> i));
    byte31 = eu_ref_crc::crc_bits(message);
    konst  = eu_ref_crc::k_const();
    message.delete();
    repeat (CRC_BITS) message.push_back(1'b0);
    serial = eu_ref_crc::crc_bits(message);

    $display("CRC of the empty message        0x%04h", empty);
    $display("CRC of byte 0x31, LSB first     0x%04h", byte31);
    $display("CRC of 16,496 zero bits (K)     0x%04h", konst);
    check(empty == 16'hffff, "empty message CRC");
    check(serial == konst, "K from the bit queue");
    check(eu_ref_crc::POLY == eu_pkg::CRC_POLY, "eu_pkg polynomial");
    check(eu_ref_crc::INIT == eu_pkg::CRC_INIT, "eu_pkg initial value");
  endtask

  // ---------------------------------------------------------------------------
  // Encoder, syndrome and CRC linearity
  // ---------------------------------------------------------------------------
  task automatic test_code();
    eu_host_t                host;
    eu_host_t                back;
    eu_cw_t                  first;
    eu_cw_t                  second;
    eu_cw_t                  sum;
    eu_syn_t                 syn;
    bit                      crc_ok;
    int                      weight;
    int                      zeros;
    bit               [15:0] konst;
    bit               [ 6:0] beat;
    bit               [ 8:0] lane;
    eu_pkg::verdict_e        verdict;

    konst = eu_ref_crc::k_const();
    for (int n = 0; n < 20; n++) begin
      random_host(host);
      eu_ref_code::encode(host, first);
      eu_ref_code::syndrome(first, syn);
      check(eu_ref_code::weight(syn) == 0, $sformatf("codeword %0d syndrome", n));
      verdict = eu_ref_code::verdict(first, 512, crc_ok, weight, zeros);
      check(verdict == eu_pkg::VERDICT_CLEAN && crc_ok, $sformatf("codeword %0d verdict", n));
      check(first[72][511:256] == '0, "beat 72 upper half");
      eu_ref_code::host_of(first, back);
      check(back == host, $sformatf("codeword %0d host view", n));

      // Error pattern equal to a codeword
      random_host(host);
      eu_ref_code::encode(host, second);
      foreach (sum[b]) sum[b] = first[b] ^ second[b];
      verdict = eu_ref_code::verdict(sum, 512, crc_ok, weight, zeros);
      check(weight == 0 && !crc_ok && verdict == eu_pkg::VERDICT_DECODE,
            "sum of two codewords is zero syndrome with CRC failure");
      check(eu_ref_crc::crc_a(sum) == (eu_ref_crc::field_a(sum) ^ konst) && eu_ref_crc::crc_b(sum
            ) == (eu_ref_crc::field_b(sum) ^ konst), "sum of two codewords fails both CRCs by K");

      // One flipped bit
      beat = 7'($urandom_range(71));
      lane = 9'($urandom_range(511));
      first[beat][lane] ^= 1'b1;
      verdict = eu_ref_code::verdict(first, 512, crc_ok, weight, zeros);
      check(verdict == eu_pkg::VERDICT_DECODE && weight >= 2 && weight <= 4, $sformatf(
            "single error weight %0d", weight));
    end

    // Check m of a circulant of shift s covers bit (m + s) mod 256
    for (int c = 0; c < COLS; c += 16) begin
      for (int b = 0; b < CW_BEATS; b++) sum[b] = '0;
      sum[c/2][(c%2)*Z+5] = 1'b1;
      eu_ref_code::syndrome(sum, syn);
      check(eu_ref_code::weight(syn) == eu_ref_code::col_degree[c], $sformatf("column %0d weight", c
            ));
      for (int e = 0; e < eu_ref_code::col_degree[c]; e++) begin
        check(syn[eu_ref_code::col_row[c][e]][(5-eu_ref_code::col_shift[c][e]+Z)%Z], $sformatf(
              "column %0d circulant %0d direction", c, e));
      end
    end

    // All ones reads erased, all zeros fails the CRCs
    foreach (sum[b]) sum[b] = '1;
    verdict = eu_ref_code::verdict(sum, 512, crc_ok, weight, zeros);
    check(verdict == eu_pkg::VERDICT_ERASED && zeros == 0, "all ones is erased");
    foreach (sum[b]) sum[b] = '0;
    verdict = eu_ref_code::verdict(sum, 512, crc_ok, weight, zeros);
    check(verdict == eu_pkg::VERDICT_DECODE && weight == 0 && !crc_ok && zeros == N_BITS,
          "all zeros fails the CRCs");
  endtask

  // ---------------------------------------------------------------------------
  // eu_ref_bf against the bit-serial decoder
  // ---------------------------------------------------------------------------
  task automatic add_errors(ref eu_cw_t cw, input int count);
    for (int n = 0; n < count; n++) begin
      int position = $urandom_range(N_BITS - 1);
      cw[position/BEAT_W][position%BEAT_W] ^= 1'b1;
    end
  endtask

  task automatic test_bf();
    eu_ref_bf model;
    eu_host_t host;
    eu_cw_t   cw;
    eu_cw_t   hard;
    eu_cw_t   fast_out;
    eu_cw_t   slow_out;
    bit       fast_ok;
    bit       slow_ok;
    int       fast_iter;
    int       slow_iter;
    int       fast_corr;
    int       slow_corr;
    int       errors    [] = '{0, 1, 3, 20, 45, 70, 100, 160};
    int       rules     [4                                    ];

    model = new();
    foreach (rules[i]) rules[i] = 0;
    for (int n = 0; n < 48; n++) begin
      int count = errors[n%errors.size()];
      random_host(host);
      eu_ref_code::encode(host, cw);
      hard = cw;
      add_errors(hard, count);
      case (n % 3)
        0: begin
          model.max_iter    = 40;
          model.stall_limit = 4;
        end
        1: begin
          model.max_iter    = 3;
          model.stall_limit = 0;
        end
        default: begin
          model.max_iter    = 12;
          model.stall_limit = 1;
        end
      endcase
      model.decode(hard, fast_ok, fast_iter, fast_corr, fast_out);
      rules[model.stop_rule]++;
      serial_bf(hard, model, slow_ok, slow_iter, slow_corr, slow_out);
      check(
          fast_ok == slow_ok && fast_iter == slow_iter && fast_corr == slow_corr &&
            fast_out == slow_out,
          $sformatf(
          "decode %0d with %0d errors: model %0d/%0d/%0d, serial %0d/%0d/%0d",
          n,
          count,
          fast_ok,
          fast_iter,
          fast_corr,
          slow_ok,
          slow_iter,
          slow_corr
          ));
      if (count == 0) check(fast_ok && fast_iter == 0 && fast_corr == 0, "clean load");
      if (count == 1) check(fast_ok && fast_out == cw && fast_corr == 1, "single error");
    end
    $display("stop rules seen: converged %0d, limit %0d, stall %0d", rules[1], rules[2], rules[3]);
    check(rules[1] > 0 && rules[2] > 0 && rules[3] > 0, "every stop rule reached");
  endtask

  // ---------------------------------------------------------------------------
  // Die model: retry offsets and sensings change the errors
  // ---------------------------------------------------------------------------
  task automatic test_die(input int cell_bits, input real shift);
    eu_ref_die die;
    eu_host_t  host;
    eu_cw_t    cw;
    eu_cw_t    hard;
    eu_cw_t    hi;
    eu_cw_t    lo;
    int        at_zero;
    int        best;
    int        best_offset;
    int        count;
    int        narrow;
    int        wide;
    string     line;

    die = new(cell_bits, 32'd7 + 32'(cell_bits));
    die.set_retention(3, 17, shift);
    for (int ptype = 0; ptype < cell_bits; ptype++) begin
      random_host(host);
      eu_ref_code::encode(host, cw);
      die.program_page(3, 17, 40, 1, ptype, cw);

      die.read(3, 17, 40, 1, ptype, 0, hard);
      at_zero = die.errors(3, 17, 40, 1, ptype, hard);
      best = at_zero;
      best_offset = 0;
      line = $sformatf("cells %0d shift %0.2f page type %0d errors: 0:%0d", cell_bits, shift, ptype,
                       at_zero);
      for (int offset = -4; offset >= -32; offset -= 4) begin
        die.read(3, 17, 40, 1, ptype, offset, hard);
        count = die.errors(3, 17, 40, 1, ptype, hard);
        line  = {line, $sformatf(" %0d:%0d", offset, count)};
        if (count < best) begin
          best        = count;
          best_offset = offset;
        end
      end
      $display("%s", line);
      check(at_zero >= 20, $sformatf("page type %0d retention raises errors at offset 0", ptype));
      check(best_offset < 0 && 2 * best < at_zero, $sformatf(
            "page type %0d best offset %0d has %0d errors against %0d",
            ptype,
            best_offset,
            best,
            at_zero
            ));

      // Sensings move away from the hard read as delta grows
      die.read_soft(3, 17, 40, 1, ptype, best_offset, 2, hard, hi, lo);
      narrow = 0;
      for (int b = 0; b < CW_BEATS; b++) narrow += $countones(hi[b] ^ lo[b]);
      die.read_soft(3, 17, 40, 1, ptype, best_offset, 8, hard, hi, lo);
      wide = 0;
      for (int b = 0; b < CW_BEATS; b++) wide += $countones(hi[b] ^ lo[b]);
      $display("  sensings differ in %0d bits at delta 2, %0d at delta 8", narrow, wide);
      check(wide > narrow, $sformatf("page type %0d sensings follow delta", ptype));
    end

    // Fresh block with no retention reads clean at offset 0
    die.set_retention(3, 18, 0.0);
    random_host(host);
    eu_ref_code::encode(host, cw);
    die.program_page(3, 18, 2, 0, 0, cw);
    die.read(3, 18, 2, 0, 0, 0, hard);
    count = die.errors(3, 18, 2, 0, 0, hard);
    $display("cells %0d fresh block errors at offset 0: %0d", cell_bits, count);
    check(count < 10, "fresh block reads nearly clean");

    // Never programmed page reads as nearly all ones
    die.read(5, 1, 9, 2, cell_bits - 1, 0, hard);
    count = eu_ref_code::zero_count(hard);
    $display("cells %0d erased page zeros: %0d", cell_bits, count);
    check(count <= 512, "erased page reads as nearly all ones");
  endtask

  // ---------------------------------------------------------------------------
  // Min-sum model on a noisy codeword
  // ---------------------------------------------------------------------------
  task automatic test_ms();
    eu_ref_ms model;
    eu_host_t host;
    eu_cw_t   cw;
    eu_cw_t   decisions;
    eu_llrs_t llr;
    bit       ok;
    int       iterations;
    int       corrected;

    model = new();
    for (int n = 0; n < 3; n++) begin
      random_host(host);
      eu_ref_code::encode(host, cw);
      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < Z; k++) llr[c][k] = cw[c/2][(c%2)*Z+k] ? -8'sd15 : 8'sd15;
      end
      for (int e = 0; e < 150 * n; e++) begin
        int position = $urandom_range(N_BITS - 1);
        bit one = cw[position/BEAT_W][position%BEAT_W];
        llr[position/Z][position%Z] = one ? 8'sd4 : -8'sd4;
      end
      model.decode(llr, ok, iterations, corrected, decisions);
      $display("min-sum with %0d weak wrong bits: ok %0d after %0d iterations, %0d corrected",
               150 * n, ok, iterations, corrected);
      check(ok && decisions == cw && iterations >= 1, $sformatf("min-sum decode %0d", n));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check-by-check min-sum decoder for cross-checking eu_ref_ms
  // ---------------------------------------------------------------------------
  // Every message is recomputed from all the other edges of its check, and the
  // check messages are kept for each (row, check, column), sharing no helper with
  // the model. An edge ranks below another when its |q| is smaller, or equal on a
  // lower column, and the two lowest-ranked edges leave their own weight out.
  int serial_msg   [  ROWS] [Z][COLS];
  int serial_post  [N_BITS];
  int serial_weights[32];
  int q_clamps;
  int post_clamps;
  int post_largest;

  function automatic void serial_init();
    foreach (serial_weights[a]) serial_weights[a] = int'($floor($pow(2.0, (39.0 - real'(a)) / 2.0) + 0.5));
  endfunction

  function automatic int serial_magnitude(int sum, int offset);
    int lead = $clog2(sum + 1) - 1;
    int below = ((sum * 16) >> lead) & 15;
    int value = 39 - (2 * lead + (below >= 3 ? 1 : 0) + (below >= 11 ? 1 : 0)) - offset;
    return value < 0 ? 0 : (value > 31 ? 31 : value);
  endfunction

  function automatic void serial_ms(const ref eu_llrs_t llr, input int max_iter, input int offset,
                                    output bit ok, output int iterations, output int corrected,
                                    ref eu_cw_t decisions);
    int limit = max_iter < 20 ? max_iter : 20;

    for (int i = 0; i < N_BITS; i++) serial_post[i] = int'(llr[i/Z][i%Z]);
    foreach (serial_msg[r, m, c]) serial_msg[r][m][c] = 0;
    ok         = 1'b0;
    iterations = 0;

    while (iterations < limit) begin
      bit satisfied = 1'b1;
      for (int layer = 0; layer < ROWS; layer++) begin
        int r = int'(eu_code_pkg::LAYER_ORDER[layer]);
        for (int m = 0; m < Z; m++) begin
          int cols[$];
          int bits[$];
          int x   [$];
          int q   [$];
          for (int c = 0; c < COLS; c++) begin
            if (eu_code_pkg::BASE_NZ[r][c]) begin
              int position = c * Z + (m + int'(eu_code_pkg::BASE_SHIFT[r][c])) % Z;
              int value = serial_post[position] - serial_msg[r][m][c];
              if (value > 127) value = 127;
              if (value < -127) value = -127;
              x.push_back(value);
              if (value > 31 || value < -31) q_clamps++;
              if (value > 31) value = 31;
              if (value < -31) value = -31;
              cols.push_back(c);
              bits.push_back(position);
              q.push_back(value);
            end
          end
          foreach (q[e]) begin
            int own = q[e] < 0 ? -q[e] : q[e];
            int rank = 0;
            int sum = 0;
            int sign = 1;
            int message;
            int total;
            foreach (q[o]) begin
              if (o != e) begin
                int magnitude = q[o] < 0 ? -q[o] : q[o];
                sum += serial_weights[magnitude];
                if (magnitude < own || (magnitude == own && o < e)) rank++;
                if (q[o] < 0) sign = -sign;
              end
            end
            if (rank >= 2) sum += serial_weights[own];
            message = sign * serial_magnitude(sum, offset);
            total = x[e] + message;
            if (total > 127 || total < -127) post_clamps++;
            if (total > post_largest) post_largest = total;
            if (-total > post_largest) post_largest = -total;
            if (total > 127) total = 127;
            if (total < -127) total = -127;
            serial_msg[r][m][cols[e]] = message;
            serial_post[bits[e]] = total;
          end
        end
      end
      iterations++;

      for (int r = 0; r < ROWS; r++) begin
        for (int m = 0; m < Z; m++) begin
          bit parity = 1'b0;
          for (int c = 0; c < COLS; c++) begin
            if (eu_code_pkg::BASE_NZ[r][c])
              parity ^= serial_post[c*Z+(m+int'(eu_code_pkg::BASE_SHIFT[r][c]))%Z] < 0;
          end
          if (parity) satisfied = 1'b0;
        end
      end
      if (satisfied) begin
        ok = 1'b1;
        break;
      end
    end

    corrected = 0;
    for (int b = 0; b < CW_BEATS; b++) decisions[b] = '0;
    for (int i = 0; i < N_BITS; i++) begin
      bit one = serial_post[i] < 0;
      decisions[i/BEAT_W][i%BEAT_W] = one;
      if (ok && one != (llr[i/Z][i%Z] < 0)) corrected++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel LLRs
  // ---------------------------------------------------------------------------
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // LLRs in the half-bit steps of the decoder, 2 / ln 2 a nat
  function automatic void noisy_llrs(const ref eu_cw_t cw, input real sigma, ref eu_llrs_t llr);
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) begin
        real y = (cw[c/2][(c%2)*Z+k] ? -1.0 : 1.0) + sigma * gauss();
        int  value = int'(y * 2.885 * 2.0 / (sigma * sigma));
        if (value > 15) value = 15;
        if (value < -15) value = -15;
        llr[c][k] = byte'(value);
      end
    end
  endfunction

  function automatic void strong_llrs(const ref eu_cw_t cw, input int magnitude, ref eu_llrs_t llr);
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) begin
        llr[c][k] = byte'(cw[c/2][(c%2)*Z+k] ? -magnitude : magnitude);
      end
    end
  endfunction

  function automatic void hard_of(const ref eu_llrs_t llr, ref eu_cw_t hard);
    for (int b = 0; b < CW_BEATS; b++) hard[b] = '0;
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) hard[c/2][(c%2)*Z+k] = llr[c][k] < 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // eu_ref_ms against the check-by-check decoder
  // ---------------------------------------------------------------------------
  task automatic test_ms_serial();
    eu_ref_ms model;
    eu_host_t host;
    eu_cw_t   cw;
    eu_cw_t   fast_out;
    eu_cw_t   slow_out;
    eu_llrs_t llr;
    bit       fast_ok;
    bit       slow_ok;
    int       fast_iter;
    int       slow_iter;
    int       fast_corr;
    int       slow_corr;
    bit       same_post;
    int       outcomes  [                                               2];
    real      sigmas    [] = '{0.38, 0.45, 0.47, 0.48, 0.50, 0.55, 0.47};
    int       offsets   [                     ] = '{1, 0, 2, 1, 3, 1, 1};
    int       limits    [                ] = '{20, 20, 20, 63, 20, 6, 2};

    model        = new();
    serial_init();
    q_clamps     = 0;
    post_clamps  = 0;
    post_largest = 0;
    outcomes     = '{0, 0};
    foreach (sigmas[n]) begin
      random_host(host);
      eu_ref_code::encode(host, cw);
      noisy_llrs(cw, sigmas[n], llr);
      model.max_iter = limits[n];
      model.offset   = offsets[n];
      model.decode(llr, fast_ok, fast_iter, fast_corr, fast_out);
      serial_ms(llr, limits[n], offsets[n], slow_ok, slow_iter, slow_corr, slow_out);
      same_post = 1'b1;
      for (int i = 0; i < N_BITS; i++)
      if (model.posterior[i/Z][i%Z] != serial_post[i]) same_post = 1'b0;
      outcomes[fast_ok]++;
      $display("min-sum sigma %0.2f offset %0d limit %2d: model %0d/%0d/%0d, serial %0d/%0d/%0d",
               sigmas[n], offsets[n], limits[n], fast_ok, fast_iter, fast_corr, slow_ok, slow_iter,
               slow_corr);
      check(
          fast_ok == slow_ok && fast_iter == slow_iter && fast_corr == slow_corr &&
              fast_out == slow_out && same_post,
          $sformatf("min-sum cross-check %0d", n));
    end
    $display("min-sum cross-check: %0d ok, %0d failed, %0d message clamps, largest posterior %0d",
             outcomes[1], outcomes[0], q_clamps, post_largest);
    check(outcomes[0] > 0 && outcomes[1] > 0, "cross-check covers success and failure");
    check(q_clamps > 0, "cross-check reaches the message limit");

    // Posteriors carry the unsaturated extrinsic value, so they pass 62
    check(post_largest > 62, $sformatf("posteriors beyond the message range, largest %0d",
                                       post_largest));
  endtask

  // ---------------------------------------------------------------------------
  // Min-sum known cases
  // ---------------------------------------------------------------------------
  task automatic test_ms_known();
    eu_ref_ms model;
    eu_host_t host;
    eu_cw_t   cw;
    eu_cw_t   decisions;
    eu_cw_t   hard;
    eu_llrs_t llr;
    bit       ok;
    int       iterations;
    int       corrected;
    bit       same;

    model = new();
    random_host(host);
    eu_ref_code::encode(host, cw);
    check(model.max_iter == 20 && model.offset == 0, "MS_LIMITS reset values");
    check(eu_ref_ms::saturate(200, 31) == 31 && eu_ref_ms::saturate(-200, 127
          ) == -127 && eu_ref_ms::saturate(-31, 31) == -31, "saturation bounds");

    // Clean strong codeword takes one iteration
    strong_llrs(cw, 15, llr);
    model.decode(llr, ok, iterations, corrected, decisions);
    check(ok && iterations == 1 && corrected == 0 && decisions == cw, "clean codeword");

    // One weak wrong bit
    llr[40][17] = cw[20][17] ? 8'sd1 : -8'sd1;
    model.decode(llr, ok, iterations, corrected, decisions);
    check(ok && iterations == 1 && corrected == 1 && decisions == cw, $sformatf(
          "one weak wrong bit: ok %0d iterations %0d corrected %0d", ok, iterations, corrected));

    // Zero LLRs count as zeros, wrong signs count
    strong_llrs(cw, 12, llr);
    begin
      int ones = 0;
      int zeros = 0;
      int wrong = 0;
      for (int i = 0; i < N_BITS && (ones < 5 || zeros < 5 || wrong < 7); i += 97) begin
        bit one = cw[i/BEAT_W][i%BEAT_W];
        if (one && ones < 5) begin
          llr[i/Z][i%Z] = 8'sd0;
          ones++;
        end else if (!one && zeros < 5) begin
          llr[i/Z][i%Z] = 8'sd0;
          zeros++;
        end else if (wrong < 7) begin
          llr[i/Z][i%Z] = one ? 8'sd2 : -8'sd2;
          wrong++;
        end
      end
    end
    model.decode(llr, ok, iterations, corrected, decisions);
    check(ok && decisions == cw && corrected == 12, $sformatf(
          "corrected count with zero LLRs: ok %0d corrected %0d, expected 12", ok, corrected));

    // Limit 0 fails at once, even for a clean codeword
    strong_llrs(cw, 15, llr);
    model.max_iter = 0;
    model.decode(llr, ok, iterations, corrected, decisions);
    check(!ok && iterations == 0 && corrected == 0, "limit 0 fails with zero iterations");

    // Offset 31 keeps every message at zero, because no magnitude passes 21, so
    // posteriors stay at the channel LLRs
    noisy_llrs(cw, 0.45, llr);
    hard_of(llr, hard);
    model.offset = 31;
    for (int limit = 1; limit <= 63; limit += 31) begin
      model.max_iter = limit;
      model.decode(llr, ok, iterations, corrected, decisions);
      same = 1'b1;
      for (int i = 0; i < N_BITS; i++)
      if (model.posterior[i/Z][i%Z] != int'(llr[i/Z][i%Z])) same = 1'b0;
      check(
          !ok && iterations == (limit < 20 ? limit : 20) && corrected == 0 && same &&
              decisions == hard,
          $sformatf(
          "offset 31 limit %0d: ok %0d iterations %0d corrected %0d",
          limit,
          ok,
          iterations,
          corrected
          ));
    end
    strong_llrs(cw, 3, llr);
    model.decode(llr, ok, iterations, corrected, decisions);
    check(ok && iterations == 1 && corrected == 0 && decisions == cw, "offset 31 clean codeword");

    // Configuration fields
    begin
      eu_pkg::eu_ms_cfg_t cfg;
      cfg.max_iter = 6'd63;
      cfg.offset   = 5'd3;
      model.set_cfg(cfg);
      check(model.limit() == 20 && model.offset == 3 && model.get_cfg() == cfg, "MS_LIMITS fields");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Soft codes and LLR tables
  // ---------------------------------------------------------------------------
  task automatic test_llr();
    eu_llr_table_t                                            reset_entries;
    eu_llr_table_t                                            from_words;
    eu_llr_table_t                                            random_entries;
    eu_llr_table_t                                            from_pkg;
    logic          [eu_pkg::LLR_CODES-1:0][eu_pkg::LLR_W-1:0] row;
    eu_cw_t                                                   planes         [3];
    eu_llrs_t                                                 llr;
    int                                                       wrong;

    eu_ref_llr::reset_table(reset_entries);
    eu_ref_llr::table_of_words(32'h1C041C0C, 32'h14041C04, from_words);
    check(reset_entries == from_words, "reset table against the LLR_Tt reset words");
    check(reset_entries == '{12, -4, 4, -4, 4, -4, 4, -12}, "reset table entries");
    check(eu_ref_llr::code_of(1'b1, 1'b0, 1'b1) == 5 && eu_ref_llr::code_of(1'b0, 1'b1, 1'b0) == 2,
          "soft code bit order");
    check(eu_ref_llr::table_index(0, 0) == 0 && eu_ref_llr::table_index(1, 2
          ) == 18 && eu_ref_llr::table_index(3, 15) == 63, "table index");

    random_entries = '{-16, 15, -15, 0, -1, 7, -8, 1};
    for (int c = 0; c < 8; c++) row[c] = 5'(random_entries[c]);
    eu_ref_llr::table_of_pkg(row, from_pkg);
    check(from_pkg == random_entries, "table from the package type");
    check(eu_ref_llr::entry(random_entries, 0) == -8'sd15, "entry -16 used as -15");
    check(eu_ref_llr::entry(random_entries, 1) == 8'sd15 && eu_ref_llr::entry(random_entries, 4
          ) == -8'sd1, "entries 15 and -1");

    for (int p = 0; p < 3; p++) begin
      for (int b = 0; b < CW_BEATS; b++) begin
        for (int w = 0; w < 16; w++) planes[p][b][w*32+:32] = $urandom;
      end
    end
    eu_ref_llr::llrs_of(planes[0], planes[1], planes[2], random_entries, llr);
    wrong = 0;
    for (int i = 0; i < N_BITS; i++) begin
      int code = 4 * planes[2][i/BEAT_W][i%BEAT_W] + 2 * planes[1][i/BEAT_W][i%BEAT_W] + planes[0][i/BEAT_W][i%BEAT_W];
      int value = random_entries[code] == -16 ? -15 : random_entries[code];
      if (int'(llr[i/Z][i%Z]) != value) wrong++;
    end
    check(wrong == 0, $sformatf("LLRs from three planes, %0d wrong", wrong));
  endtask

  initial begin
    test_crc();
    test_code();
    test_bf();
    test_ms();
    test_ms_known();
    test_ms_serial();
    test_llr();
    test_die(3, 0.45);
    test_die(4, 0.45);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
