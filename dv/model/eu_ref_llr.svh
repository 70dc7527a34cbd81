// =============================================================================
// eu_ref_llr.svh : soft codes and channel LLR tables
// =============================================================================

typedef int eu_llr_table_t[8];

class eu_ref_llr;

  localparam int CODES = 8;
  localparam int TABLES = 64;
  localparam int FIELDS = 16;

  // ---------------------------------------------------------------------------
  // Table selection and reset contents
  // ---------------------------------------------------------------------------
  static function int table_index(int ptype, int llr_field);
    return FIELDS * ptype + llr_field;
  endfunction

  static function void reset_table(output eu_llr_table_t table_out);
    table_out = '{12, -4, 4, -4, 4, -4, 4, -12};
  endfunction

  // Code c sits in bits 8 (c mod 4) + 4 to 8 (c mod 4) of the LO word (codes 0 to 3)
  // or the HI word (codes 4 to 7)
  static function void table_of_words(input bit [31:0] lo, input bit [31:0] hi,
                                      output eu_llr_table_t table_out);
    for (int c = 0; c < CODES; c++) begin
      bit [31:0] word = c < 4 ? lo : hi;
      bit [ 4:0] field = word[8*(c%4)+:5];
      table_out[c] = int'($signed(field));
    end
  endfunction

  static function void table_of_pkg(input logic [eu_pkg::LLR_CODES-1:0][eu_pkg::LLR_W-1:0] row,
                                    output eu_llr_table_t table_out);
    for (int c = 0; c < CODES; c++) table_out[c] = int'($signed(row[c]));
  endfunction

  // ---------------------------------------------------------------------------
  // Codes and LLRs
  // ---------------------------------------------------------------------------
  static function int code_of(bit plane2, bit plane1, bit plane0);
    return int'({plane2, plane1, plane0});
  endfunction

  // Entries are 5-bit two's complement, and -16 is used as -15
  static function byte entry(const ref eu_llr_table_t table_in, input int code);
    bit [4:0] field = table_in[code][4:0];
    int value = int'($signed(field));
    if (value == -16) value = -15;
    return byte'(value);
  endfunction

  static function void llrs_of(const ref eu_cw_t plane0, const ref eu_cw_t plane1,
                               const ref eu_cw_t plane2, const ref eu_llr_table_t table_in,
                               ref eu_llrs_t llr);
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z; k++) begin
        int lane = (c % 2) * Z + k;
        int code = code_of(plane2[c/2][lane], plane1[c/2][lane], plane0[c/2][lane]);
        llr[c][k] = entry(table_in, code);
      end
    end
  endfunction

endclass
