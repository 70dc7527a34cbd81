// =============================================================================
// eu_verdict_if.sv : precheck verdict for each hard plane
// =============================================================================

interface eu_verdict_if;
  import eu_pkg::*;

  logic                valid;
  logic [JOB_W-1:0]    job;
  logic [SLOT_W-1:0]   slot;
  verdict_e            verdict;
  logic                crc_ok;
  logic [WEIGHT_W-1:0] weight;
  logic [ZCOUNT_W-1:0] zeros;

  modport src(output valid, job, slot, verdict, crc_ok, weight, zeros);
  modport dst(input valid, job, slot, verdict, crc_ok, weight, zeros);
endinterface
