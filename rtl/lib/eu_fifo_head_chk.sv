// =============================================================================
// eu_fifo_head_chk.sv : eu_fifo_head invariants
// =============================================================================

module eu_fifo_head_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             tail_valid,
    input logic             next_valid,
    input logic [WIDTH-1:0] next_data
);

  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> out_valid);

  a_head_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> out_valid == $past(next_valid) && (!out_valid || out_data == $past(next_data)));

endmodule

// The flop form's handshake, order and count rules hold unchanged
bind eu_fifo_head eu_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_eu_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind eu_fifo_head eu_fifo_head_chk #(
    .WIDTH(WIDTH)
) u_eu_fifo_head_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out_valid),
    .out_data   (out_data),
    .tail_valid (tail_valid),
    .next_valid (next_valid),
    .next_data  (next_data)
);
