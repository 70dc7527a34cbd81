// =============================================================================
// eu_crc16_data.sv : CRC-16 contribution of a data word
// =============================================================================

module eu_crc16_data #(
    parameter int DATA_W = 8
) (
    input  logic [DATA_W-1:0] data,
    output logic [      15:0] contrib
);

  typedef logic [15:0][DATA_W-1:0] mask_t;

  // Dependence of each register bit on the data bits, data[0] shifted first
  function automatic mask_t data_masks();
    mask_t              dep;
    logic  [DATA_W-1:0] feedback;
    dep = '0;
    for (int k = 0; k < DATA_W; k++) begin
      feedback    = dep[15];
      feedback[k] = ~feedback[k];
      for (int i = 15; i > 0; i--) begin
        dep[i] = dep[i-1] ^ (eu_pkg::CRC_POLY[i] ? feedback : '0);
      end
      dep[0] = eu_pkg::CRC_POLY[0] ? feedback : '0;
    end
    return dep;
  endfunction

  localparam mask_t MASKS = data_masks();

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      contrib[i] = ^(data & MASKS[i]);
    end
  end

endmodule
