// =============================================================================
// eu_pass_count.sv : grants a waiting request is passed over
// =============================================================================

module eu_pass_count #(
    parameter int N      = 4,
    parameter int WAIT_W = $clog2(N + 1) + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [N-1:0]             req,
    input  logic                     take,
    input  logic [N-1:0]             gnt,
    output logic [N-1:0][WAIT_W-1:0] passed
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (take && gnt[i])) begin
          passed[i] <= '0;
        end else if (take) begin
          passed[i] <= passed[i] + 1'b1;
        end
      end
    end
  end

endmodule
