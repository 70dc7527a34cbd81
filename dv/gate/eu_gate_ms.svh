// =============================================================================
// eu_gate_ms.svh : min-sum engine sizes of the gate benches
// =============================================================================

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Copied from eu_ms_pkg and the code table, because Icarus cannot compile
  // their array parameters. The netlist ports take these widths, and a
  // mismatch shows as a port width warning of the compile.
  localparam int SCHED_LEN = 549;
  localparam int MAX_DEG = 35;
  localparam int OTHER_ROWS = 3;
  localparam int MSG_BANKS = 3;
  localparam int WRITE_TAGS = 3;
  localparam int POS_W = 6;
  localparam int COL_W = 8;
  localparam int ITER_CNT_W = 5;
  localparam int LAYER_W = $clog2(BASE_ROWS);
  localparam int SIDX_W = $clog2(SCHED_LEN);
  localparam int MSG_DEPTH = MSG_BANKS * MAX_DEG;
  localparam int MSG_ADDR_W = $clog2(MSG_DEPTH);
  localparam int STATE_LANE_W = 2 * POS_W + 3 * MSG_MAG_W;
  localparam int HOLD_W = 1 + STATE_LANE_W;
  localparam int STATE_GROUPS = (Z * STATE_LANE_W + 32 * 46 - 1) / (32 * 46);
  localparam int LANE_GROUPS = (Z + 15) / 16;

  // Write tag: valid, row and column
  localparam int TAG_W = 1 + LAYER_W + COL_W;

  // ---------------------------------------------------------------------------
  // Data patterns
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(input logic [31:0] seed);
    logic [31:0] word;
    word = seed * 32'd2654435761;
    return word ^ (word >> 13);
  endfunction
