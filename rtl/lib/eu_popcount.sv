// =============================================================================
// eu_popcount.sv : pipelined adder-tree population count
// =============================================================================

module eu_popcount #(
    parameter int WIDTH = 64,
    parameter int PIPE  = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // clk is left unused by the combinational form (PIPE = 0)
    input  logic                       clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [          WIDTH-1:0] in,
    output logic [$clog2(WIDTH+1)-1:0] out
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int OUT_W = $clog2(WIDTH + 1);
  localparam int LEAVES = 1 << LEVELS;

  function automatic bit reg_after(int level);
    return ((level + 1) * PIPE) / LEVELS != (level * PIPE) / LEVELS;
  endfunction

  function automatic int min_width(int a, int b);
    return (a < b) ? a : b;
  endfunction

  if (WIDTH < 2 || PIPE < 0 || PIPE > LEVELS) begin : g_bad_param
    $error("eu_popcount: WIDTH must be 2 or more and PIPE within 0 to $clog2(WIDTH)");
  end

  logic [LEAVES-1:0] leaves;

  // Zero leaves past WIDTH
  always_comb begin
    leaves            = '0;
    leaves[WIDTH-1:0] = in;
  end

  // ---------------------------------------------------------------------------
  // Adder levels, node widths capped at the output width
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int COUNT = 1 << (LEVELS - l - 1);
    localparam int IN_W = min_width(l + 1, OUT_W);
    localparam int SUM_W = min_width(l + 2, OUT_W);

    logic [2*COUNT-1:0][ IN_W-1:0] node_in;
    logic [  COUNT-1:0][SUM_W-1:0] sum;
    logic [  COUNT-1:0][SUM_W-1:0] node_out;

    if (l == 0) begin : g_first
      assign node_in = leaves;
    end else begin : g_chain
      assign node_in = g_level[l-1].node_out;
    end

    // Operands widened by hand to keep the carry
    always_comb begin
      for (int i = 0; i < COUNT; i++) begin
        logic [SUM_W-1:0] left;
        logic [SUM_W-1:0] right;
        left            = '0;
        right           = '0;
        left[IN_W-1:0]  = node_in[2*i];
        right[IN_W-1:0] = node_in[2*i+1];
        sum[i]          = left + right;
      end
    end

    if (reg_after(l)) begin : g_reg
      always_ff @(posedge clk) begin
        node_out <= sum;
      end
    end else begin : g_wire
      assign node_out = sum;
    end
  end

  assign out = g_level[LEVELS-1].node_out;

endmodule
