// =============================================================================
// eu_seq_disp.sv : decoder dispatch queue with ended-job drop
// =============================================================================

module eu_seq_disp
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int WIDTH    = 16,
    parameter int DEPTH    = 8
) (
    input logic clk,
    input logic rst_n,

    // Entries from the job table, job number in the top bits
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic [$clog2(DEPTH+1)-1:0] count,

    input logic [NUM_JOBS-1:0] ended_jobs,

    // Queue head, taken by the output register or dropped
    output logic [WIDTH-1:0] head_data,
    output logic             head_pop,
    output logic             drop_req,
    input  logic             drop_take,

    // Decoder side
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);

  logic             fifo_valid;
  logic             fifo_ready;
  logic [WIDTH-1:0] fifo_data;
  logic             head_ready;
  logic             load;
  // The small build uses only the low bits of job numbers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_W-1:0] head_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             head_valid;

  eu_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (fifo_data),
      .count    (count)
  );

  eu_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_data),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_data)
  );

  // ---------------------------------------------------------------------------
  // Head drop and output register
  // ---------------------------------------------------------------------------
  assign head_job   = head_data[WIDTH-1-:JOB_W];
  assign drop_req   = head_valid && ended_jobs[head_job[JOB_IDX_W-1:0]];
  assign load       = head_valid && !drop_req && (!out_valid || out_ready);
  assign head_ready = load || drop_take;
  assign head_pop   = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data <= head_data;
    end
  end

endmodule
