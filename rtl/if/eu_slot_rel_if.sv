// =============================================================================
// eu_slot_rel_if.sv : slot release without a read
// =============================================================================

interface eu_slot_rel_if;
  import eu_pkg::*;

  logic              valid;
  logic [SLOT_W-1:0] slot;

  modport src(output valid, slot);
  modport dst(input valid, slot);
endinterface
