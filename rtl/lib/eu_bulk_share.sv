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
  localparam int OPEN_MAX = SLOT_RD_LAT + 2;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    plane_e                plane;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic                  rel;
  } read_req_t;

  read_req_t [                 N-1:0]                 client_in;
  read_req_t [                 N-1:0]                 head;
  logic      [                 N-1:0]                 client_req;
  logic      [                 N-1:0]                 req;
  logic      [                 N-1:0][    SLOT_W-1:0] slot;
  plane_e    [                 N-1:0]                 plane;
  logic      [                 N-1:0][BEAT_IDX_W-1:0] beat;
  logic      [                 N-1:0]                 last;
  logic      [                 N-1:0]                 rel;
  logic      [                 N-1:0]                 take;
  logic      [                 N-1:0]                 sel;
  logic      [             IDX_W-1:0]                 sel_idx;
  logic                                               any;
  logic                                               fire;
  logic      [                 N-1:0]                 client_gnt;
  logic      [                 N-1:0]                 client_rvalid;
  logic      [             IDX_W-1:0]                 return_idx;
  logic      [            BEAT_W-1:0]                 rdata_q;
  // The return queue holds at most the reads open at the store, and its
  // flags are left to the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                               return_ready;
  logic                                               return_valid;
  logic      [$clog2(OPEN_MAX+1)-1:0]                 return_count;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Client request slices
  // ---------------------------------------------------------------------------
  // Every client request is taken into its own skid slice, so a client grant
  // is a registered ready and the store sees requests from flops only
  for (genvar i = 0; i < N; i++) begin : g_client
    assign client_in[i] = '{
            slot: client[i].slot,
            plane: client[i].plane,
            beat: client[i].beat,
            last: client[i].last,
            rel: client[i].rel
        };

    eu_skid #(
        .WIDTH($bits(read_req_t))
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_req[i]),
        .in_ready (client_gnt[i]),
        .in_data  (client_in[i]),
        .out_valid(req[i]),
        .out_ready(take[i]),
        .out_data (head[i])
    );

    assign client_req[i]    = client[i].req;
    assign slot[i]          = head[i].slot;
    assign plane[i]         = head[i].plane;
    assign beat[i]          = head[i].beat;
    assign last[i]          = head[i].last;
    assign rel[i]           = head[i].rel;
    assign take[i]          = fire && sel[i];
    assign client[i].gnt    = client_gnt[i];
    assign client[i].rvalid = client_rvalid[i];
    assign client[i].rdata  = rdata_q;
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
  // Read data back in request order, registered
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(OPEN_MAX)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire),
      .in_ready (return_ready),
      .in_data  (sel_idx),
      .out_valid(return_valid),
      .out_ready(store.rvalid),
      .out_data (return_idx),
      .count    (return_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_rvalid <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        client_rvalid[i] <= store.rvalid && (int'(return_idx) == i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store.rvalid) begin
      rdata_q <= store.rdata;
    end
  end

endmodule
