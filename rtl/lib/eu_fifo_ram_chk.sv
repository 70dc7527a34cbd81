// =============================================================================
// eu_fifo_ram_chk.sv : eu_fifo_ram buffer and RAM invariants
// =============================================================================

module eu_fifo_ram_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ram_we,
    input logic                       ram_re,
    input logic [  $clog2(DEPTH)-1:0] wr_ptr,
    input logic [  $clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0] ram_count,
    input logic                       pending,
    input logic [                1:0] held,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) + int'(pending) <= 2);

  a_buffer_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_count != '0 |-> int'(held) + int'(pending) == 2);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == int'(ram_count) + int'(held) + int'(pending));

  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> ram_count != '0);

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we && ram_re |-> wr_ptr != rd_ptr);

endmodule

bind eu_fifo_ram eu_fifo_ram_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_eu_fifo_ram_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_we   (ram_we),
    .ram_re   (ram_re),
    .wr_ptr   (wr_ptr),
    .rd_ptr   (rd_ptr),
    .ram_count(ram_count),
    .pending  (pending),
    .held     (held),
    .count    (count)
);
