// =============================================================================
// eu_beat_if.sv : hard-plane beats from eu_ingress to eu_precheck
// =============================================================================

interface eu_beat_if;
  import eu_pkg::*;

  logic                  valid;
  logic [JOB_W-1:0]      job;
  logic [SLOT_W-1:0]     slot;
  logic [BEAT_IDX_W-1:0] beat;
  logic [BEAT_W-1:0]     data;
  logic                  last;
  logic                  err;

  modport src(output valid, job, slot, beat, data, last, err);
  modport dst(input valid, job, slot, beat, data, last, err);
endinterface
