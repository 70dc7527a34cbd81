// =============================================================================
// eu_rr_arb_formal.sv : eu_rr_arb proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_rr_arb_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         take
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [    N-1:0]             gnt;
  logic [IDX_W-1:0]             gnt_idx;
  logic                         any;
  logic [    N-1:0][WAIT_W-1:0] waits;

  `EU_FORMAL_RESET

  eu_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .take   (take),
      .gnt    (gnt),
      .gnt_idx(gnt_idx),
      .any    (any)
  );

  eu_pass_count #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_waits (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .take  (take),
      .gnt   (gnt),
      .passed(waits)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Requests may rise and fall in any cycle, and a grant is taken only when
  // there is one.
  always_comb begin
    assume (!take || any);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      a_grant_requested : assert ((gnt & ~req) == '0);
      a_any : assert (any == (req != '0) && any == (gnt != '0));
      a_index : assert (!any || gnt[gnt_idx]);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    always_comb begin
      if (started && rst_n) begin
        a_fair : assert (int'(waits[i]) < N);
      end
    end
  end

  // Longest wait the bound allows
  always_comb begin
    if (started && rst_n) begin
      c_longest_wait : cover (take && gnt[0] && int'(waits[0]) == N - 1);
    end
  end

endmodule
