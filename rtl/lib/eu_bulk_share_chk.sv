// =============================================================================
// eu_bulk_share_chk.sv : eu_bulk_share answers to each client
// =============================================================================

module eu_bulk_share_chk #(
    parameter int N        = 2,
    parameter int OPEN_MAX = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] client_req,
    input logic [N-1:0] client_gnt,
    input logic [N-1:0] client_rvalid
);

  localparam int OPEN_W = $clog2(OPEN_MAX + 4) + 1;

  logic [N-1:0][OPEN_W-1:0] client_open;

  // Reads taken from a client and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_open <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        client_open[i] <= client_open[i] + OPEN_W'(client_req[i] && client_gnt[i]) -
            OPEN_W'(client_rvalid[i]);
      end
    end
  end

  // Grants and store order are checked on eu_bulk_core, so only the answers
  // through the slices are checked here
  for (genvar i = 0; i < N; i++) begin : g_order
    a_rvalid_requested :
    assert property (@(posedge clk) disable iff (!rst_n) client_rvalid[i] |-> client_open[i] != '0);

    a_open_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(client_open[i]) <= OPEN_MAX + 3);
  end

endmodule

bind eu_bulk_share eu_bulk_share_chk #(
    .N       (N),
    .OPEN_MAX(OPEN_MAX)
) u_eu_bulk_share_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .client_req   (client_req),
    .client_gnt   (client_gnt),
    .client_rvalid(client_rvalid)
);
