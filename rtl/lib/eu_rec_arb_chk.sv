// =============================================================================
// eu_rec_arb_chk.sv : eu_rec_arb order and response routing invariants
// =============================================================================

module eu_rec_arb_chk
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Client requests, first and second, and the heads of their slices
    input logic       [1:0]              req_valid,
    input logic       [1:0]              req_ready,
    input rec_op_e    [1:0]              req_op,
    input logic       [1:0][  JOB_W-1:0] req_id,
    input logic       [1:0][  DIE_W-1:0] req_die,
    input logic       [1:0][BLOCK_W-1:0] req_block,
    input eu_record_t [1:0]              req_record,
    input logic       [1:0]              head_valid,
    input logic       [1:0]              head_ready,
    input logic       [1:0]              req_taken,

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
  localparam int WORD_W = $bits(rec_op_e) + JOB_W - 1 + DIE_W + BLOCK_W + $bits(eu_record_t);
  localparam int LIMIT = 3;
  localparam int HELD_W = $clog2(LIMIT + 2);

  logic    [       1:0]             req_fire;
  logic    [       1:0]             route_fire;
  logic    [       1:0][WORD_W-1:0] req_word;
  logic    [WORD_W-1:0]             server_word;
  logic    [       1:0][HELD_W-1:0] held;
  logic    [       1:0]             rsp_owed;
  logic    [       1:0]             owed_room;
  logic    [       1:0][       1:0] waits;

  logic                             last_valid;
  logic    [ JOB_W-1:0]             last_id;
  rec_op_e                          last_op;

  // verilator lint_off UNUSEDSIGNAL
  logic    [       1:0][       1:0] client_waits;
  logic    [       1:0]             head_owed;
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic answered(rec_op_e op);
    return (op == REC_LOOKUP) || (op == REC_FW_READ) || (op == REC_FLUSH);
  endfunction

  function automatic int kind(rec_op_e op);
    return (op == REC_FLUSH) ? 1 : 0;
  endfunction

  assign req_fire = req_valid & req_ready;
  assign route_fire[0] = server_valid && server_ready && !server_id[ROUTE_BIT];
  assign route_fire[1] = server_valid && server_ready && server_id[ROUTE_BIT];
  assign server_word = {
    server_op, server_id[ROUTE_BIT-1:0], server_die, server_block, server_record
  };

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Rule of both clients, taken as an assumption by the proof
  for (genvar c = 0; c < 2; c++) begin : g_client
    assign req_word[c] = {
      req_op[c], req_id[c][ROUTE_BIT-1:0], req_die[c], req_block[c], req_record[c]
    };

    a_client_hold :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] && !req_ready[c] |=>
        req_valid[c] && $stable(
        req_op[c]
    ) && $stable(
        req_id[c]
    ));

    // Each client's words reach the server whole and in its own order
    eu_order_chk #(
        .WIDTH(WORD_W),
        .LIMIT(LIMIT)
    ) u_order (
        .clk     (clk),
        .rst_n   (rst_n),
        .push    (req_fire[c]),
        .in_data (req_word[c]),
        .pop     (route_fire[c]),
        .out_data(server_word),
        .held    (held[c])
    );
  end

  a_first_route_bit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[0] |-> !req_id[0][ROUTE_BIT]);

  a_second_route_bit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> !req_id[1][ROUTE_BIT]);

  a_server_stable :
  assert property (@(posedge clk) disable iff (!rst_n) server_valid && !server_ready |=>
      server_valid && $stable(
      {server_op, server_id, server_die, server_block, server_record}
  ));

  // A client hears of the server handshake of its own word a cycle later
  a_taken_reported :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 req_taken == $past(route_fire));

  a_one_head_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_ready[0] && head_ready[1]));

  // Waits at the slice heads, each passed over only by the older words of the
  // other client, of which its slice holds two
  eu_rec_arb_track u_head_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(head_valid),
      .req_fire (head_valid & head_ready),
      .req_op   (req_op),
      .rsp_valid(2'b00),
      .rsp_op   (req_op),
      .rsp_owed (head_owed),
      .waits    (waits)
  );

  a_fair_first :
  assert property (@(posedge clk) disable iff (!rst_n) waits[0] <= 2'd2);

  a_fair_second :
  assert property (@(posedge clk) disable iff (!rst_n) waits[1] <= 2'd2);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  eu_rec_arb_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_fire (req_fire),
      .req_op   (req_op),
      .rsp_valid(rsp_valid),
      .rsp_op   (rsp_op),
      .rsp_owed (rsp_owed),
      .waits    (client_waits)
  );

  // A client asks for an answer only while its count has room, which the
  // proof of the count takes as a rule
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      owed_room[c] = !answered(req_op[c]) || (u_track.owed[c][kind(req_op[c])] != '1);
    end
  end

  a_owed_room_first :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[0] |-> owed_room[0]);

  a_owed_room_second :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> owed_room[1]);

  a_rsp_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_valid[0] && rsp_valid[1]));

  // Server responses of the cycle before, which the register hands on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= server_rsp_valid;
    end
    last_id <= server_rsp_id;
    last_op <= server_rsp_op;
  end

  a_rsp_routed :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |->
      rsp_valid[last_id[ROUTE_BIT]] && (rsp_id[last_id[ROUTE_BIT]] ==
      {1'b0, last_id[ROUTE_BIT-1:0]}) && (rsp_op[last_id[ROUTE_BIT]] == last_op));

  a_rsp_from_server :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid != '0) |-> last_valid);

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
    .req_die         ({second.req_die, first.req_die}),
    .req_block       ({second.req_block, first.req_block}),
    .req_record      ({second.req_record, first.req_record}),
    .head_valid      (head_valid),
    .head_ready      (head_ready),
    .req_taken       ({second.req_taken, first.req_taken}),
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
