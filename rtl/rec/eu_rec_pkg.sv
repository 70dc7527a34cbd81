// =============================================================================
// eu_rec_pkg.sv : record cache way geometry and types
// =============================================================================

package eu_rec_pkg;
  import eu_pkg::*;

  localparam int WAYS = 4;
  localparam int WAY_W = 2;
  localparam int PLRU_W = 3;
  localparam int ROW_W = DIE_W + BLOCK_W;
  localparam int REC_W = $bits(eu_record_t);

  typedef struct packed {
    logic             valid;
    logic             dirty;
    logic [ROW_W-1:0] row;
  } tag_t;

  localparam int TAG_BITS = $bits(tag_t);

  // Registered tag compare handed from P2 to P3
  typedef struct packed {
    tag_t [WAYS-1:0]       tags;
    eu_record_t [WAYS-1:0] recs;
    logic                  hit;
    logic [WAY_W-1:0]      hit_way;
    logic                  invalid_any;
    logic [WAY_W-1:0]      invalid_way;
    logic                  dirty_any;
    logic                  dirty_more;
    logic [WAY_W-1:0]      dirty_way;
  } look_t;

  typedef enum logic [1:0] {
    KIND_LOOKUP = 2'd0,
    KIND_WRITE  = 2'd1,
    KIND_FILL   = 2'd2,
    KIND_FLUSH  = 2'd3
  } kind_e;

endpackage
