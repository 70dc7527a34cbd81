// =============================================================================
// eu_ms_lane_rot.sv : rotator for multi-bit lanes
// =============================================================================

module eu_ms_lane_rot #(
    parameter int LANES  = eu_pkg::Z,
    parameter int LANE_W = 8,
    parameter int PIPE   = 2
) (
    input  logic                                 clk,
    input  logic [        LANES-1:0][LANE_W-1:0] in,
    input  logic [$clog2(LANES)-1:0]             shift,
    output logic [        LANES-1:0][LANE_W-1:0] out
);

  // out[j] = in[(j + shift) mod LANES], one rotator a bit plane
  for (genvar b = 0; b < LANE_W; b++) begin : g_plane
    logic [LANES-1:0] plane_in;
    logic [LANES-1:0] plane_out;

    always_comb begin
      for (int j = 0; j < LANES; j++) begin
        plane_in[j] = in[j][b];
      end
    end

    eu_rotator #(
        .WIDTH(LANES),
        .PIPE (PIPE)
    ) u_rotator (
        .clk  (clk),
        .in   (plane_in),
        .shift(shift),
        .out  (plane_out)
    );

    for (genvar j = 0; j < LANES; j++) begin : g_lane
      assign out[j][b] = plane_out[j];
    end
  end

endmodule
