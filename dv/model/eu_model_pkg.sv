// =============================================================================
// eu_model_pkg.sv : transaction-level reference model of the block
// =============================================================================

package eu_model_pkg;

  // ---------------------------------------------------------------------------
  // Codeword containers
  // ---------------------------------------------------------------------------
  typedef bit [511:0] eu_beat_t;
  typedef eu_beat_t eu_cw_t[73];
  typedef eu_beat_t eu_host_t[65];
  typedef bit [255:0] eu_col_t;
  typedef eu_col_t eu_cols_t[145];
  typedef bit [255:0] eu_syn_t[16];

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  localparam int Z = 256;
  localparam int ROWS = 16;
  localparam int COLS = 145;
  localparam int META_COL = 128;
  localparam int P0_COL = 129;
  localparam int CW_BEATS = 73;
  localparam int HOST_BEATS = 65;
  localparam int N_BITS = COLS * Z;
  localparam int CRC_BITS = 16496;

  `include "eu_ref_crc.svh"
  `include "eu_ref_code.svh"
  `include "eu_ref_bf.svh"
  `include "eu_ref_ms.svh"
  `include "eu_ref_llr.svh"
  `include "eu_ref_die.svh"

endpackage
