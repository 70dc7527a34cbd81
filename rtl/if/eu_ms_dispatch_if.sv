// =============================================================================
// eu_ms_dispatch_if.sv : soft decode dispatch from eu_seq to eu_llr
// =============================================================================

interface eu_ms_dispatch_if;
  import eu_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [JOB_W-1:0]     job;
  logic [SLOT_W-1:0]    slot;
  logic [LLR_SEL_W-1:0] llr_sel;

  modport src(output valid, job, slot, llr_sel, input ready);
  modport dst(input valid, job, slot, llr_sel, output ready);
endinterface
