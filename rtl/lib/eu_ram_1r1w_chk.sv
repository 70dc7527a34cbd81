// =============================================================================
// eu_ram_1r1w_chk.sv : eu_ram_1r1w access rules
// =============================================================================

module eu_ram_1r1w_chk #(
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr
);

  a_raddr_range :
  assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);

  a_waddr_range :
  assert property (@(posedge clk) we |-> int'(waddr) < DEPTH);

  // Same-address read and write in one cycle is left to the users to avoid
  a_no_collision :
  assert property (@(posedge clk) re && we |-> raddr != waddr);

endmodule

bind eu_ram_1r1w eu_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_eu_ram_1r1w_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);
