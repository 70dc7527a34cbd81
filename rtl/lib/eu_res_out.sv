// =============================================================================
// eu_res_out.sv : decoder result header and beats from a RAM
// =============================================================================

module eu_res_out
  import eu_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [     JOB_W-1:0] hdr_job,
    input  logic                  hdr_ok,
    input  logic [    ITER_W-1:0] hdr_iterations,
    input  logic [    CORR_W-1:0] hdr_corrected,
    output logic                  active,
    output logic                  read,
    output logic [BEAT_IDX_W-1:0] beat,
    output logic                  done,
    output logic                  rdata_last,
    input  logic [    BEAT_W-1:0] rdata,
    output logic                  res_valid,
    input  logic                  res_ready,
    output logic                  res_hdr,
    output logic [     JOB_W-1:0] res_job,
    output logic                  res_ok,
    output logic [    ITER_W-1:0] res_iterations,
    output logic [    CORR_W-1:0] res_corrected,
    output logic [    BEAT_W-1:0] res_data,
    output logic                  res_last
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] LAST_OUT_BEAT = BEAT_IDX_W'(HOST_BEATS - 1);

  typedef struct packed {
    logic              hdr;
    logic              last;
    logic [JOB_W-1:0]  job;
    logic              ok;
    logic [ITER_W-1:0] iterations;
    logic [CORR_W-1:0] corrected;
    logic [BEAT_W-1:0] data;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                   need_header;
  logic                   read_inflight;
  logic                   out_space;
  logic                   push_header;
  logic                   out_push;
  // Pushes go only into free entries, so in_ready is left to the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                   out_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  entry_t                 out_in;
  entry_t                 out_head;
  logic   [OUT_CNT_W-1:0] out_count;

  // ---------------------------------------------------------------------------
  // Header, then the 65 systematic beats of a success
  // ---------------------------------------------------------------------------
  // A read is issued only when its beat will find a free entry, and the
  // header waits for the read in flight because both push in one port.
  assign out_space   = (int'(out_count) + int'(read_inflight)) < OUT_DEPTH;
  assign push_header = active && need_header && !read_inflight && out_space;
  assign read        = active && !need_header && out_space;
  assign done        = (push_header && !hdr_ok) || (read && beat == LAST_OUT_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      need_header   <= 1'b0;
      beat          <= '0;
      read_inflight <= 1'b0;
      rdata_last    <= 1'b0;
    end else begin
      read_inflight <= read;
      if (read) begin
        rdata_last <= (beat == LAST_OUT_BEAT);
      end
      if (start) begin
        active      <= 1'b1;
        need_header <= 1'b1;
        beat        <= '0;
      end else if (push_header) begin
        need_header <= 1'b0;
        if (!hdr_ok) begin
          active <= 1'b0;
        end
      end else if (read) begin
        if (beat == LAST_OUT_BEAT) begin
          active <= 1'b0;
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  assign out_push = push_header || read_inflight;

  always_comb begin
    out_in            = '0;
    out_in.hdr        = push_header;
    out_in.last       = push_header ? !hdr_ok : rdata_last;
    out_in.job        = hdr_job;
    out_in.ok         = hdr_ok;
    out_in.iterations = hdr_iterations;
    out_in.corrected  = hdr_corrected;
    out_in.data       = push_header ? '0 : rdata;
  end

  eu_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_push_ready),
      .in_data  (out_in),
      .out_valid(res_valid),
      .out_ready(res_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign res_hdr        = out_head.hdr;
  assign res_job        = out_head.job;
  assign res_ok         = out_head.ok;
  assign res_iterations = out_head.iterations;
  assign res_corrected  = out_head.corrected;
  assign res_data       = out_head.data;
  assign res_last       = out_head.last;

endmodule
