// =============================================================================
// eu_open_wait.sv : open transfers and owners passed over, by requester
// =============================================================================

module eu_open_wait #(
    parameter int N      = 2,
    parameter int WAIT_W = $clog2(N + 1) + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [N-1:0]             req,
    input  logic [N-1:0]             fire,
    input  logic [N-1:0]             last,
    input  logic                     start,
    input  logic [N-1:0]             sel,
    output logic [N-1:0]             open,
    output logic [N-1:0][WAIT_W-1:0] passed
);

  // Open from a requester's first transfer to the one marked last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (fire[i]) begin
          open[i] <= !last[i];
        end
      end
    end
  end

  // Transfers started by others while a requester waited to open one
  eu_pass_count #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_passed (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req & ~open),
      .take  (start),
      .gnt   (sel),
      .passed(passed)
  );

endmodule
