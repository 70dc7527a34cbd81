// =============================================================================
// eu_member_beat_if.sv : released member sections from eu_out to eu_xor
// =============================================================================

interface eu_member_beat_if;
  import eu_pkg::*;

  logic              valid;
  logic              ready;
  // The member job number is for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_W-1:0]  job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JOB_W-1:0]  parent;
  logic [ACC_W-1:0]  acc;
  logic [BEAT_W-1:0] data;
  logic              last;

  modport src(output valid, job, parent, acc, data, last, input ready);
  modport dst(input valid, job, parent, acc, data, last, output ready);
endinterface
