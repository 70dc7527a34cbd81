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

  localparam logic [BEAT_IDX_W-1:0] B_START = BEAT_IDX_W'(CRC_A_BEATS);
  localparam logic [BEAT_IDX_W-1:0] A_END = BEAT_IDX_W'(CRC_A_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] USER_END = BEAT_IDX_W'(USER_BEATS);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);

  logic [     CRC_W-1:0] beat_contrib;
  logic [     CRC_W-1:0] meta_a_contrib;
  logic [     CRC_W-1:0] meta_b_contrib;
  logic                  stage_valid;
  logic                  stage_last;
  logic [BEAT_IDX_W-1:0] stage_beat;
  logic [     CRC_W-1:0] stage_beat_contrib;
  logic [     CRC_W-1:0] stage_meta_a;
  logic [     CRC_W-1:0] stage_meta_b;
  logic [     CRC_W-1:0] stage_field_a;
  logic [     CRC_W-1:0] stage_field_b;
  logic [     CRC_W-1:0] running;
  logic [     CRC_W-1:0] half_a;
  logic [     CRC_W-1:0] step_base;
  logic [     CRC_W-1:0] step_advanced;
  logic [     CRC_W-1:0] final_a;
  logic [     CRC_W-1:0] final_b;
  logic                  stage_start;

  // ---------------------------------------------------------------------------
  // Data contributions, registered
  // ---------------------------------------------------------------------------
  eu_crc16_data #(
      .DATA_W(BEAT_W)
  ) u_beat_data (
      .data   (data),
      .contrib(beat_contrib)
  );

  eu_crc16_data #(
      .DATA_W(META_HALF_W)
  ) u_meta_a_data (
      .data   (data[META_A_LSB+:META_HALF_W]),
      .contrib(meta_a_contrib)
  );

  eu_crc16_data #(
      .DATA_W(META_HALF_W)
  ) u_meta_b_data (
      .data   (data[META_B_LSB+:META_HALF_W]),
      .contrib(meta_b_contrib)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      stage_last         <= last;
      stage_beat         <= beat;
      stage_beat_contrib <= beat_contrib;
      stage_meta_a       <= meta_a_contrib;
      stage_meta_b       <= meta_b_contrib;
      stage_field_a      <= data[CRC_A_LSB+:CRC_W];
      stage_field_b      <= data[CRC_B_LSB+:CRC_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Running register over beats 0 to 63, restarted at beat 32
  // ---------------------------------------------------------------------------
  assign stage_start = (stage_beat == '0) || (stage_beat == B_START);
  assign step_base   = stage_start ? CRC_INIT : running;

  eu_crc16_adv #(
      .DATA_W(BEAT_W)
  ) u_step_adv (
      .crc_in (step_base),
      .crc_out(step_advanced)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= CRC_INIT;
      half_a  <= CRC_INIT;
    end else if (stage_valid && stage_beat < USER_END) begin
      running <= step_advanced ^ stage_beat_contrib;
      if (stage_beat == A_END) begin
        half_a <= step_advanced ^ stage_beat_contrib;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Close both CRCs with the metadata and compare with the fields
  // ---------------------------------------------------------------------------
  eu_crc16_adv #(
      .DATA_W(META_HALF_W)
  ) u_final_a_adv (
      .crc_in (half_a),
      .crc_out(final_a)
  );

  eu_crc16_adv #(
      .DATA_W(META_HALF_W)
  ) u_final_b_adv (
      .crc_in (running),
      .crc_out(final_b)
  );

  // A result that ends on another beat than 64 fails the guard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_pass  <= 1'b0;
    end else begin
      check_valid <= stage_valid && stage_last;
      check_pass  <= (stage_beat == META_IDX) &&
          ((final_a ^ stage_meta_a) == stage_field_a) &&
          ((final_b ^ stage_meta_b) == stage_field_b);
    end
  end

endmodule
