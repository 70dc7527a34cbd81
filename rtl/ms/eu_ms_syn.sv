// =============================================================================
// eu_ms_syn.sv : running syndrome of the min-sum hard decisions
// =============================================================================

module eu_ms_syn
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               load_valid,
    input  logic                               load_first,
    input  logic [BEAT_IDX_W-1:0]              load_beat,
    input  logic [    BEAT_W-1:0]              load_hard,
    input  logic                               upd_valid,
    input  logic [   LAYER_W-1:0]              upd_row,
    input  logic [OTHER_ROWS-1:0]              upd_other_valid,
    input  logic [OTHER_ROWS-1:0][LAYER_W-1:0] upd_other_row,
    input  logic [OTHER_ROWS-1:0][SHIFT_W-1:0] upd_other_shift,
    input  logic [         Z-1:0]              upd_delta,
    input  logic                               upd_check,
    output logic                               check_valid,
    output logic                               check_zero
);

  localparam int LOAD_LAT = 2;
  localparam int ZERO_PIPE = 3;
  localparam int SYN_W = BASE_ROWS * Z;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                               contrib_valid;
  logic [ BASE_ROWS-1:0][      Z-1:0] contrib;
  logic [  LOAD_LAT-1:0]              first_pipe;

  logic                               own_valid;
  logic                               own_check;
  logic [   LAYER_W-1:0]              own_row;
  logic [         Z-1:0]              own_delta;
  logic [OTHER_ROWS-1:0]              other_valid;
  logic [OTHER_ROWS-1:0][LAYER_W-1:0] other_row;
  logic [OTHER_ROWS-1:0][      Z-1:0] other_delta;

  logic [ BASE_ROWS-1:0][      Z-1:0] syndrome;
  logic [   ZERO_PIPE:0]              check_pipe;
  logic                               any_one;

  // ---------------------------------------------------------------------------
  // Channel decisions of the loaded codeword
  // ---------------------------------------------------------------------------
  eu_syn_contrib #(
      .LAT(LOAD_LAT)
  ) u_contrib (
      .clk      (clk),
      .valid_in (load_valid),
      .beat     (load_beat),
      .data     (load_hard),
      .valid_out(contrib_valid),
      .delta    (contrib)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pipe <= '0;
    end else begin
      first_pipe <= LOAD_LAT'({first_pipe, load_valid && load_first});
    end
  end

  // ---------------------------------------------------------------------------
  // Decision changes of a posterior write, moved to every row of the column
  // ---------------------------------------------------------------------------
  for (genvar o = 0; o < OTHER_ROWS; o++) begin : g_other
    eu_rotator #(
        .WIDTH(Z),
        .PIPE (1)
    ) u_rotator (
        .clk  (clk),
        .in   (upd_delta),
        .shift(upd_other_shift[o]),
        .out  (other_delta[o])
    );

    always_ff @(posedge clk) begin
      other_valid[o] <= upd_other_valid[o];
      other_row[o]   <= upd_other_row[o];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_valid <= 1'b0;
      own_check <= 1'b0;
    end else begin
      own_valid <= upd_valid;
      own_check <= upd_valid && upd_check;
    end
  end

  always_ff @(posedge clk) begin
    own_row   <= upd_row;
    own_delta <= upd_delta;
  end

  // ---------------------------------------------------------------------------
  // Syndrome register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int r = 0; r < BASE_ROWS; r++) begin
      logic [Z-1:0] next;
      next = syndrome[r];
      if (contrib_valid) begin
        next = (first_pipe[LOAD_LAT-1] ? '0 : next) ^ contrib[r];
      end
      if (own_valid) begin
        if (int'(own_row) == r) begin
          next = next ^ own_delta;
        end
        for (int o = 0; o < OTHER_ROWS; o++) begin
          if (other_valid[o] && int'(other_row[o]) == r) begin
            next = next ^ other_delta[o];
          end
        end
      end
      syndrome[r] <= next;
    end
  end

  // ---------------------------------------------------------------------------
  // Zero test at the end of each iteration of the write stream
  // ---------------------------------------------------------------------------
  eu_or_tree #(
      .WIDTH(SYN_W),
      .PIPE (ZERO_PIPE)
  ) u_zero (
      .clk(clk),
      .in (syndrome),
      .out(any_one)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pipe <= '0;
    end else begin
      check_pipe <= {check_pipe[ZERO_PIPE-1:0], own_check};
    end
  end

  assign check_valid = check_pipe[ZERO_PIPE];
  assign check_zero  = !any_one;

endmodule
