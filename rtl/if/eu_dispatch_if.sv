// =============================================================================
// eu_dispatch_if.sv : decoder dispatch from the eu_seq FIFOs
// =============================================================================

interface eu_dispatch_if;
  import eu_pkg::*;

  logic              valid;
  logic              ready;
  logic [JOB_W-1:0]  job;
  logic [SLOT_W-1:0] slot;
  logic              keep;

  modport src(output valid, job, slot, keep, input ready);
  modport dst(input valid, job, slot, keep, output ready);
endinterface
