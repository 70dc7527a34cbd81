// =============================================================================
// eu_syn_contrib.sv : syndrome contribution of one codeword beat
// =============================================================================

module eu_syn_contrib #(
    parameter int LAT = 2
) (
    input  logic                                         clk,
    input  logic                                         valid_in,
    input  logic [eu_pkg::BEAT_IDX_W-1:0]                beat,
    input  logic [    eu_pkg::BEAT_W-1:0]                data,
    output logic                                         valid_out,
    output logic [ eu_pkg::BASE_ROWS-1:0][eu_pkg::Z-1:0] delta
);

  localparam int SLOTS = eu_code_pkg::BEAT_SLOTS;
  localparam int ROWS = eu_pkg::BASE_ROWS;
  localparam int Z = eu_pkg::Z;

  if (LAT < 1) begin : g_bad_param
    $error("eu_syn_contrib: LAT must be 1 or more");
  end

  logic [SLOTS-1:0][   Z-1:0] rotated;
  logic [SLOTS-1:0][ROWS-1:0] row_sel;
  logic [ ROWS-1:0][   Z-1:0] folded;
  logic [  LAT-1:0]           valid_pipe;

  eu_syn_rotate #(
      .PIPE(LAT - 1)
  ) u_rotate (
      .clk    (clk),
      .beat   (beat),
      .data   (data),
      .rotated(rotated),
      .row_sel(row_sel)
  );

  eu_syn_fold u_fold (
      .rotated(rotated),
      .row_sel(row_sel),
      .delta  (folded)
  );

  always_ff @(posedge clk) begin
    delta <= folded;
  end

  // The valid pipeline has no reset port, so the users hold valid_in low for
  // at least LAT cycles of their reset to flush it.
  always_ff @(posedge clk) begin
    valid_pipe <= LAT'({valid_pipe, valid_in});
  end

  assign valid_out = valid_pipe[LAT-1];

endmodule
