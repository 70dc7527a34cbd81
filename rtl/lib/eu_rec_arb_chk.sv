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

  localparam int ROUTE_BIT = JOB_W - 1;

  logic [1:0]      req_fire;
  logic [1:0]      rsp_owed;
  logic [1:0][1:0] waits;

  assign req_fire = req_valid & req_ready;

  eu_rec_arb_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_fire (req_fire),
      .req_op   (req_op),
      .rsp_valid(rsp_valid),
      .rsp_op   (rsp_op),
      .rsp_owed (rsp_owed),
      .waits    (waits)
  );

  // Answers owed as the server sees them, by the route bit of each id
  logic [1:0]      route_fire;
  logic [1:0]      route_rsp;
  logic [1:0]      server_owed;
  // Waits mean nothing on the server side, where every request is taken
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][1:0] server_waits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign route_fire[0] = server_valid && server_ready && !server_id[ROUTE_BIT];
  assign route_fire[1] = server_valid && server_ready && server_id[ROUTE_BIT];
  assign route_rsp[0]  = server_rsp_valid && !server_rsp_id[ROUTE_BIT];
  assign route_rsp[1]  = server_rsp_valid && server_rsp_id[ROUTE_BIT];

  eu_rec_arb_track u_server_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(route_fire),
      .req_fire (route_fire),
      .req_op   ({server_op, server_op}),
      .rsp_valid(route_rsp),
      .rsp_op   ({server_rsp_op, server_rsp_op}),
      .rsp_owed (server_owed),
      .waits    (server_waits)
  );

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Rule of both clients, taken as an assumption by the proof
  for (genvar c = 0; c < 2; c++) begin : g_client
    a_client_hold :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] && !req_ready[c] |=>
        req_valid[c] && $stable(
        req_op[c]
    ) && $stable(
        req_id[c]
    ));
  end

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

  a_server_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      server_rsp_valid |-> server_owed[server_rsp_id[ROUTE_BIT]]);

  a_owed_agree :
  assert property (@(posedge clk) disable iff (!rst_n) u_track.owed == u_server_track.owed);

  a_rsp_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[0] |-> rsp_owed[0]);

  a_rsp_owed_second :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[1] |-> rsp_owed[1]);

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
