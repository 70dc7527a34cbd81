// =============================================================================
// eu_rec_arb_formal.sv : eu_rec_arb proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_rec_arb_formal
  import eu_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic       [      1:0]              req_valid,
    input rec_op_e    [      1:0]              req_op,
    input logic       [      1:0][  JOB_W-1:0] req_id,
    input logic       [      1:0][  DIE_W-1:0] req_die,
    input logic       [      1:0][BLOCK_W-1:0] req_block,
    input eu_record_t [      1:0]              req_record,
    input logic                                server_ready,
    input logic                                server_rsp_valid,
    input logic       [JOB_W-1:0]              server_rsp_id,
    input rec_op_e                             server_rsp_op,
    input logic                                pick,
    input logic                                pick_client
);

  localparam int ROUTE_BIT = JOB_W - 1;

  logic [1:0] req_ready;
  logic [1:0] req_fire;
  logic [1:0] rsp_valid;
  logic [1:0][JOB_W-1:0] rsp_id;
  rec_op_e [1:0] rsp_op;
  logic [1:0] server_owed;
  logic [1:0][1:0] server_waits;
  logic [1:0] route_fire;
  logic [1:0] route_rsp;
  rec_op_e [1:0] route_rsp_op;
  logic [1:0][2:0] held;
  logic tracking;
  logic track_client;
  logic [2:0] ahead;
  logic [2:0] earlier;
  logic at_server;
  logic [$bits(rec_op_e)+JOB_W-2:0] track_word;
  logic [$bits(rec_op_e)+JOB_W-2:0] server_plain;
  logic last_rsp_valid;
  logic [1:0] last_route_fire;
  logic [JOB_W-1:0] last_rsp_id;
  rec_op_e last_rsp_op;
  logic server_stalled;
  logic [1:0] req_stalled;
  logic [$bits(rec_op_e)+JOB_W+DIE_W+BLOCK_W+$bits(eu_record_t)-1:0] server_word;
  logic [$bits(rec_op_e)+JOB_W+DIE_W+BLOCK_W+$bits(eu_record_t)-1:0] stalled_word;
  logic [1:0][$bits(rec_op_e)+JOB_W+DIE_W+BLOCK_W+$bits(eu_record_t)-1:0] req_word;
  logic [1:0][$bits(rec_op_e)+JOB_W+DIE_W+BLOCK_W+$bits(eu_record_t)-1:0] req_stalled_word;

  eu_rec_if first ();
  eu_rec_if second ();
  eu_rec_if server ();

  `EU_FORMAL_RESET

  eu_rec_arb u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .first (first),
      .second(second),
      .server(server)
  );

  // ---------------------------------------------------------------------------
  // Clients and server from the free inputs
  // ---------------------------------------------------------------------------
  assign first.req_valid = req_valid[0];
  assign first.req_op = req_op[0];
  assign first.req_id = req_id[0];
  assign first.req_die = req_die[0];
  assign first.req_block = req_block[0];
  assign first.req_record = req_record[0];
  assign second.req_valid = req_valid[1];
  assign second.req_op = req_op[1];
  assign second.req_id = req_id[1];
  assign second.req_die = req_die[1];
  assign second.req_block = req_block[1];
  assign second.req_record = req_record[1];
  assign server.req_ready = server_ready;
  assign server.rsp_valid = server_rsp_valid;
  assign server.rsp_id = server_rsp_id;
  assign server.rsp_op = server_rsp_op;
  assign server.rsp_record = '0;
  assign server.rsp_err = 1'b0;

  assign req_ready = {second.req_ready, first.req_ready};
  assign rsp_valid = {second.rsp_valid, first.rsp_valid};
  assign rsp_id = {second.rsp_id, first.rsp_id};
  assign rsp_op = {second.rsp_op, first.rsp_op};
  assign req_fire = req_valid & req_ready;

  assign server_word = {
    server.req_op, server.req_id, server.req_die, server.req_block, server.req_record
  };
  for (genvar c = 0; c < 2; c++) begin : g_word
    assign req_word[c] = {req_op[c], req_id[c], req_die[c], req_block[c], req_record[c]};
  end

  // Answers owed as the server sees them, by the route bit of each id
  assign route_fire[0] = server.req_valid && server_ready && !server.req_id[ROUTE_BIT];
  assign route_fire[1] = server.req_valid && server_ready && server.req_id[ROUTE_BIT];
  assign route_rsp[0]  = server_rsp_valid && !server_rsp_id[ROUTE_BIT];
  assign route_rsp[1]  = server_rsp_valid && server_rsp_id[ROUTE_BIT];
  assign route_rsp_op  = {server_rsp_op, server_rsp_op};

  eu_rec_arb_track u_server_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(route_fire),
      .req_fire (route_fire),
      .req_op   ({server.req_op, server.req_op}),
      .rsp_valid(route_rsp),
      .rsp_op   (route_rsp_op),
      .rsp_owed (server_owed),
      .waits    (server_waits)
  );

  `EU_FORMAL_STALL(server_stalled, stalled_word, server.req_valid, server_ready, server_word)
  `EU_FORMAL_STALL(req_stalled, req_stalled_word, req_valid, req_ready, req_word)

  // ---------------------------------------------------------------------------
  // Words of each client between its handshake and the server handshake
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        held[c] <= held[c] + 3'(req_fire[c]) - 3'(route_fire[c]);
      end
    end
  end

  // One word, chosen by the free inputs, with the words of its own client
  // ahead of it and the words of the other client handed over before it, the
  // first client's counting as the earlier in one cycle. Its operation and
  // id are compared, the other fields travel beside them.
  assign server_plain = {server.req_op, server.req_id[ROUTE_BIT-1:0]};
  assign at_server = tracking && (ahead == '0) && route_fire[track_client];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      track_client <= 1'b0;
      ahead        <= '0;
      earlier      <= '0;
    end else if (tracking) begin
      if (at_server) begin
        tracking <= 1'b0;
      end else if (route_fire[track_client]) begin
        ahead <= ahead - 1'b1;
      end
      if (route_fire[!track_client] && (earlier != '0)) begin
        earlier <= earlier - 1'b1;
      end
    end else if (pick && req_fire[pick_client]) begin
      tracking <= 1'b1;
      track_client <= pick_client;
      ahead <= held[pick_client] - 3'(route_fire[pick_client]);
      earlier <= held[!pick_client] - 3'(route_fire[!pick_client]) + 3'(pick_client && req_fire[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && pick && req_fire[pick_client]) begin
      track_word <= {req_op[pick_client], req_id[pick_client][ROUTE_BIT-1:0]};
    end
  end

  // Server handshakes and responses of the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_rsp_valid  <= 1'b0;
      last_route_fire <= '0;
    end else begin
      last_rsp_valid  <= server_rsp_valid;
      last_route_fire <= route_fire;
    end
    last_rsp_id <= server_rsp_id;
    last_rsp_op <= server_rsp_op;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A client holds its request and keeps the route bit of its id at zero, and
  // the server answers only operations it took and owes.
  always_comb begin
    if (!rst_n) begin
      assume (!server_rsp_valid);
    end
    for (int c = 0; c < 2; c++) begin
      if (req_valid[c]) begin
        assume (!req_id[c][ROUTE_BIT]);
      end
      if (req_stalled[c]) begin
        assume (req_valid[c] && req_word[c] == req_stalled_word[c]);
      end
    end
    if (server_rsp_valid) begin
      assume (server_owed[server_rsp_id[ROUTE_BIT]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_held_first : assert (held[0] <= 3'd3);
      a_held_second : assert (held[1] <= 3'd3);
      a_held_total : assert ({1'b0, held[0]} + {1'b0, held[1]} <= 4'd5);
      a_tracked_word : assert (!at_server || server_plain == track_word);
      a_tracked_older : assert (!at_server || earlier == '0);
      a_younger_after : assert (!(tracking && route_fire[!track_client] && earlier == '0));
      a_server_stable :
      assert (!server_stalled || (server.req_valid && server_word == stalled_word));
      a_rsp_one_client : assert (!(rsp_valid[0] && rsp_valid[1]));
      a_rsp_routed :
      assert (!last_rsp_valid ||
                             (rsp_valid[last_rsp_id[ROUTE_BIT]] &&
                              rsp_id[last_rsp_id[ROUTE_BIT]] ==
                              {1'b0, last_rsp_id[ROUTE_BIT-1:0]} &&
                              rsp_op[last_rsp_id[ROUTE_BIT]] == last_rsp_op));
      a_rsp_from_server : assert (rsp_valid == '0 || last_rsp_valid);
      a_taken_reported : assert ({second.req_taken, first.req_taken} == last_route_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_order_wait : cover (at_server && track_client && held[0] != '0);
      c_behind_three : cover (tracking && earlier == 3'd3);
      c_full_both : cover (held[0] == 3'd3 && held[1] == 3'd2);
      c_stall_both : cover (server_stalled && req_valid == 2'b11 && last_rsp_valid);
    end
  end

endmodule
