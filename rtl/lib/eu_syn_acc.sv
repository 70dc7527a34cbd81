// =============================================================================
// eu_syn_acc.sv : codeword syndrome accumulator
// =============================================================================

module eu_syn_acc #(
    parameter int LAT = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         valid,
    input  logic                                         first,
    input  logic                                         last,
    input  logic [eu_pkg::BEAT_IDX_W-1:0]                beat,
    input  logic [    eu_pkg::BEAT_W-1:0]                data,
    output logic [ eu_pkg::BASE_ROWS-1:0][eu_pkg::Z-1:0] syndrome,
    output logic                                         done
);

  localparam int SLOTS = eu_code_pkg::BEAT_SLOTS;
  localparam int ROWS = eu_pkg::BASE_ROWS;
  localparam int Z = eu_pkg::Z;

  if (LAT < 1) begin : g_bad_param
    $error("eu_syn_acc: LAT must be 1 or more");
  end

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } ctrl_t;

  logic  [SLOTS-1:0][   Z-1:0] rotated;
  logic  [SLOTS-1:0][ROWS-1:0] row_sel;
  logic  [ ROWS-1:0][   Z-1:0] delta;
  ctrl_t [  LAT-1:0]           ctrl_pipe;
  ctrl_t                       ctrl;

  // ---------------------------------------------------------------------------
  // Rotation stages (LAT - 1 cycles)
  // ---------------------------------------------------------------------------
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
      .delta  (delta)
  );

  assign ctrl_pipe[0] = '{valid: valid, first: first, last: last};

  for (genvar p = 1; p < LAT; p++) begin : g_ctrl
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctrl_pipe[p] <= '0;
      end else begin
        ctrl_pipe[p] <= ctrl_pipe[p-1];
      end
    end
  end

  assign ctrl = ctrl_pipe[LAT-1];

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  // The fold feeds the register directly, so done and the syndrome that
  // includes the beat flagged last both appear exactly LAT cycles after it.
  always_ff @(posedge clk) begin
    if (ctrl.valid) begin
      syndrome <= ctrl.first ? delta : (syndrome ^ delta);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= ctrl.valid && ctrl.last;
    end
  end

endmodule
