// =============================================================================
// eu_rebuild_if.sv : rebuild requests and rebuild progress
// =============================================================================

interface eu_rebuild_if;
  import eu_pkg::*;

  // Rebuild requests from eu_seq
  logic                  req_valid;
  logic                  req_ready;
  logic [JOB_W-1:0]      req_job;
  logic [DIE_W-1:0]      req_die;
  logic [BLOCK_W-1:0]    req_block;
  logic [PAGE_W-1:0]     req_page;
  logic [CWI_W-1:0]      req_cw;
  logic [PTYPE_W-1:0]    req_ptype;
  logic [GROUP_W-1:0]    req_group;
  logic [DEADLINE_W-1:0] req_deadline;

  // Rebuild progress from eu_xor
  logic                  evt_valid;
  logic                  evt_ready;
  logic [JOB_W-1:0]      evt_job;
  rebuild_evt_e          evt_kind;

  // Jobs marked ended, indexed by job number
  logic [MAX_JOBS-1:0]   ended;

  modport seq(
      output req_valid, req_job, req_die, req_block, req_page, req_cw, req_ptype, req_group,
      req_deadline, evt_ready, ended,
      input req_ready, evt_valid, evt_job, evt_kind
  );
  modport rebuild(
      input req_valid, req_job, req_die, req_block, req_page, req_cw, req_ptype, req_group,
      req_deadline, evt_ready, ended,
      output req_ready, evt_valid, evt_job, evt_kind
  );
endinterface
