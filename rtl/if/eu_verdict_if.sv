// =============================================================================
// eu_verdict_if.sv : precheck verdict for each hard plane
// =============================================================================

interface eu_verdict_if;
  import eu_pkg::*;

  logic                valid;
  logic [JOB_W-1:0]    job;
  logic [SLOT_W-1:0]   slot;
  verdict_e            verdict;
  logic [WEIGHT_W-1:0] weight;

  modport src(output valid, job, slot, verdict, weight);
  modport dst(input valid, job, slot, verdict, weight);
endinterface
