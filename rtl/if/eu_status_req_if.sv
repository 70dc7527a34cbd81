// =============================================================================
// eu_status_req_if.sv : status-only completion requests from eu_seq
// =============================================================================

interface eu_status_req_if;
  import eu_pkg::*;

  logic              valid;
  logic              ready;
  logic [JOB_W-1:0]  job;
  outcome_e          outcome;
  path_e             path;
  logic [ITER_W-1:0] iterations;

  modport src(output valid, job, outcome, path, iterations, input ready);
  modport dst(input valid, job, outcome, path, iterations, output ready);
endinterface
