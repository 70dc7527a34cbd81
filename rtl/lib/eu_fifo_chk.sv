// =============================================================================
// eu_fifo_chk.sv : eu_fifo invariants
// =============================================================================

module eu_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int HELD_W = $clog2(DEPTH + 2);

  logic              push;
  logic              pop;
  logic [HELD_W-1:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  eu_order_chk #(
      .WIDTH(WIDTH),
      .LIMIT(DEPTH)
  ) u_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .in_data (in_data),
      .pop     (pop),
      .out_data(out_data),
      .held    (held)
  );

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(held));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && int'(count) == DEPTH |-> pop);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind eu_fifo eu_fifo_chk #(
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
