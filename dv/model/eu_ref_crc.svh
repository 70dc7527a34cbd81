// =============================================================================
// eu_ref_crc.svh : bit-serial CRC-16 of the codeword fields
// =============================================================================

class eu_ref_crc;

  // Koopman 0xd175 with the x^16 term dropped and the x^0 term added
  localparam bit [16:0] KOOPMAN = 17'h0d175;
  localparam bit [15:0] POLY = {KOOPMAN[14:0], 1'b1};
  localparam bit [15:0] INIT = 16'hffff;

  static function bit [15:0] step(bit [15:0] crc, bit data);
    bit feedback;
    feedback = crc[15] ^ data;
    return (crc << 1) ^ (feedback ? POLY : 16'h0000);
  endfunction

  static function bit [15:0] crc_bits(const ref bit message[$]);
    bit [15:0] crc = INIT;
    foreach (message[i]) crc = step(crc, message[i]);
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Codeword CRCs
  // ---------------------------------------------------------------------------
  static function bit [15:0] crc_span(const ref eu_cw_t cw, input int first_beat,
                                      input int meta_lsb);
    bit [15:0] crc = INIT;
    for (int b = first_beat; b < first_beat + CRC_SPAN_BEATS; b++) begin
      for (int lane = 0; lane < BEAT_W; lane++) crc = step(crc, cw[b][lane]);
    end
    for (int lane = meta_lsb; lane < meta_lsb + META_HALF_W; lane++) begin
      crc = step(crc, cw[META_BEAT][lane]);
    end
    return crc;
  endfunction

  static function bit [15:0] crc_a(const ref eu_cw_t cw);
    return crc_span(cw, 0, 0);
  endfunction

  static function bit [15:0] crc_b(const ref eu_cw_t cw);
    return crc_span(cw, CRC_SPAN_BEATS, META_HALF_W);
  endfunction

  static function bit [15:0] field_a(const ref eu_cw_t cw);
    return cw[META_BEAT][CRC_A_LSB+:16];
  endfunction

  static function bit [15:0] field_b(const ref eu_cw_t cw);
    return cw[META_BEAT][CRC_B_LSB+:16];
  endfunction

  // Both recomputed CRCs equal the fields of beat 64
  static function bit fields_ok(const ref eu_cw_t cw);
    return crc_a(cw) == field_a(cw) && crc_b(cw) == field_b(cw);
  endfunction

  static function bit [15:0] k_const();
    bit [15:0] crc = INIT;
    repeat (CRC_BITS) crc = step(crc, 1'b0);
    return crc;
  endfunction

endclass
