// =============================================================================
// eu_ctx_if.sv : job context broadcast at descriptor issue
// =============================================================================

interface eu_ctx_if;
  import eu_pkg::*;

  logic             valid;
  logic             ended;
  logic [JOB_W-1:0] job;
  eu_ctx_t          info;

  modport src(output valid, ended, job, info);
  modport dst(input valid, ended, job, info);
endinterface
