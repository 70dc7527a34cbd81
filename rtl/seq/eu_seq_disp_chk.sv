// =============================================================================
// eu_seq_disp_chk.sv : eu_seq_disp order and drops
// =============================================================================

module eu_seq_disp_chk
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int WIDTH    = 16,
    parameter int DEPTH    = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [       NUM_JOBS-1:0] ended_jobs,
    input logic [          WIDTH-1:0] head_data,
    input logic                       head_pop,
    input logic                       drop_req,
    input logic                       drop_take,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int QUEUE_LIMIT = DEPTH + 2;
  localparam int QUEUE_W = $clog2(QUEUE_LIMIT + 2);
  localparam int OUT_W = $clog2(1 + 2);

  logic               head_ended;
  logic               kept;
  logic [QUEUE_W-1:0] queue_held;
  logic [  OUT_W-1:0] out_held;

  assign head_ended = ended_jobs[head_data[WIDTH-JOB_W+:JOB_IDX_W]];
  assign kept       = head_pop && !drop_req;

  // Queue to head, then head to decoder
  eu_order_chk #(
      .WIDTH(WIDTH),
      .LIMIT(QUEUE_LIMIT)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (in_valid && in_ready),
      .in_data (in_data),
      .pop     (head_pop),
      .out_data(head_data),
      .held    (queue_held)
  );

  eu_order_chk #(
      .WIDTH(WIDTH),
      .LIMIT(1)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (kept),
      .in_data (head_data),
      .pop     (out_valid && out_ready),
      .out_data(out_data),
      .held    (out_held)
  );

  a_count_within :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(queue_held));

  a_drop_asked :
  assert property (@(posedge clk) disable iff (!rst_n) drop_take |-> drop_req);

  a_drop_ended :
  assert property (@(posedge clk) disable iff (!rst_n) drop_req |-> head_ended);

  a_live_kept :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_ended == drop_req);

  a_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop && drop_req |-> drop_take);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (out_held != '0));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind eu_seq_disp eu_seq_disp_chk #(
    .NUM_JOBS(NUM_JOBS),
    .WIDTH   (WIDTH),
    .DEPTH   (DEPTH)
) u_eu_seq_disp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .count     (count),
    .ended_jobs(ended_jobs),
    .head_data (head_data),
    .head_pop  (head_pop),
    .drop_req  (drop_req),
    .drop_take (drop_take),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data)
);
