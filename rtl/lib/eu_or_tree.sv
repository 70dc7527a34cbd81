// =============================================================================
// eu_or_tree.sv : pipelined OR reduction tree
// =============================================================================

module eu_or_tree #(
    parameter int WIDTH = 64,
    parameter int PIPE  = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // clk is left unused by the combinational form (PIPE = 0)
    input  logic             clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [WIDTH-1:0] in,
    output logic             out
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int LEAVES = 1 << LEVELS;

  function automatic bit reg_after(int level);
    return ((level + 1) * PIPE) / LEVELS != (level * PIPE) / LEVELS;
  endfunction

  if (WIDTH < 2 || PIPE < 0 || PIPE > LEVELS) begin : g_bad_param
    $error("eu_or_tree: WIDTH must be 2 or more and PIPE within 0 to $clog2(WIDTH)");
  end

  logic [LEAVES-1:0] leaves;

  // Zero leaves past WIDTH
  always_comb begin
    leaves            = '0;
    leaves[WIDTH-1:0] = in;
  end

  // ---------------------------------------------------------------------------
  // OR levels
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int COUNT = 1 << (LEVELS - l - 1);

    logic [2*COUNT-1:0] node_in;
    logic [  COUNT-1:0] merged;
    logic [  COUNT-1:0] node_out;

    if (l == 0) begin : g_first
      assign node_in = leaves;
    end else begin : g_chain
      assign node_in = g_level[l-1].node_out;
    end

    always_comb begin
      for (int i = 0; i < COUNT; i++) begin
        merged[i] = node_in[2*i] | node_in[2*i+1];
      end
    end

    if (reg_after(l)) begin : g_reg
      always_ff @(posedge clk) begin
        node_out <= merged;
      end
    end else begin : g_wire
      assign node_out = merged;
    end
  end

  assign out = g_level[LEVELS-1].node_out;

endmodule
