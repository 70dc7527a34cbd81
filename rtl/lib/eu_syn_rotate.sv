// =============================================================================
// eu_syn_rotate.sv : per-edge circulant rotation of one codeword beat
// =============================================================================

module eu_syn_rotate #(
    parameter int PIPE = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // clk is left unused by the combinational form (PIPE = 0)
    input  logic                                                      clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [     eu_pkg::BEAT_IDX_W-1:0]                        beat,
    input  logic [         eu_pkg::BEAT_W-1:0]                        data,
    output logic [eu_code_pkg::BEAT_SLOTS-1:0][        eu_pkg::Z-1:0] rotated,
    output logic [eu_code_pkg::BEAT_SLOTS-1:0][eu_pkg::BASE_ROWS-1:0] row_sel
);

  localparam int SLOTS = eu_code_pkg::BEAT_SLOTS;
  localparam int HALF_SLOTS = SLOTS / 2;
  localparam int Z = eu_pkg::Z;
  localparam int ROWS = eu_pkg::BASE_ROWS;
  localparam int SHIFT_W = $clog2(Z);

  logic                          beat_ok;
  logic [SLOTS-1:0][SHIFT_W-1:0] shift;
  logic [SLOTS-1:0][   ROWS-1:0] sel_now;

  assign beat_ok = int'(beat) < eu_pkg::CW_BEATS;

  // ---------------------------------------------------------------------------
  // Edge table lookup
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      shift[e]   = '0;
      sel_now[e] = '0;
      if (beat_ok) begin
        shift[e] = eu_edge_pkg::EDGE_SHIFT[beat][e];
        if (eu_edge_pkg::EDGE_VALID[beat][e]) begin
          sel_now[e][eu_edge_pkg::EDGE_ROW[beat][e]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotators, slots 0 to 3 take the low column and 4 to 7 the high one
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    eu_rotator #(
        .WIDTH(Z),
        .PIPE (PIPE)
    ) u_rot (
        .clk  (clk),
        .in   (data[(e/HALF_SLOTS)*Z+:Z]),
        .shift(shift[e]),
        .out  (rotated[e])
    );
  end

  // Row selects travel with the rotators
  if (PIPE == 0) begin : g_sel_wire
    assign row_sel = sel_now;
  end else begin : g_sel_pipe
    logic [PIPE-1:0][SLOTS-1:0][ROWS-1:0] sel_q;

    always_ff @(posedge clk) begin
      sel_q[0] <= sel_now;
      for (int p = 1; p < PIPE; p++) begin
        sel_q[p] <= sel_q[p-1];
      end
    end

    assign row_sel = sel_q[PIPE-1];
  end

endmodule
