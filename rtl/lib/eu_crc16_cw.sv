// =============================================================================
// eu_crc16_cw.sv : CRC-A and CRC-B over one codeword
// =============================================================================

module eu_crc16_cw
  import eu_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  valid,
    input  logic [BEAT_IDX_W-1:0] beat,
    input  logic [    BEAT_W-1:0] data,
    output logic                  final_valid,
    output logic [     CRC_W-1:0] crc_a,
    output logic [     CRC_W-1:0] crc_b
);

  localparam logic [BEAT_IDX_W-1:0] B_START = BEAT_IDX_W'(CRC_A_BEATS);
  localparam logic [BEAT_IDX_W-1:0] A_END = BEAT_IDX_W'(CRC_A_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] USER_END = BEAT_IDX_W'(USER_BEATS);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);

  logic [     CRC_W-1:0] beat_contrib;
  logic [     CRC_W-1:0] meta_a_contrib;
  logic [     CRC_W-1:0] meta_b_contrib;
  logic                  stage_valid;
  logic [BEAT_IDX_W-1:0] stage_beat;
  logic [     CRC_W-1:0] stage_beat_contrib;
  logic [     CRC_W-1:0] stage_meta_a;
  logic [     CRC_W-1:0] stage_meta_b;
  logic                  stage_start;
  logic [     CRC_W-1:0] step_base;
  logic [     CRC_W-1:0] step_advanced;
  logic [     CRC_W-1:0] running;
  logic [     CRC_W-1:0] half_a;
  logic [     CRC_W-1:0] final_a_advanced;
  logic [     CRC_W-1:0] final_b_advanced;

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
      stage_beat         <= beat;
      stage_beat_contrib <= beat_contrib;
      stage_meta_a       <= meta_a_contrib;
      stage_meta_b       <= meta_b_contrib;
    end
  end

  // ---------------------------------------------------------------------------
  // Running register over the user beats, restarted at CRC-B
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
  // Metadata halves close both CRCs
  // ---------------------------------------------------------------------------
  eu_crc16_adv #(
      .DATA_W(META_HALF_W)
  ) u_final_a_adv (
      .crc_in (half_a),
      .crc_out(final_a_advanced)
  );

  eu_crc16_adv #(
      .DATA_W(META_HALF_W)
  ) u_final_b_adv (
      .crc_in (running),
      .crc_out(final_b_advanced)
  );

  assign final_valid = stage_valid && (stage_beat == META_IDX);
  assign crc_a       = final_a_advanced ^ stage_meta_a;
  assign crc_b       = final_b_advanced ^ stage_meta_b;

endmodule
