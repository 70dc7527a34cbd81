// =============================================================================
// eu_member_if.sv : stripe member requests and member results
// =============================================================================

interface eu_member_if;
  import eu_pkg::*;

  // Member requests from eu_xor
  logic                  req_valid;
  logic                  req_ready;
  logic [JOB_W-1:0]      req_parent;
  logic [ACC_W-1:0]      req_acc;
  logic [DIE_W-1:0]      req_die;
  logic [BLOCK_W-1:0]    req_block;
  logic [PAGE_W-1:0]     req_page;
  logic [CWI_W-1:0]      req_cw;
  logic [PTYPE_W-1:0]    req_ptype;
  logic [DEADLINE_W-1:0] req_deadline;

  // One result pulse a member job, when eu_seq frees its entry
  logic                  rpt_valid;
  // The member job number is for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_W-1:0]      rpt_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JOB_W-1:0]      rpt_parent;
  logic [ACC_W-1:0]      rpt_acc;
  member_result_e        rpt_result;
  logic [SLOT_W-1:0]     rpt_slot;

  modport seq(
      input req_valid, req_parent, req_acc, req_die, req_block, req_page, req_cw, req_ptype,
      req_deadline,
      output req_ready, rpt_valid, rpt_job, rpt_parent, rpt_acc, rpt_result, rpt_slot
  );
  modport rebuild(
      output req_valid, req_parent, req_acc, req_die, req_block, req_page, req_cw, req_ptype,
      req_deadline,
      input req_ready, rpt_valid, rpt_job, rpt_parent, rpt_acc, rpt_result, rpt_slot
  );
endinterface
