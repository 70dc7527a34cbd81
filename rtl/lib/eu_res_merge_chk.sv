// =============================================================================
// eu_res_merge_chk.sv : eu_res_merge keeps results whole
// =============================================================================

module eu_res_merge_chk
  import eu_pkg::*;
#(
    parameter int N     = 2,
    parameter int IDX_W = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [    N-1:0]             valid,
    input logic [    N-1:0]             ready,
    input logic [    N-1:0]             hdr,
    input logic [    N-1:0]             last,
    input logic [    N-1:0][ JOB_W-1:0] job,
    input logic [    N-1:0][BEAT_W-1:0] data,
    input logic [ JOB_W-1:0]            dst_job,
    input logic [BEAT_W-1:0]            dst_data,
    input logic [    N-1:0] sel,
    input logic [IDX_W-1:0] sel_idx,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic             dst_hdr,
    input logic             dst_last
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic                         in_result;
  logic [IDX_W-1:0]             result_idx;
  logic [    N-1:0]             mid;
  logic [    N-1:0]             fire;
  logic [    N-1:0][WAIT_W-1:0] passed_over;

  assign fire = valid & ready;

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

  // Results in progress at the sources, and results started on the merged
  // link while a source waited with a header
  eu_open_wait #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (valid),
      .fire  (fire),
      .last  (last),
      .start (dst_valid && dst_ready && dst_hdr),
      .sel   (sel),
      .open  (mid),
      .passed(passed_over)
  );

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

  // Every merged transfer is exactly one transfer of the owner
  a_one_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dst_valid && dst_ready) == (fire != '0) && $onehot0(fire));

  a_payload_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_valid |-> {dst_hdr, dst_last, dst_job, dst_data} ==
      {hdr[sel_idx], last[sel_idx], job[sel_idx], data[sel_idx]});

  a_mid_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (mid & ~sel) == '0);

  for (genvar i = 0; i < N; i++) begin : g_source
    a_source_header :
    assert property (@(posedge clk) disable iff (!rst_n) valid[i] |-> hdr[i] == !mid[i]);

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(passed_over[i]) < N);
  end

endmodule

bind eu_res_merge eu_res_merge_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_eu_res_merge_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (valid),
    .ready    (ready),
    .hdr      (hdr),
    .last     (last),
    .job      (job),
    .data     (data),
    .dst_job  (dst.job),
    .dst_data (dst.data),
    .sel      (sel),
    .sel_idx  (sel_idx),
    .dst_valid(dst.valid),
    .dst_ready(dst.ready),
    .dst_hdr  (dst.hdr),
    .dst_last (dst.last)
);
