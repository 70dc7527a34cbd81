// =============================================================================
// eu_model_pkg.sv : transaction-level reference model of the block
// =============================================================================

package eu_model_pkg;

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  localparam int Z = eu_pkg::Z;
  localparam int BEAT_W = 2 * Z;
  localparam int ROWS = 16;
  localparam int COLS = 145;
  localparam int META_COL = 128;
  localparam int P0_COL = 129;
  localparam int CW_BEATS = 73;
  localparam int HOST_BEATS = 65;
  localparam int META_BEAT = 64;
  localparam int N_BITS = COLS * Z;

  // Column 128: metadata halves, then CRC-A and CRC-B in its top 32 bits
  localparam int META_W = Z - 32;
  localparam int META_HALF_W = META_W / 2;
  localparam int CRC_A_LSB = META_W;
  localparam int CRC_B_LSB = META_W + 16;
  localparam int CRC_SPAN_BEATS = 32;
  localparam int CRC_BITS = CRC_SPAN_BEATS * BEAT_W + META_HALF_W;

  // ---------------------------------------------------------------------------
  // Codeword containers
  // ---------------------------------------------------------------------------
  typedef bit [BEAT_W-1:0] eu_beat_t;
  typedef eu_beat_t eu_cw_t[CW_BEATS];
  typedef eu_beat_t eu_host_t[HOST_BEATS];
  typedef bit [Z-1:0] eu_col_t;
  typedef eu_col_t eu_cols_t[COLS];
  typedef bit [Z-1:0] eu_syn_t[ROWS];

  // Copy and compare codewords and host data a beat at a time, because Verilator
  // expands a whole-array assignment into a statement for every beat, often for
  // every word, and a whole-array compare into one expression over every word,
  // which takes g++ minutes to compile.
  function automatic void copy_codeword(ref eu_cw_t to, const ref eu_cw_t from);
    foreach (to[b]) to[b] = from[b];
  endfunction

  function automatic bit same_codeword(const ref eu_cw_t a, const ref eu_cw_t b);
    foreach (a[beat]) if (a[beat] != b[beat]) return 0;
    return 1;
  endfunction

  function automatic bit same_host(const ref eu_host_t a, const ref eu_host_t b);
    foreach (a[beat]) if (a[beat] != b[beat]) return 0;
    return 1;
  endfunction

  `include "eu_ref_crc.svh"
  `include "eu_ref_code.svh"
  `include "eu_ref_bf.svh"
  `include "eu_ref_ms.svh"
  `include "eu_ref_llr.svh"
  `include "eu_ref_die.svh"

endpackage
