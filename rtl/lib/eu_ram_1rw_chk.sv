// =============================================================================
// eu_ram_1rw_chk.sv : eu_ram_1rw access rules
// =============================================================================

module eu_ram_1rw_chk #(
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

endmodule

bind eu_ram_1rw eu_ram_1rw_chk #(
    .DEPTH(DEPTH)
) u_eu_ram_1rw_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
