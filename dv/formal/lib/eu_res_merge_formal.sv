// =============================================================================
// eu_res_merge_formal.sv : eu_res_merge proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_res_merge_formal
  import eu_pkg::*;
#(
    parameter int N = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic  [N-1:0]               src_valid,
    input logic  [N-1:0]               src_hdr,
    input logic  [N-1:0][   JOB_W-1:0] src_job,
    input logic  [N-1:0]               src_ok,
    input path_e [N-1:0]               src_path,
    input logic  [N-1:0][  ITER_W-1:0] src_iterations,
    input logic  [N-1:0][  CORR_W-1:0] src_corrected,
    input logic  [N-1:0][  BEAT_W-1:0] src_data,
    input logic  [N-1:0]               src_last,
    input logic                        dst_ready
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [    N-1:0]             src_ready;
  logic [    N-1:0]             src_fire;
  logic [    N-1:0]             mid;
  logic                         dst_fire;
  logic                         dst_start;
  logic                         in_result;
  logic                         just_ended;
  logic [IDX_W-1:0]             result_idx;
  logic [    N-1:0]             sel;
  logic [IDX_W-1:0]             sel_idx;
  logic [    N-1:0][WAIT_W-1:0] passed_over;

  eu_dec_res_if src[N] ();
  eu_dec_res_if dst ();

  `EU_FORMAL_RESET

  eu_res_merge #(
      .N(N)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src),
      .dst  (dst)
  );

  for (genvar i = 0; i < N; i++) begin : g_src
    assign src[i].valid      = src_valid[i];
    assign src[i].hdr        = src_hdr[i];
    assign src[i].job        = src_job[i];
    assign src[i].ok         = src_ok[i];
    assign src[i].path       = src_path[i];
    assign src[i].iterations = src_iterations[i];
    assign src[i].corrected  = src_corrected[i];
    assign src[i].data       = src_data[i];
    assign src[i].last       = src_last[i];
    assign src_ready[i]      = src[i].ready;
  end

  assign dst.ready = dst_ready;
  assign src_fire  = src_valid & src_ready;
  assign dst_fire  = dst.valid && dst_ready;
  assign dst_start = dst_fire && dst.hdr;
  assign sel       = u_dut.sel;
  assign sel_idx   = u_dut.sel_idx;

  // ---------------------------------------------------------------------------
  // Result in progress at the merged link
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_result  <= 1'b0;
      just_ended <= 1'b0;
      result_idx <= '0;
    end else begin
      just_ended <= dst_fire && dst.last;
      if (dst_fire) begin
        in_result  <= !dst.last;
        result_idx <= sel_idx;
      end
    end
  end

  // Results in progress at the sources, and results started on the link
  // while a source waited
  eu_open_wait #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (src_valid),
      .fire  (src_fire),
      .last  (src_last),
      .start (dst_start),
      .sel   (sel),
      .open  (mid),
      .passed(passed_over)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A source opens every result with its header and ends it with last, a
  // failure header being its own last beat.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      if (src_valid[i]) begin
        assume (src_hdr[i] == !mid[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_ready_onehot : assert ((src_ready & (src_ready - 1'b1)) == '0);
      a_ready_owner : assert ((src_ready & ~sel) == '0);
      a_one_transfer : assert (dst_fire == (src_fire != '0));
      a_valid_owner : assert (dst.valid == src_valid[sel_idx]);
      a_whole_result : assert (!in_result || (sel_idx == result_idx && mid[result_idx]));
      a_mid_owner : assert ((mid & ~sel) == '0);
      a_header_first : assert (!dst.valid || dst.hdr == !in_result);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_check
    always_comb begin
      if (started && rst_n) begin
        a_ready_link : assert (src_ready[i] == (dst_ready && sel[i]));
        a_payload :
        assert (!(dst.valid && sel[i]) ||
                (dst.hdr == src_hdr[i] && dst.job == src_job[i] && dst.ok == src_ok[i] &&
                 dst.path == src_path[i] && dst.iterations == src_iterations[i] &&
                 dst.corrected == src_corrected[i] && dst.data == src_data[i] &&
                 dst.last == src_last[i]));
        a_fair : assert (int'(passed_over[i]) < N);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_longest_wait : cover (dst_start && sel[0] && int'(passed_over[0]) == N - 1);
      c_held_mid : cover (in_result && !dst.valid && src_valid != '0 && !src_valid[result_idx]);
      c_back_to_back : cover (dst_start && !dst.last && !in_result && result_idx != sel_idx &&
                              just_ended);
    end
  end

endmodule
