// =============================================================================
// eu_out_clean_chk.sv : clean reader flags against the present state
// =============================================================================

module eu_out_clean_chk
  import eu_pkg::*;
#(
    parameter int BUF_DEPTH = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         read_active,
    input logic                         read_req,
    input logic                         read_meta,
    input logic [       BEAT_IDX_W-1:0] read_beat,
    input logic [$clog2(BUF_DEPTH+1)-1:0] flight_count,
    input logic [$clog2(BUF_DEPTH+1)-1:0] buf_count,
    input logic                         buf_in_ready
);

  a_req_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req == (read_active && ((int'(flight_count) + int'(buf_count)) < BUF_DEPTH) &&
      buf_in_ready));

  a_meta_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) read_meta == (int'(read_beat) == META_BEAT));

endmodule

bind eu_out_clean eu_out_clean_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_eu_out_clean_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_active (read_active),
    .read_req    (read_req),
    .read_meta   (read_meta),
    .read_beat   (read_beat),
    .flight_count(flight_count),
    .buf_count   (buf_count),
    .buf_in_ready(buf_in_ready)
);
