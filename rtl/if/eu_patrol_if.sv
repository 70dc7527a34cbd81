// =============================================================================
// eu_patrol_if.sv : patrol requests, patrol results and idle dies
// =============================================================================

interface eu_patrol_if;
  import eu_pkg::*;

  // Patrol requests from eu_patrol
  logic                          req_valid;
  logic                          req_ready;
  logic           [CURSOR_W-1:0] req_cursor;
  logic           [   DIE_W-1:0] req_die;
  logic           [ BLOCK_W-1:0] req_block;
  logic           [  PAGE_W-1:0] req_page;
  logic           [   CWI_W-1:0] req_cw;

  // Valid with the handshake only. A refused request is not admitted and its
  // cursor asks again later.
  logic                          req_refused;

  // One result pulse a patrol job, when eu_seq frees its entry
  logic                          rpt_valid;
  // The small build uses the low cursor bit only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CURSOR_W-1:0] rpt_cursor;
  /* verilator lint_on UNUSEDSIGNAL */
  patrol_result_e                rpt_result;

  // Dies with an empty queue and no descriptor outstanding, a hint for the
  // request select
  logic           [MAX_DIES-1:0] die_idle;

  modport seq(
      input req_valid, req_cursor, req_die, req_block, req_page, req_cw,
      output req_ready, req_refused, rpt_valid, rpt_cursor, rpt_result, die_idle
  );
  modport patrol(
      output req_valid, req_cursor, req_die, req_block, req_page, req_cw,
      input req_ready, req_refused, rpt_valid, rpt_cursor, rpt_result, die_idle
  );
endinterface
