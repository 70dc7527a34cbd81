// =============================================================================
// eu_order_chk.sv : words leave a queue whole and in order
// =============================================================================

module eu_order_chk #(
    parameter int WIDTH = 8,
    parameter int LIMIT = 2,
    parameter int CNT_W = $clog2(LIMIT + 2)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] in_data,
    input  logic             pop,
    input  logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] held
);

  logic tracking;
  logic due;
  logic match;

  // A new word is tracked as soon as the last one has left
  eu_order_track #(
      .WIDTH(WIDTH),
      .LIMIT(LIMIT),
      .CNT_W(CNT_W)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .pick    (1'b1),
      .push    (push),
      .in_data (in_data),
      .pop     (pop),
      .out_data(out_data),
      .held    (held),
      .tracking(tracking),
      .due     (due),
      .match   (match)
  );

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> match);

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> held != '0);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held != '0);

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) <= LIMIT);

endmodule
