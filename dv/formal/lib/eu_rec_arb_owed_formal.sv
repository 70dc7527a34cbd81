// =============================================================================
// eu_rec_arb_owed_formal.sv : eu_rec_arb answers owed, proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_rec_arb_owed_formal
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
    input rec_op_e                             server_rsp_op
);

  localparam int ROUTE_BIT = JOB_W - 1;
  localparam int OWED_W = JOB_W + 2;
  localparam int SUM_W = OWED_W + 3;
  localparam int OP_W = $bits(rec_op_e);
  localparam int WORD_W = OP_W + JOB_W + DIE_W + BLOCK_W + $bits(eu_record_t);

  logic    [1:0]                        req_ready;
  logic    [1:0]                        req_fire;
  logic    [1:0]                        rsp_valid;
  logic    [1:0][ JOB_W-1:0]            rsp_id;
  rec_op_e [1:0]                        rsp_op;
  logic    [1:0]                        rsp_owed;
  logic    [1:0]                        server_owed;
  logic    [1:0]                        route_fire;
  logic    [1:0]                        route_rsp;
  logic    [1:0][       1:0]            client_waits;
  logic    [1:0][       1:0]            server_waits;
  logic    [1:0]                        req_stalled;
  logic    [1:0][WORD_W-1:0]            req_word;
  logic    [1:0][WORD_W-1:0]            req_stalled_word;

  // Words between the two counts
  logic    [1:0]                        head_valid;
  rec_op_e [1:0]                        head_op;
  logic    [1:0]                        skid_valid;
  rec_op_e [1:0]                        skid_op;
  logic                                 request_valid;
  logic                                 request_client;
  rec_op_e                              request_op;
  logic    [1:0]                        answer_valid;
  rec_op_e                              answer_op;
  logic    [1:0][       1:0][SUM_W-1:0] pending;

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

  function automatic logic answered(rec_op_e op);
    return (op == REC_LOOKUP) || (op == REC_FW_READ) || (op == REC_FLUSH);
  endfunction

  function automatic int kind(rec_op_e op);
    return (op == REC_FLUSH) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clients and server from the free inputs
  // ---------------------------------------------------------------------------
  assign first.req_valid   = req_valid[0];
  assign first.req_op      = req_op[0];
  assign first.req_id      = req_id[0];
  assign first.req_die     = req_die[0];
  assign first.req_block   = req_block[0];
  assign first.req_record  = req_record[0];
  assign second.req_valid  = req_valid[1];
  assign second.req_op     = req_op[1];
  assign second.req_id     = req_id[1];
  assign second.req_die    = req_die[1];
  assign second.req_block  = req_block[1];
  assign second.req_record = req_record[1];
  assign server.req_ready  = server_ready;
  assign server.rsp_valid  = server_rsp_valid;
  assign server.rsp_id     = server_rsp_id;
  assign server.rsp_op     = server_rsp_op;
  assign server.rsp_record = '0;
  assign server.rsp_err    = 1'b0;

  assign req_ready         = {second.req_ready, first.req_ready};
  assign rsp_valid         = {second.rsp_valid, first.rsp_valid};
  assign rsp_id            = {second.rsp_id, first.rsp_id};
  assign rsp_op            = {second.rsp_op, first.rsp_op};
  assign req_fire          = req_valid & req_ready;

  for (genvar c = 0; c < 2; c++) begin : g_word
    assign req_word[c] = {req_op[c], req_id[c], req_die[c], req_block[c], req_record[c]};
  end

  `EU_FORMAL_STALL(req_stalled, req_stalled_word, req_valid, req_ready, req_word)

  // ---------------------------------------------------------------------------
  // Answers owed at the clients and at the server
  // ---------------------------------------------------------------------------
  eu_rec_arb_track u_client_track (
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

  assign route_fire[0] = server.req_valid && server_ready && !server.req_id[ROUTE_BIT];
  assign route_fire[1] = server.req_valid && server_ready && server.req_id[ROUTE_BIT];
  assign route_rsp[0]  = server_rsp_valid && !server_rsp_id[ROUTE_BIT];
  assign route_rsp[1]  = server_rsp_valid && server_rsp_id[ROUTE_BIT];

  eu_rec_arb_track u_server_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(route_fire),
      .req_fire (route_fire),
      .req_op   ({server.req_op, server.req_op}),
      .rsp_valid(route_rsp),
      .rsp_op   ({server_rsp_op, server_rsp_op}),
      .rsp_owed (server_owed),
      .waits    (server_waits)
  );

  // ---------------------------------------------------------------------------
  // Answered words held in the slices, the request register and the response
  // register, by client and kind
  // ---------------------------------------------------------------------------
  assign head_valid[0]  = u_dut.u_clients.g_port[0].u_slice.out_valid;
  assign head_valid[1]  = u_dut.u_clients.g_port[1].u_slice.out_valid;
  assign head_op[0]     = rec_op_e'(u_dut.u_clients.g_port[0].u_slice.out_data[WORD_W-1-:OP_W]);
  assign head_op[1]     = rec_op_e'(u_dut.u_clients.g_port[1].u_slice.out_data[WORD_W-1-:OP_W]);
  assign skid_valid[0]  = u_dut.u_clients.g_port[0].u_slice.skid_valid;
  assign skid_valid[1]  = u_dut.u_clients.g_port[1].u_slice.skid_valid;
  assign skid_op[0]     = rec_op_e'(u_dut.u_clients.g_port[0].u_slice.skid_data[WORD_W-1-:OP_W]);
  assign skid_op[1]     = rec_op_e'(u_dut.u_clients.g_port[1].u_slice.skid_data[WORD_W-1-:OP_W]);
  assign request_valid  = u_dut.request_valid;
  assign request_client = u_dut.request.id[ROUTE_BIT];
  assign request_op     = u_dut.request.op;
  assign answer_valid   = u_dut.answer_valid;
  assign answer_op      = u_dut.answer_op;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < 2; k++) begin
        pending[c][k] = SUM_W'(head_valid[c] && answered(head_op[c]) && (kind(head_op[c]) == k)) +
            SUM_W'(skid_valid[c] && answered(skid_op[c]) && (kind(skid_op[c]) == k)) +
            SUM_W'(request_valid && (request_client == c) && answered(request_op) &&
                   (kind(request_op) == k)) + SUM_W'(answer_valid[c] && (kind(answer_op) == k));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A client holds its request and keeps the route bit of its id at zero, the
  // server answers only operations it took and owes, and a client never asks
  // for an answer while its count of that kind is full. Without the last rule
  // the counts wrap after 2^OWED_W unanswered requests and no longer agree.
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
      if (req_valid[c] && answered(req_op[c])) begin
        assume (u_client_track.owed[c][kind(req_op[c])] != '1);
      end
    end
    if (server_rsp_valid) begin
      assume (server_owed[server_rsp_id[ROUTE_BIT]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Strengthening invariant: each count at a client is the count at the
  // server plus the answered words on their way between the two, without wrap
  for (genvar c = 0; c < 2; c++) begin : g_client
    for (genvar k = 0; k < 2; k++) begin : g_kind
      always_comb begin
        if (started && rst_n) begin
          a_owed_sum :
          assert (SUM_W'(u_client_track.owed[c][k]) ==
                  SUM_W'(u_server_track.owed[c][k]) + pending[c][k]);
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        a_answer_answered : assert (!answer_valid[c] || answered(answer_op));
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_rsp_owed_first : assert (!rsp_valid[0] || rsp_owed[0]);
      a_rsp_owed_second : assert (!rsp_valid[1] || rsp_owed[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_owed_full_path : cover (pending[1][0] == SUM_W'(4) && rsp_valid[1]);
      c_flush_both : cover (rsp_valid[0] && rsp_op[0] == REC_FLUSH && pending[1][1] != '0);
      c_owed_many : cover (u_client_track.owed[0][0] == OWED_W'(6) && rsp_valid[0]);
    end
  end

endmodule
