// =============================================================================
// eu_llr_if.sv : channel LLR beats from eu_llr to one eu_ms
// =============================================================================

interface eu_llr_if;
  import eu_pkg::*;

  logic                              valid;
  logic                              ready;
  logic [JOB_W-1:0]                  job;
  logic [BEAT_IDX_W-1:0]             beat;
  logic                              last;
  logic [BEAT_W-1:0][LLR_W-1:0]      llr;
  logic                              idle;

  modport src(output valid, job, beat, last, llr, input ready, idle);
  modport dst(input valid, job, beat, last, llr, output ready, idle);
endinterface
