// =============================================================================
// eu_rec_arb.sv : two record clients onto one record port
// =============================================================================

module eu_rec_arb
  import eu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          eu_rec_if.server first,
          eu_rec_if.server second,
          eu_rec_if.client server
);

  // The top bit of the operation id names the client, so responses can be
  // routed in any order. Both clients must keep that bit at zero.
  localparam int ROUTE_BIT = JOB_W - 1;

  logic locked;
  logic locked_second;
  logic favour_second;
  logic grant_second;
  logic fire;

  // verilator lint_off UNUSEDSIGNAL
  logic id_unused;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // A request shown to the server stays granted until it is taken, so the
  // server port sees a stable request as it would from a single client.
  always_comb begin
    if (locked) begin
      grant_second = locked_second;
    end else if (first.req_valid && second.req_valid) begin
      grant_second = favour_second;
    end else begin
      grant_second = second.req_valid;
    end
  end

  assign fire = server.req_valid && server.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked        <= 1'b0;
      locked_second <= 1'b0;
      favour_second <= 1'b0;
    end else begin
      locked        <= server.req_valid && !server.req_ready;
      locked_second <= grant_second;
      if (fire) begin
        favour_second <= !grant_second;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request path
  // ---------------------------------------------------------------------------
  // Requests are not buffered, because eu_rec orders operations by the cycle
  // of its port handshake
  always_comb begin
    if (grant_second) begin
      server.req_valid  = second.req_valid;
      server.req_op     = second.req_op;
      server.req_id     = {1'b1, second.req_id[ROUTE_BIT-1:0]};
      server.req_die    = second.req_die;
      server.req_block  = second.req_block;
      server.req_record = second.req_record;
    end else begin
      server.req_valid  = first.req_valid;
      server.req_op     = first.req_op;
      server.req_id     = {1'b0, first.req_id[ROUTE_BIT-1:0]};
      server.req_die    = first.req_die;
      server.req_block  = first.req_block;
      server.req_record = first.req_record;
    end
  end

  assign first.req_ready  = server.req_ready && !grant_second;
  assign second.req_ready = server.req_ready && grant_second;
  assign id_unused        = first.req_id[ROUTE_BIT] || second.req_id[ROUTE_BIT];

  // ---------------------------------------------------------------------------
  // Response path
  // ---------------------------------------------------------------------------
  always_comb begin
    first.rsp_valid   = server.rsp_valid && !server.rsp_id[ROUTE_BIT];
    first.rsp_id      = {1'b0, server.rsp_id[ROUTE_BIT-1:0]};
    first.rsp_op      = server.rsp_op;
    first.rsp_record  = server.rsp_record;
    first.rsp_err     = server.rsp_err;
    second.rsp_valid  = server.rsp_valid && server.rsp_id[ROUTE_BIT];
    second.rsp_id     = {1'b0, server.rsp_id[ROUTE_BIT-1:0]};
    second.rsp_op     = server.rsp_op;
    second.rsp_record = server.rsp_record;
    second.rsp_err    = server.rsp_err;
  end

endmodule
