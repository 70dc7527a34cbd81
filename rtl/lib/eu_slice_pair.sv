// =============================================================================
// eu_slice_pair.sv : two input slices that keep arrival order
// =============================================================================

module eu_slice_pair #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Ports 0 and 1
    input  logic [1:0]            in_valid,
    output logic [1:0]            in_ready,
    input  logic [1:0][WIDTH-1:0] in_data,

    // Slice heads
    output logic [1:0]            out_valid,
    input  logic [1:0]            out_ready,
    output logic [1:0][WIDTH-1:0] out_data,
    output logic [1:0][      1:0] behind
);

  localparam int AGE_W = 2;

  logic [1:0]                       push;
  logic [1:0]                       pop;
  logic [1:0][AGE_W-1:0]            held;
  logic [1:0][AGE_W-1:0]            arriving;
  logic [1:0][      1:0][AGE_W-1:0] older;

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_port
    eu_skid #(
        .WIDTH(WIDTH)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[p]),
        .in_ready (in_ready[p]),
        .in_data  (in_data[p]),
        .out_valid(out_valid[p]),
        .out_ready(out_ready[p]),
        .out_data (out_data[p])
    );

    assign push[p] = in_valid[p] && in_ready[p];
    assign pop[p]  = out_valid[p] && out_ready[p];
    assign held[p] = AGE_W'(out_valid[p]) + AGE_W'(!in_ready[p]);
  end

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------
  // Each word keeps the number of words of the other port that arrived before
  // it and are still held. Words of both ports in one cycle count port 0 as
  // the earlier, so the order is total.
  assign arriving[0] = held[1] - AGE_W'(pop[1]);
  assign arriving[1] = held[0] - AGE_W'(pop[0]) + AGE_W'(push[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        logic [1:0][AGE_W-1:0] next;
        logic                  slot;

        for (int e = 0; e < 2; e++) begin
          next[e] = older[p][e] - AGE_W'(pop[1-p] && (older[p][e] != '0));
        end
        if (pop[p]) begin
          next[0] = next[1];
        end
        slot = (held[p] - AGE_W'(pop[p])) != '0;
        if (push[p]) begin
          next[slot] = arriving[p];
        end
        older[p] <= next;
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_behind
    assign behind[p] = out_valid[p] ? older[p][0] : '0;
  end

endmodule
