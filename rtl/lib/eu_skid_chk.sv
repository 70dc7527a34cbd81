// =============================================================================
// eu_skid_chk.sv : eu_skid invariants
// =============================================================================

module eu_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  localparam int CAPACITY = 2;
  localparam int HELD_W = $clog2(CAPACITY + 2);

  logic [HELD_W-1:0] held;

  eu_order_chk #(
      .WIDTH(WIDTH),
      .LIMIT(CAPACITY)
  ) u_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (in_valid && in_ready),
      .in_data (in_data),
      .pop     (out_valid && out_ready),
      .out_data(out_data),
      .held    (held)
  );

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (int'(held) < CAPACITY));

  // Skid entry only fills behind a stalled output
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);

  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !skid_valid);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && out_valid && !out_ready |=> skid_valid);

endmodule

bind eu_skid eu_skid_chk #(
    .WIDTH(WIDTH)
) u_eu_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
