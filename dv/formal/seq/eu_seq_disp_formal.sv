// =============================================================================
// eu_seq_disp_formal.sv : eu_seq_disp proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_seq_disp_formal
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 4,
    parameter int WIDTH    = JOB_W + 1,
    parameter int DEPTH    = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic [   WIDTH-1:0] in_data,
    input logic [NUM_JOBS-1:0] ended_jobs,
    input logic                drop_take,
    input logic                out_ready,
    input logic                pick_head,
    input logic                pick_out
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);
  localparam int QUEUE_LIMIT = DEPTH + 2;
  localparam int QUEUE_W = $clog2(QUEUE_LIMIT + 2);
  localparam int OUT_W = $clog2(1 + 2);

  logic                       in_ready;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [          WIDTH-1:0] head_data;
  logic                       head_pop;
  logic                       drop_req;
  logic                       out_valid;
  logic [          WIDTH-1:0] out_data;
  logic                       push;
  logic                       head_ended;
  logic                       kept;
  logic                       pop;
  logic [        QUEUE_W-1:0] queue_held;
  logic                       queue_due;
  logic                       queue_match;
  logic [          OUT_W-1:0] out_held;
  logic                       out_due;
  logic                       out_match;
  logic                       stalled;
  logic [          WIDTH-1:0] stalled_data;

  `EU_FORMAL_RESET

  eu_seq_disp #(
      .NUM_JOBS(NUM_JOBS),
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH)
  ) u_dut (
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

  assign push       = in_valid && in_ready;
  assign head_ended = ended_jobs[head_data[WIDTH-JOB_W+:JOB_IDX_W]];
  assign kept       = head_pop && !drop_req;
  assign pop        = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Ended flags change freely, and the job table takes a drop only when one
  // is asked for.
  always_comb begin
    assume (!drop_take || drop_req);
  end

  // ---------------------------------------------------------------------------
  // Symbolic entries: one from the input to the head, one from the head to
  // the decoder
  // ---------------------------------------------------------------------------
  eu_order_track #(
      .WIDTH(WIDTH),
      .LIMIT(QUEUE_LIMIT)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .pick    (pick_head),
      .push    (push),
      .in_data (in_data),
      .pop     (head_pop),
      .out_data(head_data),
      .held    (queue_held),
      .tracking(),
      .due     (queue_due),
      .match   (queue_match)
  );

  eu_order_track #(
      .WIDTH(WIDTH),
      .LIMIT(1)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .pick    (pick_out),
      .push    (kept),
      .in_data (head_data),
      .pop     (pop),
      .out_data(out_data),
      .held    (out_held),
      .tracking(),
      .due     (out_due),
      .match   (out_match)
  );

  `EU_FORMAL_STALL(stalled, stalled_data, out_valid, out_ready, out_data)

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_queue_order : assert (!queue_due || queue_match);
      a_queue_underflow : assert (!head_pop || queue_held != '0);
      a_count_within : assert (int'(count) <= int'(queue_held));
      a_queue_bound : assert (int'(queue_held) <= QUEUE_LIMIT);
      a_drop_ended : assert (!drop_req || head_ended);
      a_live_kept : assert (!head_pop || head_ended == drop_req);
      a_drop_taken : assert (!(head_pop && drop_req) || drop_take);
      a_out_order : assert (!out_due || out_match);
      a_out_underflow : assert (!pop || out_held != '0);
      a_out_held : assert (out_valid == (out_held != '0));
      a_out_stable : assert (!stalled || (out_valid && out_data == stalled_data));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_drop : cover (head_pop && drop_req);
      c_queue_full : cover (queue_due && int'(queue_held) == QUEUE_LIMIT);
      c_out_stalled : cover (out_due && stalled);
    end
  end

endmodule
