// =============================================================================
// eu_rotator.sv : pipelined barrel rotator for circulant products
// =============================================================================

module eu_rotator #(
    parameter int WIDTH = eu_pkg::Z,
    parameter int PIPE  = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // clk is left unused by the combinational form (PIPE = 0)
    input  logic                     clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [        WIDTH-1:0] in,
    input  logic [$clog2(WIDTH)-1:0] shift,
    output logic [        WIDTH-1:0] out
);

  localparam int LEVELS = $clog2(WIDTH);

  // Register after level l when the even spread of PIPE stages says so
  function automatic bit reg_after(int level);
    return ((level + 1) * PIPE) / LEVELS != (level * PIPE) / LEVELS;
  endfunction

  if (WIDTH < 2 || PIPE < 0 || PIPE > LEVELS) begin : g_bad_param
    $error("eu_rotator: WIDTH must be 2 or more and PIPE within 0 to $clog2(WIDTH)");
  end

  // ---------------------------------------------------------------------------
  // Barrel levels, level l rotates by 2**l and consumes one shift bit
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int AMOUNT = (1 << l) % WIDTH;
    localparam int REM_W = LEVELS - l;

    logic [WIDTH-1:0] data_cur;
    logic [REM_W-1:0] shift_cur;
    logic [WIDTH-1:0] rotated;
    logic [WIDTH-1:0] data_next;

    if (l == 0) begin : g_first
      assign data_cur  = in;
      assign shift_cur = shift;
    end else begin : g_chain
      assign data_cur  = g_level[l-1].data_next;
      assign shift_cur = g_level[l-1].g_shift.shift_next;
    end

    // Bit j takes bit (j + AMOUNT) mod WIDTH, written as two constant shifts
    assign rotated = shift_cur[0] ? ((data_cur >> AMOUNT) | (data_cur << (WIDTH - AMOUNT))) :
        data_cur;

    if (reg_after(l)) begin : g_reg
      always_ff @(posedge clk) begin
        data_next <= rotated;
      end
    end else begin : g_wire
      assign data_next = rotated;
    end

    if (REM_W > 1) begin : g_shift
      logic [REM_W-2:0] shift_next;
      if (reg_after(l)) begin : g_shift_reg
        always_ff @(posedge clk) begin
          shift_next <= shift_cur[REM_W-1:1];
        end
      end else begin : g_shift_wire
        assign shift_next = shift_cur[REM_W-1:1];
      end
    end
  end

  assign out = g_level[LEVELS-1].data_next;

endmodule
