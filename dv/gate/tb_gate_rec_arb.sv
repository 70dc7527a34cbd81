// =============================================================================
// tb_gate_rec_arb.sv : eu_rec_arb netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_rec_arb;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 10;
  localparam int BUSY_CYCLES = 200;
  localparam int ROUTE_BIT = JOB_W - 1;
  localparam int WATCHDOG = 2_000;

  `include "eu_gate_unit.svh"

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  // Client requests and responses, index 0 for first and 1 for second
  logic        [        1:0] req_valid;
  logic        [        1:0] req_ready;
  logic        [        1:0] req_taken;
  rec_op_e                   req_op         [2];
  logic        [  JOB_W-1:0] req_id         [2];
  logic        [  DIE_W-1:0] req_die        [2];
  logic        [BLOCK_W-1:0] req_block      [2];
  eu_record_t                req_record     [2];
  logic        [        1:0] rsp_valid;
  logic        [  JOB_W-1:0] rsp_id         [2];
  rec_op_e                   rsp_op         [2];
  eu_record_t                rsp_record     [2];
  logic        [        1:0] rsp_err;

  logic                      srv_req_valid;
  logic                      srv_req_ready;
  rec_op_e                   srv_req_op;
  logic        [  JOB_W-1:0] srv_req_id;
  logic        [  DIE_W-1:0] srv_req_die;
  logic        [BLOCK_W-1:0] srv_req_block;
  eu_record_t                srv_req_record;
  logic                      srv_rsp_valid;
  logic        [  JOB_W-1:0] srv_rsp_id;
  rec_op_e                   srv_rsp_op;
  eu_record_t                srv_rsp_record;
  logic                      srv_rsp_err;

  int unsigned               rng;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_rec_arb u_rec_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .\first.req_valid   (req_valid[0]),
      .\first.req_ready   (req_ready[0]),
      .\first.req_taken   (req_taken[0]),
      .\first.req_op      (req_op[0]),
      .\first.req_id      (req_id[0]),
      .\first.req_die     (req_die[0]),
      .\first.req_block   (req_block[0]),
      .\first.req_record  (req_record[0]),
      .\first.rsp_valid   (rsp_valid[0]),
      .\first.rsp_id      (rsp_id[0]),
      .\first.rsp_op      (rsp_op[0]),
      .\first.rsp_record  (rsp_record[0]),
      .\first.rsp_err     (rsp_err[0]),
      .\second.req_valid  (req_valid[1]),
      .\second.req_ready  (req_ready[1]),
      .\second.req_taken  (req_taken[1]),
      .\second.req_op     (req_op[1]),
      .\second.req_id     (req_id[1]),
      .\second.req_die    (req_die[1]),
      .\second.req_block  (req_block[1]),
      .\second.req_record (req_record[1]),
      .\second.rsp_valid  (rsp_valid[1]),
      .\second.rsp_id     (rsp_id[1]),
      .\second.rsp_op     (rsp_op[1]),
      .\second.rsp_record (rsp_record[1]),
      .\second.rsp_err    (rsp_err[1]),
      .\server.req_valid  (srv_req_valid),
      .\server.req_ready  (srv_req_ready),
      .\server.req_op     (srv_req_op),
      .\server.req_id     (srv_req_id),
      .\server.req_die    (srv_req_die),
      .\server.req_block  (srv_req_block),
      .\server.req_record (srv_req_record),
      .\server.rsp_valid  (srv_rsp_valid),
      .\server.rsp_id     (srv_rsp_id),
      .\server.rsp_op     (srv_rsp_op),
      .\server.rsp_record (srv_rsp_record),
      .\server.rsp_err    (srv_rsp_err)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  task automatic check_known(input string phase);
    check_x(!$isunknown(srv_req_valid) && !$isunknown(req_ready) && !$isunknown(req_taken) &&
            !$isunknown(rsp_valid), $sformatf(
            "%s: server valid %b, client readies %b, taken %b, response valids %b", phase,
            srv_req_valid, req_ready, req_taken, rsp_valid));
  endtask

  // Payload of a client request, tagged with its client and a count
  task automatic drive_request(input int client, input int count);
    req_op[client]     <= (client == 0) ? REC_FW_READ : REC_SET_PATROL;
    req_id[client]     <= JOB_W'(count % (1 << ROUTE_BIT));
    req_die[client]    <= DIE_W'(client * 32 + count % 32);
    req_block[client]  <= BLOCK_W'(client * 16'h8000 + count);
    req_record[client] <= eu_record_t'(next_rand());
  endtask

  // ---------------------------------------------------------------------------
  // Request and response rules
  // ---------------------------------------------------------------------------
  // Client handshakes in order, the first client's ahead in a shared cycle
  localparam int ORDER_DEPTH = 16;

  bit                     shown_before;
  logic       [JOB_W-1:0] shown_id;
  int                     served          [          2];
  int                     count           [          2];
  int                     order_client    [ORDER_DEPTH];
  int                     order_count     [ORDER_DEPTH];
  eu_record_t             order_record    [ORDER_DEPTH];
  int                     order_head;
  int                     order_tail;
  bit                     last_rsp_valid;
  logic       [JOB_W-1:0] last_rsp_id;
  rec_op_e                last_rsp_op;
  eu_record_t             last_rsp_record;
  logic                   last_rsp_err;

  always @(posedge clk) begin
    if (watch) begin
      // The server shows the oldest request handed over, whole
      if (srv_req_valid === 1'b1) begin
        int client;
        int number;
        client = order_client[order_head%ORDER_DEPTH];
        number = order_count[order_head%ORDER_DEPTH];
        check(order_head != order_tail, "server request with none handed over");
        check(
            (srv_req_id[ROUTE_BIT] == client) &&
              (srv_req_op == ((client == 0) ? REC_FW_READ : REC_SET_PATROL)) &&
              (srv_req_id[ROUTE_BIT-1:0] == JOB_W'(number % (1 << ROUTE_BIT))) &&
              (srv_req_die == DIE_W'(client * 32 + number % 32)) &&
              (srv_req_block == BLOCK_W'(client * 16'h8000 + number)) &&
              (srv_req_record == order_record[order_head % ORDER_DEPTH]),
            $sformatf("server request is not request %0d of client %0d", number, client));
        if (shown_before) begin
          check(srv_req_id == shown_id, "a request shown and not taken changed");
        end
        if (srv_req_ready) begin
          served[client] = served[client] + 1;
          order_head = order_head + 1;
        end
      end
      shown_before = (srv_req_valid === 1'b1) && !srv_req_ready;
      shown_id     = srv_req_id;

      // Client handshakes join the order, and each client shows its next
      for (int c = 0; c < 2; c++) begin
        if (req_valid[c] && (req_ready[c] === 1'b1)) begin
          order_client[order_tail%ORDER_DEPTH] = c;
          order_count[order_tail%ORDER_DEPTH] = count[c];
          order_record[order_tail%ORDER_DEPTH] = req_record[c];
          order_tail = order_tail + 1;
          count[c] = count[c] + 1;
          drive_request(c, count[c]);
        end
      end
      check(order_tail - order_head <= 5, "more than five requests held");

      // Responses of the cycle before go by the route bit, with that bit cleared
      if (last_rsp_valid) begin
        int target;
        target = last_rsp_id[ROUTE_BIT];
        check((rsp_valid[target] === 1'b1) && (rsp_valid[1-target] === 1'b0), $sformatf(
              "response with id %h reached clients %b", last_rsp_id, rsp_valid));
        check(
            (rsp_id[target] == {1'b0, last_rsp_id[ROUTE_BIT-1:0]}) &&
              (rsp_op[target] == last_rsp_op) && (rsp_record[target] == last_rsp_record) &&
              (rsp_err[target] == last_rsp_err),
            "response fields");
      end else begin
        check(rsp_valid === 2'b00, "response valid without a server response");
      end
      last_rsp_valid  = srv_rsp_valid;
      last_rsp_id     = srv_rsp_id;
      last_rsp_op     = srv_rsp_op;
      last_rsp_record = srv_rsp_record;
      last_rsp_err    = srv_rsp_err;

      srv_req_ready  <= (next_rand() % 100) < 60;
      srv_rsp_valid  <= (next_rand() % 100) < 40;
      srv_rsp_id     <= JOB_W'(next_rand());
      srv_rsp_op     <= rec_op_e'(next_rand() % 7);
      srv_rsp_record <= eu_record_t'(next_rand());
      srv_rsp_err    <= next_rand() % 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    req_valid      = 'x;
    srv_req_ready  = 1'bx;
    srv_rsp_valid  = 1'bx;
    srv_rsp_id     = 'x;
    srv_rsp_op     = rec_op_e'('x);
    srv_rsp_record = 'x;
    srv_rsp_err    = 1'bx;
  endtask

  task automatic drive_reset();
    req_valid     <= '0;
    srv_req_ready <= 1'b0;
    srv_rsp_valid <= 1'b0;
    for (int c = 0; c < 2; c++) begin
      drive_request(c, 0);
    end
  endtask

  task automatic check_idle();
    check((srv_req_valid === 1'b0) && (rsp_valid === 2'b00), "valid after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int served_start;
    rng            = 1;
    shown_before   = 1'b0;
    order_head     = 0;
    order_tail     = 0;
    last_rsp_valid = 1'b0;
    for (int c = 0; c < 2; c++) begin
      served[c] = 0;
      count[c]  = 0;
    end

    reset();
    idle_after_reset();

    // Both clients always requesting, then one at a time
    req_valid <= 2'b11;
    watch     <= 1'b1;
    repeat (BUSY_CYCLES) @(posedge clk);
    check((served[0] > 10) && (served[1] > 10), $sformatf("served %0d and %0d", served[0], served[1]
          ));
    for (int c = 0; c < 2; c++) begin
      served_start = served[c];
      @(posedge clk);
      // The other client keeps its request until a handshake takes it
      while (req_ready[1-c] !== 1'b1) @(posedge clk);
      req_valid <= 2'b01 << c;
      repeat (BUSY_CYCLES / 2) @(posedge clk);
      check(served[c] > served_start + 10, $sformatf(
            "client %0d alone served %0d", c, served[c] - served_start));
    end

    $display("served %0d and %0d", served[0], served[1]);
    finish_bench();
  end

endmodule
