// =============================================================================
// tb_accuracy.sv : min-sum reference model over a case file
// =============================================================================

module tb_accuracy;
  import eu_model_pkg::*;

  localparam int CODES = 8;
  localparam int HEX_CHARS = N_BITS / 4;
  localparam int LLR_MIN = -15;

  // ---------------------------------------------------------------------------
  // Case file fields
  // ---------------------------------------------------------------------------
  int       llr_table [CODES];
  int       offset;
  int       max_iter;

  function automatic int hex_value(byte ch);
    int value = int'(ch);
    if (ch >= "0" && ch <= "9") return value - int'("0");
    if (ch >= "a" && ch <= "f") return value - int'("a") + 10;
    if (ch >= "A" && ch <= "F") return value - int'("A") + 10;
    return -1;
  endfunction

  function automatic bit parse_header(string line);
    int fields;
    fields = $sscanf(line, "table %d %d %d %d %d %d %d %d offset %d max_iter %d", llr_table[0],
                     llr_table[1], llr_table[2], llr_table[3], llr_table[4], llr_table[5],
                     llr_table[6], llr_table[7], offset, max_iter);
    if (fields != 10) return 1'b0;
    foreach (llr_table[i]) begin
      if (llr_table[i] < -16 || llr_table[i] > 15) return 1'b0;
    end
    return 1'b1;
  endfunction

  // An entry of -16 is used as -15, as eu_llr does
  function automatic void map_codes(string codes, ref eu_llrs_t llr, output bit good);
    good = 1'b1;
    for (int i = 0; i < N_BITS; i++) begin
      int code = int'(codes[i]) - int'("0");
      byte value;
      if (code < 0 || code >= CODES) begin
        good = 1'b0;
        return;
      end
      value = 8'(llr_table[code] < LLR_MIN ? LLR_MIN : llr_table[code]);
      llr[i/Z][i%Z] = value;
    end
  endfunction

  function automatic void parse_sent(string sent, ref eu_cw_t cw, output bit good);
    eu_cols_t cols;
    good = 1'b1;
    for (int j = 0; j < HEX_CHARS; j++) begin
      int nibble = hex_value(sent[j]);
      if (nibble < 0) begin
        good = 1'b0;
        return;
      end
      for (int b = 0; b < 4; b++) cols[(4*j+b)/Z][(4*j+b)%Z] = nibble[b];
    end
    eu_ref_code::from_cols(cols, cw);
  endfunction

  function automatic void write_decisions(int fd, const ref eu_cw_t cw);
    eu_cols_t cols;
    eu_ref_code::to_cols(cw, cols);
    for (int j = 0; j < HEX_CHARS; j++) begin
      bit [3:0] nibble;
      for (int b = 0; b < 4; b++) nibble[b] = cols[(4*j+b)/Z][(4*j+b)%Z];
      $fwrite(fd, "%1h", nibble);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decode every codeword of the file
  // ---------------------------------------------------------------------------
  initial begin
    string    cases_path;
    string    results_path;
    string    line;
    string    codes;
    string    sent;
    int       in_fd;
    int       out_fd;
    int       number;
    int       decoded;
    int       frame_errors;
    eu_ref_ms model;

    model        = new();
    decoded      = 0;
    frame_errors = 0;
    if (!$value$plusargs("CASES=%s", cases_path)) $fatal(1, "no +CASES=<file> given");
    if (!$value$plusargs("RESULTS=%s", results_path)) results_path = {cases_path, ".results"};
    in_fd = $fopen(cases_path, "r");
    if (in_fd == 0) $fatal(1, "cannot open %s", cases_path);
    out_fd = $fopen(results_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", results_path);

    if ($fgets(line, in_fd) == 0 || !parse_header(line)) begin
      $fatal(1, "%s: first line is not a table line", cases_path);
    end
    model.offset   = offset;
    model.max_iter = max_iter;
    $display("table %p offset %0d max_iter %0d", llr_table, offset, max_iter);

    while ($fscanf(in_fd, " cw %d %s %s", number, codes, sent) == 3) begin
      eu_llrs_t llr;
      eu_cw_t   sent_cw;
      eu_cw_t   decisions;
      bit       good_codes;
      bit       good_sent;
      bit       ok;
      bit       match;
      int       iterations;
      int       corrected;

      if (codes.len() != N_BITS || sent.len() != HEX_CHARS) begin
        $fatal(1, "codeword %0d: %0d codes and %0d hex characters", number, codes.len(), sent.len());
      end
      map_codes(codes, llr, good_codes);
      parse_sent(sent, sent_cw, good_sent);
      if (!good_codes || !good_sent) $fatal(1, "codeword %0d: bad character", number);

      model.decode(llr, ok, iterations, corrected, decisions);
      match = 1'b1;
      for (int b = 0; b < CW_BEATS; b++) match &= decisions[b] == sent_cw[b];

      $fwrite(out_fd, "cw %0d %0d %0d %0d %0d ", number, ok, iterations, corrected, match);
      write_decisions(out_fd, decisions);
      $fwrite(out_fd, "\n");
      $fflush(out_fd);
      decoded++;
      frame_errors += int'(!(ok && match));
    end
    if (!$feof(in_fd)) $fatal(1, "%s: malformed line after %0d codewords", cases_path, decoded);
    $fclose(in_fd);
    $fclose(out_fd);
    $display("%0d codewords decoded, %0d frame errors", decoded, frame_errors);
    $finish;
  end

endmodule
