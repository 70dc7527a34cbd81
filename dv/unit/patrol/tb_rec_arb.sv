// =============================================================================
// tb_rec_arb.sv : eu_rec_arb with two random clients
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_rec_arb #(
    parameter int unsigned SEED = 3
);
  import eu_pkg::*;

  localparam int CYCLES = 40_000;
  localparam int DRAIN_CYCLES = 500;
  localparam int PRINT_MAX = 20;
  localparam int OWED_MAX = 6;
  localparam int ROUTE_BIT = JOB_W - 1;

  typedef struct {
    logic [JOB_W-1:0] id;
    rec_op_e          op;
    eu_record_t       record;
    longint           due;
  } answer_t;

  typedef struct {
    rec_op_e            op;
    logic [JOB_W-1:0]   id;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    eu_record_t         record;
    longint             cycle;
  } sent_t;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  longint      cycle;
  int          passed;
  int          failed;
  int          printed;
  int unsigned rng;
  int          request_pct[2];
  int          ready_pct;
  bit          ending;

  eu_rec_if client[2] ();
  eu_rec_if server ();

  eu_rec_arb u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .first (client[0]),
      .second(client[1]),
      .server(server)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  function automatic int rand_below(int limit);
    return int'(next_rand() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < PRINT_MAX) begin
        $display("FAIL cycle %0d: %s", cycle, what);
        printed++;
      end
    end
  endtask

  function automatic bit answered(rec_op_e op);
    return (op == REC_LOOKUP) || (op == REC_FW_READ) || (op == REC_FLUSH);
  endfunction

  function automatic eu_record_t image(rec_op_e op, logic [DIE_W-1:0] die,
                                       logic [BLOCK_W-1:0] block);
    return (op == REC_FLUSH) ? '0 : eu_record_t'(32'h9e37_79b9 * {10'd0, die, block});
  endfunction

  `EU_UNIT_CLOCK(clk)

  // ---------------------------------------------------------------------------
  // Client state, indexed by client
  // ---------------------------------------------------------------------------
  logic       [1:0]              req_valid;
  rec_op_e    [1:0]              req_op;
  logic       [1:0][  JOB_W-1:0] req_id;
  logic       [1:0][  DIE_W-1:0] req_die;
  logic       [1:0][BLOCK_W-1:0] req_block;
  eu_record_t [1:0]              req_record;
  logic       [1:0]              req_ready;
  logic       [1:0]              rsp_valid;
  logic       [1:0][  JOB_W-1:0] rsp_id;
  rec_op_e    [1:0]              rsp_op;
  eu_record_t [1:0]              rsp_record;
  logic       [1:0]              rsp_err;

  answer_t                       owed        [2] [$];
  sent_t                         sent        [2] [$];
  int                            both_taken;
  answer_t                       answers     [$];
  int                            fires       [2];
  int                            both_cycles;

  for (genvar c = 0; c < 2; c++) begin : g_client
    assign client[c].req_valid  = req_valid[c];
    assign client[c].req_op     = req_op[c];
    assign client[c].req_id     = req_id[c];
    assign client[c].req_die    = req_die[c];
    assign client[c].req_block  = req_block[c];
    assign client[c].req_record = req_record[c];
    assign req_ready[c]         = client[c].req_ready;
    assign rsp_valid[c]         = client[c].rsp_valid;
    assign rsp_id[c]            = client[c].rsp_id;
    assign rsp_op[c]            = client[c].rsp_op;
    assign rsp_record[c]        = client[c].rsp_record;
    assign rsp_err[c]           = client[c].rsp_err;
  end

  // ---------------------------------------------------------------------------
  // Clients and server
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (!rst_n) begin
        req_valid         <= '0;
        server.req_ready  <= 1'b0;
        server.rsp_valid  <= 1'b0;
        server.rsp_id     <= '0;
        server.rsp_op     <= REC_LOOKUP;
        server.rsp_record <= '0;
        server.rsp_err    <= 1'b0;
      end else begin
        both_cycles += int'(req_valid == 2'b11);

        // The server takes the oldest word handed over by either client, the
        // first client's being the earlier of one cycle
        if (server.req_valid && server.req_ready) begin
          int    c;
          sent_t oldest;
          int    from;
          c = int'(server.req_id[ROUTE_BIT]);
          if (sent[0].size() == 0 && sent[1].size() == 0) begin
            check(0, "server took a request no client handed over");
          end else begin
            if (sent[0].size() == 0) from = 1;
            else if (sent[1].size() == 0) from = 0;
            else from = (sent[1][0].cycle < sent[0][0].cycle) ? 1 : 0;
            oldest = sent[from].pop_front();
            check(c == from, $sformatf(
                  "server took client %0d ahead of the older request of client %0d", c, from));
            check(
                (server.req_op == oldest.op) && (server.req_die == oldest.die) &&
                  (server.req_block == oldest.block) && (server.req_record == oldest.record) &&
                  (server.req_id[ROUTE_BIT-1:0] == oldest.id[ROUTE_BIT-1:0]),
                $sformatf("server request differs from client %0d", from));
          end
          if (answered(server.req_op)) begin
            answers.push_back('{id: server.req_id, op: server.req_op,
                              record: image(server.req_op, server.req_die, server.req_block),
                              due: cycle + 2 + longint'(rand_below(30))});
          end
        end
        server.req_ready <= chance(ready_pct);

        // Answers in any order
        server.rsp_valid <= 1'b0;
        if (answers.size() != 0) begin
          int pick;
          pick = rand_below(answers.size());
          if (answers[pick].due <= cycle) begin
            server.rsp_valid  <= 1'b1;
            server.rsp_id     <= answers[pick].id;
            server.rsp_op     <= answers[pick].op;
            server.rsp_record <= answers[pick].record;
            server.rsp_err    <= answers[pick].id[1];
            answers.delete(pick);
          end
        end

        for (int c = 0; c < 2; c++) begin
          // Answers to this client
          if (rsp_valid[c]) begin
            int found;
            found = -1;
            foreach (owed[c][i]) begin
              if ((found < 0) && (owed[c][i].id == rsp_id[c]) && (owed[c][i].op == rsp_op[c])) begin
                found = i;
              end
            end
            check(found >= 0, $sformatf(
                  "client %0d answer id %0d op %0d not owed", c, rsp_id[c], rsp_op[c]));
            if (found >= 0) begin
              check(
                  (rsp_record[c] == owed[c][found].record) && (rsp_err[c] == owed[c][found].id[1]),
                  $sformatf("client %0d answer contents", c));
              owed[c].delete(found);
            end
          end

          // Requests held until taken
          if (req_valid[c] && req_ready[c]) begin
            fires[c]++;
            sent[c].push_back('{op: req_op[c], id: req_id[c], die: req_die[c],
                              block: req_block[c], record: req_record[c], cycle: cycle});
            both_taken += int'(c == 1 && req_valid[0] && req_ready[0]);
            if (answered(req_op[c])) begin
              owed[c].push_back('{id: req_id[c], op: req_op[c],
                                record: image(req_op[c], req_die[c], req_block[c]), due: 0});
            end
            req_valid[c] <= 1'b0;
          end
          if ((!req_valid[c] || req_ready[c]) && !ending && (owed[c].size() < OWED_MAX) && chance(
                  request_pct[c]
              )) begin
            logic [JOB_W-1:0] id;
            bit               clash;
            id    = JOB_W'(rand_below(128));
            clash = 1'b0;
            foreach (owed[c][i]) begin
              clash |= (owed[c][i].id == id);
            end
            if (!clash) begin
              req_valid[c]  <= 1'b1;
              req_op[c]     <= rec_op_e'(rand_below(7));
              req_id[c]     <= id;
              req_die[c]    <= DIE_W'(next_rand());
              req_block[c]  <= BLOCK_W'(next_rand());
              req_record[c] <= eu_record_t'(next_rand());
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    rng         = SEED;
    passed      = 0;
    failed      = 0;
    printed     = 0;
    cycle       = 0;
    fires       = '{0, 0};
    both_cycles = 0;
    both_taken  = 0;
    ending      = 1'b0;
    request_pct = '{30, 30};
    ready_pct   = 50;
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Light, then both clients always asking, then one-sided
    repeat (CYCLES / 4) @(posedge clk);
    request_pct = '{100, 100};
    ready_pct   = 70;
    repeat (CYCLES / 4) @(posedge clk);
    request_pct = '{90, 10};
    ready_pct   = 30;
    repeat (CYCLES / 4) @(posedge clk);
    request_pct = '{10, 90};
    repeat (CYCLES / 4) @(posedge clk);

    // Drain
    ending = 1'b1;
    ready_pct = 100;
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(owed[0].size() == 0 && owed[1].size() == 0, $sformatf(
          "answers missing: %0d first, %0d second", owed[0].size(), owed[1].size()));
    check(req_valid == 2'b00, "request still waiting");
    check(sent[0].size() == 0 && sent[1].size() == 0, "request held in the arbiter");
    check(both_taken > 0, "no cycle with a handshake of both clients");
    check((fires[0] > 1000) && (fires[1] > 1000), "a client was hardly served");
    $display("requests %0d first, %0d second, %0d cycles with both asking, %0d with both taken",
             fires[0], fires[1], both_cycles, both_taken);
    `EU_UNIT_SUMMARY("tb_rec_arb", passed, failed)
  end

endmodule
