// =============================================================================
// eu_out_crc.sv : CRC guard over a decoded result
// =============================================================================

module eu_out_crc
  import eu_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  valid,
    input  logic                  last,
    input  logic [BEAT_IDX_W-1:0] beat,
    input  logic [    BEAT_W-1:0] data,
    output logic                  check_valid,
    output logic                  check_pass
);

  logic             stage_last;
  logic [CRC_W-1:0] stage_field_a;
  logic [CRC_W-1:0] stage_field_b;
  logic             final_valid;
  logic [CRC_W-1:0] crc_a;
  logic [CRC_W-1:0] crc_b;

  // ---------------------------------------------------------------------------
  // Codeword CRCs and the received fields, one cycle after each beat
  // ---------------------------------------------------------------------------
  eu_crc16_cw u_cw (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid),
      .beat       (beat),
      .data       (data),
      .final_valid(final_valid),
      .crc_a      (crc_a),
      .crc_b      (crc_b)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_last <= 1'b0;
    end else begin
      stage_last <= valid && last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      stage_field_a <= data[CRC_A_LSB+:CRC_W];
      stage_field_b <= data[CRC_B_LSB+:CRC_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Compare stage
  // ---------------------------------------------------------------------------
  // A result whose last beat is not the metadata beat fails the guard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_pass  <= 1'b0;
    end else begin
      check_valid <= stage_last;
      check_pass  <= final_valid && (crc_a == stage_field_a) && (crc_b == stage_field_b);
    end
  end

endmodule
