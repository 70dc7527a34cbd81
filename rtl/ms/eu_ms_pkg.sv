// =============================================================================
// eu_ms_pkg.sv : min-sum decoder widths and lane types
// =============================================================================

package eu_ms_pkg;
  import eu_pkg::*;

  // ---------------------------------------------------------------------------
  // Schedule geometry
  // ---------------------------------------------------------------------------
  localparam int SCHED_LEN = eu_code_pkg::SCHED_LEN;
  localparam int MAX_DEG = eu_code_pkg::MAX_ROW_DEG;
  localparam int OTHER_ROWS = eu_code_pkg::MS_OTHER_ROWS;
  localparam int SIDX_W = $clog2(SCHED_LEN);
  localparam int POS_W = 6;
  localparam int COL_W = 8;
  localparam int LAYER_W = $clog2(BASE_ROWS);
  localparam int ITER_CNT_W = 5;
  localparam int POST_ADDR_W = $clog2(CW_BEATS);

  // Message buffer: one bank of MAX_DEG entries for each layer in flight
  localparam int MSG_BANKS = 3;
  localparam int MSG_DEPTH = MSG_BANKS * MAX_DEG;
  localparam int MSG_ADDR_W = $clog2(MSG_DEPTH);
  localparam int BANK_W = 2;

  // Scoreboard: pending posterior writes of a column, one a layer in flight
  localparam int CNT_W = $clog2(MSG_BANKS + 1);

  // Write engine stages that a read can still take its posterior from
  localparam int WRITE_TAGS = 3;

  // ---------------------------------------------------------------------------
  // Lane vectors
  // ---------------------------------------------------------------------------
  typedef logic signed [POST_W-1:0] post_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic [Z-1:0][POST_W-1:0] post_vec_t;
  typedef logic [Z-1:0][MSG_W-1:0] msg_vec_t;

  // ---------------------------------------------------------------------------
  // Log-sum check node
  // ---------------------------------------------------------------------------
  // Term of a magnitude a is round(2 ** ((LOG_BIAS - a) / 2)), and a sum maps
  // back in half steps of its base-2 logarithm
  localparam int MAGS = 1 << MSG_MAG_W;
  localparam int TERM_W = 20;
  localparam int SUM_W = 25;
  localparam int LOG_BIAS = 39;
  localparam int FRAC_W = 4;
  localparam logic [MAGS-1:0][TERM_W-1:0] LOG_TERM = {
    20'd16,
    20'd23,
    20'd32,
    20'd45,
    20'd64,
    20'd91,
    20'd128,
    20'd181,
    20'd256,
    20'd362,
    20'd512,
    20'd724,
    20'd1024,
    20'd1448,
    20'd2048,
    20'd2896,
    20'd4096,
    20'd5793,
    20'd8192,
    20'd11585,
    20'd16384,
    20'd23170,
    20'd32768,
    20'd46341,
    20'd65536,
    20'd92682,
    20'd131072,
    20'd185364,
    20'd262144,
    20'd370728,
    20'd524288,
    20'd741455
  };

  // Stored check state of one check: the magnitude to every other edge, to
  // the edge of the least term key and to that of the second, offset applied
  typedef struct packed {
    logic [POS_W-1:0]     second;
    logic [POS_W-1:0]     first;
    logic [MSG_MAG_W-1:0] mag2;
    logic [MSG_MAG_W-1:0] mag1;
    logic [MSG_MAG_W-1:0] mag0;
  } check_state_t;

  typedef check_state_t [Z-1:0] state_vec_t;

  // Check state RAM in lane groups, each with its own registered enable and
  // address, so that no port net reaches more than 32 macros of 46 bits
  localparam int CHECK_STATE_W = $bits(check_state_t);
  localparam int STATE_GROUP_BITS = 32 * 46;
  localparam int STATE_GROUPS = (Z * CHECK_STATE_W + STATE_GROUP_BITS - 1) / STATE_GROUP_BITS;
  localparam int GROUP_LANES = (Z + STATE_GROUPS - 1) / STATE_GROUPS;

  // Read pipeline fields that reach every lane are registered once for each
  // lane group, so that no such net crosses more than BROADCAST_LANES lanes
  localparam int BROADCAST_LANES = 16;
  localparam int LANE_GROUPS = (Z + BROADCAST_LANES - 1) / BROADCAST_LANES;

  // Stage 1 fields of the old check message
  typedef struct packed {
    logic             zero_msg;
    logic [POS_W-1:0] pos;
  } lane_read_t;

  // Stage 4 fields of the term sum
  typedef struct packed {
    logic             valid;
    logic             first;
    logic [COL_W-1:0] col;
    logic [POS_W-1:0] pos;
  } lane_term_t;

  // Source of the posterior of a read
  typedef enum logic [1:0] {
    SRC_RAM,
    SRC_WRITE,
    SRC_LANDED
  } post_src_e;

  // Posterior write in flight in the write engine
  typedef struct packed {
    logic               valid;
    logic [LAYER_W-1:0] row;
    logic [COL_W-1:0]   col;
  } write_tag_t;

  // Check state handed to the write engine
  typedef struct packed {
    logic                 parity;
    logic [POS_W-1:0]     second;
    logic [POS_W-1:0]     first;
    logic [MSG_MAG_W-1:0] mag2;
    logic [MSG_MAG_W-1:0] mag1;
    logic [MSG_MAG_W-1:0] mag0;
  } check_hold_t;

  typedef check_hold_t [Z-1:0] hold_vec_t;

  // Message buffer word: 8-bit extrinsic value and the hard decision it was
  // read with
  typedef struct packed {
    logic [Z-1:0]             hard;
    logic [Z-1:0][POST_W-1:0] ext;
  } msg_word_t;

  localparam int STATE_W = $bits(state_vec_t);
  localparam int MSG_WORD_W = $bits(msg_word_t);
  localparam int POST_VEC_W = $bits(post_vec_t);

endpackage
