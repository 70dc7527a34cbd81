// =============================================================================
// eu_crc16_step.sv : CRC-16 register after one data word
// =============================================================================

module eu_crc16_step #(
    parameter int DATA_W = 8
) (
    input  logic [      15:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      15:0] crc_out
);

  logic [15:0] advanced;
  logic [15:0] contrib;

  eu_crc16_adv #(
      .DATA_W(DATA_W)
  ) u_adv (
      .crc_in (crc_in),
      .crc_out(advanced)
  );

  eu_crc16_data #(
      .DATA_W(DATA_W)
  ) u_data (
      .data   (data),
      .contrib(contrib)
  );

  assign crc_out = advanced ^ contrib;

endmodule
