// =============================================================================
// eu_crc16_adv.sv : CRC-16 register advanced over zero bits
// =============================================================================

module eu_crc16_adv #(
    parameter int DATA_W = 8
) (
    input  logic [15:0] crc_in,
    output logic [15:0] crc_out
);

  typedef logic [15:0][15:0] mask_t;

  // Dependence of each register bit on the starting register
  function automatic mask_t adv_masks();
    mask_t        dep;
    logic  [15:0] feedback;
    for (int i = 0; i < 16; i++) begin
      dep[i]    = '0;
      dep[i][i] = 1'b1;
    end
    for (int k = 0; k < DATA_W; k++) begin
      feedback = dep[15];
      for (int i = 15; i > 0; i--) begin
        dep[i] = dep[i-1] ^ (eu_pkg::CRC_POLY[i] ? feedback : '0);
      end
      dep[0] = eu_pkg::CRC_POLY[0] ? feedback : '0;
    end
    return dep;
  endfunction

  localparam mask_t MASKS = adv_masks();

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      crc_out[i] = ^(crc_in & MASKS[i]);
    end
  end

endmodule
