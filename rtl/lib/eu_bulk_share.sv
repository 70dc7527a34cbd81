// =============================================================================
// eu_bulk_share.sv : slot store bulk port shared by whole transfers
// =============================================================================

module eu_bulk_share
  import eu_pkg::*;
#(
    parameter int N = 2
) (
    input logic                clk,
    input logic                rst_n,
          eu_slot_rd_if.store  client[N],
          eu_slot_rd_if.reader store
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

  logic   [          N-1:0]                 req;
  logic   [          N-1:0][    SLOT_W-1:0] slot;
  plane_e [          N-1:0]                 plane;
  logic   [          N-1:0][BEAT_IDX_W-1:0] beat;
  logic   [          N-1:0]                 last;
  logic   [          N-1:0]                 rel;
  logic   [          N-1:0]                 sel;
  logic   [      IDX_W-1:0]                 sel_idx;
  logic                                     any;
  logic                                     fire;
  logic   [          N-1:0]                 client_gnt;
  logic   [          N-1:0]                 client_rvalid;
  logic   [SLOT_RD_LAT-1:0]                 return_valid;
  logic   [SLOT_RD_LAT-1:0][     IDX_W-1:0] return_idx;

  // ---------------------------------------------------------------------------
  // Client requests
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_client
    assign req[i] = client[i].req;
    assign slot[i] = client[i].slot;
    assign plane[i] = client[i].plane;
    assign beat[i] = client[i].beat;
    assign last[i] = client[i].last;
    assign rel[i] = client[i].rel;
    assign client_gnt[i] = fire && sel[i];
    assign client_rvalid[i] = store.rvalid && return_valid[SLOT_RD_LAT-1] &&
        (int'(return_idx[SLOT_RD_LAT-1]) == i);
    assign client[i].gnt = client_gnt[i];
    assign client[i].rvalid = client_rvalid[i];
    assign client[i].rdata = store.rdata;
  end

  // ---------------------------------------------------------------------------
  // Owner for a whole transfer, up to the read marked last
  // ---------------------------------------------------------------------------
  eu_owner_lock #(
      .N(N)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .release_now(fire && store.last),
      .sel        (sel),
      .sel_idx    (sel_idx),
      .any        (any)
  );

  assign store.req   = any;
  assign store.slot  = slot[sel_idx];
  assign store.plane = plane[sel_idx];
  assign store.beat  = beat[sel_idx];
  assign store.last  = last[sel_idx];
  assign store.rel   = rel[sel_idx];
  assign fire        = store.req && store.gnt;

  // ---------------------------------------------------------------------------
  // Read data back to the client granted SLOT_RD_LAT cycles before
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
      return_idx   <= '0;
    end else begin
      return_valid  <= SLOT_RD_LAT'({return_valid, fire});
      return_idx[0] <= sel_idx;
      for (int p = 1; p < SLOT_RD_LAT; p++) begin
        return_idx[p] <= return_idx[p-1];
      end
    end
  end

endmodule
