// =============================================================================
// eu_xor_lowest.sv : lowest set die of a member mask
// =============================================================================

module eu_xor_lowest
  import eu_pkg::*;
(
    input  logic [MAX_DIES-1:0] mask,
    output logic [MAX_DIES-1:0] onehot,
    output logic [   DIE_W-1:0] index
);

  localparam int LEVELS = $clog2(MAX_DIES);

  logic [LEVELS:0][MAX_DIES-1:0] below;

  // Prefix OR of the bits under each position, log depth
  assign below[0] = {mask[MAX_DIES-2:0], 1'b0};

  for (genvar l = 0; l < LEVELS; l++) begin : g_prefix
    assign below[l+1] = below[l] | (below[l] << (1 << l));
  end

  assign onehot = mask & ~below[LEVELS];

  // Index bit k is the OR of the positions whose bit k is set
  function automatic logic [MAX_DIES-1:0] positions(int k);
    logic [MAX_DIES-1:0] select;
    for (int i = 0; i < MAX_DIES; i++) begin
      select[i] = ((i >> k) & 1) != 0;
    end
    return select;
  endfunction

  for (genvar k = 0; k < DIE_W; k++) begin : g_index
    localparam logic [MAX_DIES-1:0] SELECT = positions(k);
    assign index[k] = |(onehot & SELECT);
  end

endmodule
