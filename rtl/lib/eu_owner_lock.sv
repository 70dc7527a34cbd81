// =============================================================================
// eu_owner_lock.sv : round-robin owner of a shared link
// =============================================================================

module eu_owner_lock #(
    parameter int N = 2
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [                              N-1:0] req,
    input  logic                                       release_now,
    output logic [                              N-1:0] sel,
    output logic [($clog2(N) > 0 ? $clog2(N) : 1)-1:0] sel_idx,
    output logic                                       any
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

  logic             locked;
  logic [IDX_W-1:0] owner;
  logic [    N-1:0] pick;
  logic [IDX_W-1:0] pick_idx;
  logic             pick_any;

  // The pointer moves when a requester is picked, and the owner then keeps
  // the link until its last transfer even while its request is low.
  eu_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .take   (!locked && pick_any),
      .gnt    (pick),
      .gnt_idx(pick_idx),
      .any    (pick_any)
  );

  always_comb begin
    if (locked) begin
      sel        = '0;
      sel[owner] = 1'b1;
      sel_idx    = owner;
      any        = req[owner];
    end else begin
      sel     = pick;
      sel_idx = pick_idx;
      any     = pick_any;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner  <= '0;
    end else if (locked) begin
      if (release_now) begin
        locked <= 1'b0;
      end
    end else if (pick_any && !release_now) begin
      locked <= 1'b1;
      owner  <= pick_idx;
    end
  end

endmodule
