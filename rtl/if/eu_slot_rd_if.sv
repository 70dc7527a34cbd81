// =============================================================================
// eu_slot_rd_if.sv : beat read port of the slot store
// =============================================================================

interface eu_slot_rd_if;
  import eu_pkg::*;

  logic                  req;
  logic [SLOT_W-1:0]     slot;
  plane_e                plane;
  logic [BEAT_IDX_W-1:0] beat;
  logic                  last;
  logic                  rel;
  logic                  gnt;
  logic                  rvalid;
  logic [BEAT_W-1:0]     rdata;

  modport reader(output req, slot, plane, beat, last, rel, input gnt, rvalid, rdata);
  modport store(input req, slot, plane, beat, last, rel, output gnt, rvalid, rdata);
endinterface
