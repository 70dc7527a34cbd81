// =============================================================================
// eu_fifo_head.sv : FIFO with its head held in a register
// =============================================================================

module eu_fifo_head #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count,
    // Head of the next cycle
    output logic                       next_valid,
    output logic [          WIDTH-1:0] next_data
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int TAIL_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int TAIL_CNT_W = $clog2(TAIL_DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  logic                  push;
  logic                  pop;
  logic                  tail_valid;
  logic [     WIDTH-1:0] tail_data;
  logic [TAIL_CNT_W-1:0] tail_count;

  // Handshake, with the count and ready of the flop form
  assign count    = CNT_W'(out_valid) + CNT_W'(tail_count);
  assign in_ready = (count != FULL_CNT) || out_ready;
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // Tail, one entry short of the depth
  if (DEPTH > 1) begin : g_tail
    logic to_head;

    // A word goes straight to the head when the head is empty or leaves with
    // nothing behind it, and to the tail otherwise
    assign to_head = push && (!out_valid || (pop && !tail_valid));

    eu_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(TAIL_DEPTH)
    ) u_tail (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push && !to_head),
        // The head count keeps the tail from overflowing
        // verilator lint_off PINCONNECTEMPTY
        .in_ready (),
        // verilator lint_on PINCONNECTEMPTY
        .in_data  (in_data),
        .out_valid(tail_valid),
        .out_ready(pop),
        .out_data (tail_data),
        .count    (tail_count)
    );
  end else begin : g_no_tail
    assign tail_valid = 1'b0;
    assign tail_data  = '0;
    assign tail_count = '0;
  end

  // Head register
  assign next_valid = (out_valid && !pop) || tail_valid || push;

  always_comb begin
    if (out_valid && !pop) begin
      next_data = out_data;
    end else if (out_valid && tail_valid) begin
      next_data = tail_data;
    end else begin
      next_data = in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !out_valid) begin
      out_data <= next_data;
    end
  end

endmodule
