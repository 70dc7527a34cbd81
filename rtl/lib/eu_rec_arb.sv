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
  localparam int WORD_W = $bits(rec_op_e) + JOB_W + DIE_W + BLOCK_W + $bits(eu_record_t);

  typedef struct packed {
    rec_op_e            op;
    logic [JOB_W-1:0]   id;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    eu_record_t         record;
  } word_t;

  logic       [      1:0]             client_valid;
  logic       [      1:0]             client_ready;
  logic       [      1:0][WORD_W-1:0] client_word;
  logic       [      1:0]             head_valid;
  logic       [      1:0]             head_ready;
  logic       [      1:0][WORD_W-1:0] head_word;
  logic                               grant_second;
  word_t                              granted;
  logic                               load;
  logic                               take;

  logic                               request_valid;
  word_t                              request;
  logic       [      1:0]             taken;

  logic       [      1:0]             answer_valid;
  logic       [JOB_W-2:0]             answer_id;
  rec_op_e                            answer_op;
  eu_record_t                         answer_record;
  logic                               answer_err;

  // Both heads valid means exactly one is behind, so one count decides
  // verilator lint_off UNUSEDSIGNAL
  logic       [      1:0][       1:0] behind;
  logic                               id_unused;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Client slices
  // ---------------------------------------------------------------------------
  assign client_valid = {second.req_valid, first.req_valid};
  assign client_word[0] = {
    first.req_op, first.req_id, first.req_die, first.req_block, first.req_record
  };
  assign client_word[1] = {
    second.req_op, second.req_id, second.req_die, second.req_block, second.req_record
  };

  eu_slice_pair #(
      .WIDTH(WORD_W)
  ) u_clients (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (client_valid),
      .in_ready (client_ready),
      .in_data  (client_word),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_word),
      .behind   (behind)
  );

  assign first.req_ready  = client_ready[0];
  assign second.req_ready = client_ready[1];
  assign id_unused        = first.req_id[ROUTE_BIT] || second.req_id[ROUTE_BIT];

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // The slices order the two heads, the first client counting as the earlier
  // in a cycle in which both hand over, so the older head is always granted
  // and requests reach the server in the order of the client handshakes.
  assign grant_second     = head_valid[1] && (!head_valid[0] || (behind[0] != '0));
  assign granted          = word_t'(head_word[grant_second]);
  assign load             = !request_valid || server.req_ready;
  assign take             = load && (head_valid != '0);
  assign head_ready[0]    = take && !grant_second;
  assign head_ready[1]    = take && grant_second;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (load) begin
      request_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      request    <= granted;
      request.id <= {grant_second, granted.id[ROUTE_BIT-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Taken reports
  // ---------------------------------------------------------------------------
  // A client request counts as taken only once the server has it, so that a
  // firmware write ends behind every word still held here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      taken[0] <= request_valid && server.req_ready && !request.id[ROUTE_BIT];
      taken[1] <= request_valid && server.req_ready && request.id[ROUTE_BIT];
    end
  end

  assign first.req_taken  = taken[0];
  assign second.req_taken = taken[1];

  assign server.req_valid  = request_valid;
  assign server.req_op     = request.op;
  assign server.req_id     = request.id;
  assign server.req_die    = request.die;
  assign server.req_block  = request.block;
  assign server.req_record = request.record;

  // ---------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= '0;
    end else begin
      answer_valid[0] <= server.rsp_valid && !server.rsp_id[ROUTE_BIT];
      answer_valid[1] <= server.rsp_valid && server.rsp_id[ROUTE_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (server.rsp_valid) begin
      answer_id     <= server.rsp_id[ROUTE_BIT-1:0];
      answer_op     <= server.rsp_op;
      answer_record <= server.rsp_record;
      answer_err    <= server.rsp_err;
    end
  end

  always_comb begin
    first.rsp_valid   = answer_valid[0];
    first.rsp_id      = {1'b0, answer_id};
    first.rsp_op      = answer_op;
    first.rsp_record  = answer_record;
    first.rsp_err     = answer_err;
    second.rsp_valid  = answer_valid[1];
    second.rsp_id     = {1'b0, answer_id};
    second.rsp_op     = answer_op;
    second.rsp_record = answer_record;
    second.rsp_err    = answer_err;
  end

endmodule
