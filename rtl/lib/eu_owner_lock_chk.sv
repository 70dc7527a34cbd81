// =============================================================================
// eu_owner_lock_chk.sv : eu_owner_lock ownership and fairness
// =============================================================================

module eu_owner_lock_chk #(
    parameter int N     = 2,
    parameter int IDX_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             release_now,
    input logic [    N-1:0] sel,
    input logic [IDX_W-1:0] sel_idx,
    input logic             any,
    input logic             locked,
    input logic [IDX_W-1:0] owner
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [    N-1:0][WAIT_W-1:0] passed_over;
  logic                         taken;
  logic                         owning;
  logic [IDX_W-1:0]             owner_seen;

  // A new owner is taken in every cycle the link is free and requested
  assign taken = !locked && any;

  // Owners taken while a request waited
  eu_pass_count #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_passed_over (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .take  (taken),
      .gnt   (sel),
      .passed(passed_over)
  );

  // Owner as seen from the outputs, from its first selection to its release
  eu_owner_track #(
      .IDX_W(IDX_W)
  ) u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .any        (any),
      .release_now(release_now),
      .sel_idx    (sel_idx),
      .owning     (owning),
      .owner      (owner_seen)
  );

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      owning |-> sel_idx == owner_seen && sel[owner_seen]);

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sel) && (any -> $onehot(sel)));

  a_sel_index :
  assert property (@(posedge clk) disable iff (!rst_n) (locked || any) |-> sel[sel_idx]);

  a_any_owner :
  assert property (@(posedge clk) disable iff (!rst_n) any == req[sel_idx]);

  a_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n) locked && !release_now |=> locked && $stable(
      owner
  ));

  a_locked_sel :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> sel_idx == owner);

  a_release_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> any);

  // Round robin: a waiting requester sees every other requester once at most
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) int'(passed_over[i]) < N);
  end

endmodule

bind eu_owner_lock eu_owner_lock_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_eu_owner_lock_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .release_now(release_now),
    .sel        (sel),
    .sel_idx    (sel_idx),
    .any        (any),
    .locked     (locked),
    .owner      (owner)
);
