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

  localparam int OPEN_MAX = SLOT_RD_LAT + 2;

  eu_slot_req_t [     N-1:0] client_in;
  eu_slot_req_t [     N-1:0] head;
  logic         [     N-1:0] client_req;
  logic         [     N-1:0] client_gnt;
  logic         [     N-1:0] client_rvalid;
  logic         [     N-1:0] req;
  logic         [     N-1:0] take;
  logic         [BEAT_W-1:0] rdata_q;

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
        .WIDTH($bits(eu_slot_req_t))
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
    assign client[i].gnt    = client_gnt[i];
    assign client[i].rvalid = client_rvalid[i];
    assign client[i].rdata  = rdata_q;
  end

  // ---------------------------------------------------------------------------
  // Store port from the slice heads
  // ---------------------------------------------------------------------------
  eu_bulk_core #(
      .N       (N),
      .OPEN_MAX(OPEN_MAX)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .request(head),
      .gnt    (take),
      .rvalid (client_rvalid),
      .rdata  (rdata_q),
      .store  (store)
  );

endmodule
