// =============================================================================
// eu_rec_arb_chk.sv : eu_rec_arb grant and response routing invariants
// =============================================================================

module eu_rec_arb_chk
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Client requests, first and second
    input logic    [1:0]            req_valid,
    input logic    [1:0]            req_ready,
    input rec_op_e [1:0]            req_op,
    input logic    [1:0][JOB_W-1:0] req_id,

    // Server side
    input logic                     server_valid,
    input logic                     server_ready,
    input rec_op_e                  server_op,
    input logic       [  JOB_W-1:0] server_id,
    input logic       [  DIE_W-1:0] server_die,
    input logic       [BLOCK_W-1:0] server_block,
    input eu_record_t               server_record,
    input logic                     server_rsp_valid,
    input logic       [  JOB_W-1:0] server_rsp_id,
    input rec_op_e                  server_rsp_op,

    // Client responses
    input logic    [1:0]            rsp_valid,
    input logic    [1:0][JOB_W-1:0] rsp_id,
    input rec_op_e [1:0]            rsp_op
);

  localparam int OWED_W = JOB_W + 2;
  localparam int ROUTE_BIT = JOB_W - 1;

  // Operations that eu_rec answers: reads and flushes
  function automatic logic answered(rec_op_e op);
    return (op == REC_LOOKUP) || (op == REC_FW_READ) || (op == REC_FLUSH);
  endfunction

  function automatic int kind(rec_op_e op);
    return (op == REC_FLUSH) ? 1 : 0;
  endfunction

  logic [1:0]                  req_fire;
  logic [1:0][1:0][OWED_W-1:0] owed;
  logic [1:0][1:0]             waits;

  assign req_fire = req_valid & req_ready;

  // ---------------------------------------------------------------------------
  // Answers owed to each client, reads and flushes apart
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 2; k++) begin
          owed[c][k] <=
              owed[c][k] + OWED_W'(req_fire[c] && answered(req_op[c]) && (kind(req_op[c]) == k)) -
              OWED_W'(rsp_valid[c] && (kind(rsp_op[c]) == k));
        end
      end
    end
  end

  // Requests of the other client taken while one waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waits <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (!req_valid[c] || req_fire[c]) begin
          waits[c] <= '0;
        end else if (req_fire[1-c] && (waits[c] != 2'd3)) begin
          waits[c] <= waits[c] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  a_first_route_bit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[0] |-> !req_id[0][ROUTE_BIT]);

  a_second_route_bit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> !req_id[1][ROUTE_BIT]);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_ready[0] && req_ready[1]));

  a_ready_served :
  assert property (@(posedge clk) disable iff (!rst_n) (req_fire != '0) == (server_valid &&
      server_ready));

  a_fire_route :
  assert property (@(posedge clk) disable iff (!rst_n) server_valid && server_ready |->
      server_id[ROUTE_BIT] == req_fire[1]);

  a_server_stable :
  assert property (@(posedge clk) disable iff (!rst_n) server_valid && !server_ready |=>
      server_valid && $stable(
      {server_op, server_id, server_die, server_block, server_record}
  ));

  a_fair_first :
  assert property (@(posedge clk) disable iff (!rst_n) waits[0] < 2'd2);

  a_fair_second :
  assert property (@(posedge clk) disable iff (!rst_n) waits[1] < 2'd2);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_rsp_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_valid[0] && rsp_valid[1]));

  a_rsp_routed :
  assert property (@(posedge clk) disable iff (!rst_n) server_rsp_valid |->
      rsp_valid[server_rsp_id[ROUTE_BIT]] && (rsp_id[server_rsp_id[ROUTE_BIT]] ==
      {1'b0, server_rsp_id[ROUTE_BIT-1:0]}) && (rsp_op[server_rsp_id[ROUTE_BIT]] == server_rsp_op));

  a_rsp_from_server :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid != '0) |-> server_rsp_valid);

  a_rsp_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[0] |-> answered(
      rsp_op[0]
  ) && (owed[0][kind(
      rsp_op[0]
  )] != '0));

  a_rsp_owed_second :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[1] |-> answered(
      rsp_op[1]
  ) && (owed[1][kind(
      rsp_op[1]
  )] != '0));

endmodule

bind eu_rec_arb eu_rec_arb_chk u_eu_rec_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       ({second.req_valid, first.req_valid}),
    .req_ready       ({second.req_ready, first.req_ready}),
    .req_op          ({second.req_op, first.req_op}),
    .req_id          ({second.req_id, first.req_id}),
    .server_valid    (server.req_valid),
    .server_ready    (server.req_ready),
    .server_op       (server.req_op),
    .server_id       (server.req_id),
    .server_die      (server.req_die),
    .server_block    (server.req_block),
    .server_record   (server.req_record),
    .server_rsp_valid(server.rsp_valid),
    .server_rsp_id   (server.rsp_id),
    .server_rsp_op   (server.rsp_op),
    .rsp_valid       ({second.rsp_valid, first.rsp_valid}),
    .rsp_id          ({second.rsp_id, first.rsp_id}),
    .rsp_op          ({second.rsp_op, first.rsp_op})
);
