// =============================================================================
// eu_res_merge_chk.sv : eu_res_merge keeps results whole
// =============================================================================

module eu_res_merge_chk #(
    parameter int N     = 2,
    parameter int IDX_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] valid,
    input logic [    N-1:0] ready,
    input logic [    N-1:0] sel,
    input logic [IDX_W-1:0] sel_idx,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic             dst_hdr,
    input logic             dst_last
);

  logic             in_result;
  logic [IDX_W-1:0] result_idx;

  // Result in progress, from its header to its last transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_result  <= 1'b0;
      result_idx <= '0;
    end else if (dst_valid && dst_ready) begin
      in_result  <= !dst_last;
      result_idx <= sel_idx;
    end
  end

  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready));

  a_ready_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (ready & ~sel) == '0);

  a_valid_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n) dst_valid == valid[sel_idx]);

  a_whole_result :
  assert property (@(posedge clk) disable iff (!rst_n) in_result |-> sel_idx == result_idx);

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) dst_valid && !in_result |-> dst_hdr);

  a_header_once :
  assert property (@(posedge clk) disable iff (!rst_n) dst_valid && in_result |-> !dst_hdr);

endmodule

bind eu_res_merge eu_res_merge_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_eu_res_merge_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (valid),
    .ready    (ready),
    .sel      (sel),
    .sel_idx  (sel_idx),
    .dst_valid(dst.valid),
    .dst_ready(dst.ready),
    .dst_hdr  (dst.hdr),
    .dst_last (dst.last)
);
