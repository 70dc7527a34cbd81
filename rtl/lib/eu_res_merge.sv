// =============================================================================
// eu_res_merge.sv : decoder result links merged into one
// =============================================================================

module eu_res_merge
  import eu_pkg::*;
#(
    parameter int N = 2
) (
    input logic             clk,
    input logic             rst_n,
          eu_dec_res_if.dst src  [N],
          eu_dec_res_if.src dst
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

  logic  [    N-1:0]             valid;
  logic  [    N-1:0]             ready;
  logic  [    N-1:0]             hdr;
  logic  [    N-1:0][ JOB_W-1:0] job;
  logic  [    N-1:0]             ok;
  path_e [    N-1:0]             path;
  logic  [    N-1:0][ITER_W-1:0] iterations;
  logic  [    N-1:0][CORR_W-1:0] corrected;
  logic  [    N-1:0][BEAT_W-1:0] data;
  logic  [    N-1:0]             last;
  logic  [    N-1:0]             sel;
  logic  [IDX_W-1:0]             sel_idx;
  logic                          any;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_src
    assign valid[i]      = src[i].valid;
    assign hdr[i]        = src[i].hdr;
    assign job[i]        = src[i].job;
    assign ok[i]         = src[i].ok;
    assign path[i]       = src[i].path;
    assign iterations[i] = src[i].iterations;
    assign corrected[i]  = src[i].corrected;
    assign data[i]       = src[i].data;
    assign last[i]       = src[i].last;
    assign src[i].ready  = ready[i];
  end

  // ---------------------------------------------------------------------------
  // Owner for a whole result, header to last
  // ---------------------------------------------------------------------------
  eu_owner_lock #(
      .N(N)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (valid),
      .release_now(dst.valid && dst.ready && dst.last),
      .sel        (sel),
      .sel_idx    (sel_idx),
      .any        (any)
  );

  assign dst.valid      = any;
  assign dst.hdr        = hdr[sel_idx];
  assign dst.job        = job[sel_idx];
  assign dst.ok         = ok[sel_idx];
  assign dst.path       = path[sel_idx];
  assign dst.iterations = iterations[sel_idx];
  assign dst.corrected  = corrected[sel_idx];
  assign dst.data       = data[sel_idx];
  assign dst.last       = last[sel_idx];
  assign ready          = dst.ready ? sel : '0;

endmodule
