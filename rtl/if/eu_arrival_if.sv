// =============================================================================
// eu_arrival_if.sv : read results that carry no verdict
// =============================================================================

interface eu_arrival_if;
  import eu_pkg::*;

  logic             valid;
  logic [JOB_W-1:0] job;
  arrival_e         kind;

  modport src(output valid, job, kind);
  modport dst(input valid, job, kind);
endinterface
