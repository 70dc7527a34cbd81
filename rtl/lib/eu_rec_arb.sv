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
  // A request shown to the server is held there until it is taken, because
  // eu_rec answers ready in the cycle it sees the request.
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
  assign server.req_valid = grant_second ? second.req_valid : first.req_valid;
  assign server.req_op = grant_second ? second.req_op : first.req_op;
  assign server.req_die = grant_second ? second.req_die : first.req_die;
  assign server.req_block = grant_second ? second.req_block : first.req_block;
  assign server.req_record = grant_second ? second.req_record : first.req_record;
  assign server.req_id     = grant_second ?
      {1'b1, second.req_id[ROUTE_BIT-1:0]} : {1'b0, first.req_id[ROUTE_BIT-1:0]};

  assign id_unused = first.req_id[ROUTE_BIT] || second.req_id[ROUTE_BIT];

  assign first.req_ready = server.req_ready && !grant_second;
  assign second.req_ready = server.req_ready && grant_second;

  // ---------------------------------------------------------------------------
  // Response path
  // ---------------------------------------------------------------------------
  assign first.rsp_valid = server.rsp_valid && !server.rsp_id[ROUTE_BIT];
  assign second.rsp_valid = server.rsp_valid && server.rsp_id[ROUTE_BIT];
  assign first.rsp_id = {1'b0, server.rsp_id[ROUTE_BIT-1:0]};
  assign second.rsp_id = {1'b0, server.rsp_id[ROUTE_BIT-1:0]};
  assign first.rsp_op = server.rsp_op;
  assign second.rsp_op = server.rsp_op;
  assign first.rsp_record = server.rsp_record;
  assign second.rsp_record = server.rsp_record;
  assign first.rsp_err = server.rsp_err;
  assign second.rsp_err = server.rsp_err;

endmodule
