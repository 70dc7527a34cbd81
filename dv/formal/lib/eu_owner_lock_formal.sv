// =============================================================================
// eu_owner_lock_formal.sv : eu_owner_lock proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_owner_lock_formal #(
    parameter int N = 3
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         release_now
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [    N-1:0]             sel;
  logic [IDX_W-1:0]             sel_idx;
  logic                         any;
  logic                         owning;
  logic [IDX_W-1:0]             owner;
  logic [    N-1:0][WAIT_W-1:0] passed_over;

  `EU_FORMAL_RESET

  eu_owner_lock #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .release_now(release_now),
      .sel        (sel),
      .sel_idx    (sel_idx),
      .any        (any)
  );

  // Owner from the first selection to its release
  eu_owner_track #(
      .IDX_W(IDX_W)
  ) u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .any        (any),
      .release_now(release_now),
      .sel_idx    (sel_idx),
      .owning     (owning),
      .owner      (owner)
  );

  eu_pass_count #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_passed_over (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .take  (!owning && any),
      .gnt   (sel),
      .passed(passed_over)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Only a transfer of the selected requester releases the link
  always_comb begin
    assume (!release_now || any);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_sel_onehot : assert ((sel & (sel - 1'b1)) == '0 && (!any || sel != '0));
      a_sel_index : assert (!any || sel[sel_idx]);
      a_any_owner : assert (any == req[sel_idx]);
      a_owner_kept : assert (!owning || (sel_idx == owner && sel[owner]));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    always_comb begin
      if (started && rst_n) begin
        a_no_starve : assert (int'(passed_over[i]) < N);
      end
    end
  end

  // Longest wait the bound allows, and an owner kept while its request is low
  always_comb begin
    if (started && rst_n) begin
      c_longest_wait : cover (!owning && any && sel[0] && int'(passed_over[0]) == N - 1);
      c_owner_idle : cover (owning && !req[owner]);
    end
  end

endmodule
