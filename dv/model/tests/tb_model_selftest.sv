// =============================================================================
// tb_model_selftest.sv : CRC, code and die model self-checks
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
      for (int w = 0; w < 16; w++) host[b][w*32+:32] = $urandom;
    end
    host[64][511:224] = '0;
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

    for (int i = 0; i < N_BITS; i++) loaded[i] = hard[i/512][i%512];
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
    for (int i = 0; i < N_BITS; i++) decisions[i/512][i%512] = current[i];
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
      cw[position/512][position%512] ^= 1'b1;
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
        for (int k = 0; k < Z; k++) llr[c][k] = cw[c/2][(c%2)*Z+k] ? -8'sd9 : 8'sd9;
      end
      for (int e = 0; e < 150 * n; e++) begin
        int position = $urandom_range(N_BITS - 1);
        bit one = cw[position/512][position%512];
        llr[position/Z][position%Z] = one ? 8'sd2 : -8'sd2;
      end
      model.decode(llr, ok, iterations, corrected, decisions);
      $display("min-sum with %0d weak wrong bits: ok %0d after %0d iterations, %0d corrected",
               150 * n, ok, iterations, corrected);
      check(ok && decisions == cw && iterations >= 1, $sformatf("min-sum decode %0d", n));
    end
  endtask

  initial begin
    test_crc();
    test_code();
    test_bf();
    test_ms();
    test_die(3, 0.45);
    test_die(4, 0.45);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
