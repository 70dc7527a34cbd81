// =============================================================================
// eu_gate_clr_if.sv : completion gate clear when a job entry is freed
// =============================================================================

interface eu_gate_clr_if;
  import eu_pkg::*;

  logic             valid;
  logic [JOB_W-1:0] job;

  modport src(output valid, job);
  modport dst(input valid, job);
endinterface
