// =============================================================================
// eu_ms_unload.sv : min-sum result buffer, bit count and output
// =============================================================================

module eu_ms_unload
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  drain_valid,
    input  logic [BEAT_IDX_W-1:0] drain_beat,
    input  logic [    BEAT_W-1:0] drain_hard,
    input  logic [    BEAT_W-1:0] drain_chan,
    input  logic                  fin_valid,
    input  logic [     JOB_W-1:0] fin_job,
    input  logic                  fin_ok,
    input  logic [    ITER_W-1:0] fin_iterations,
    output logic                  free,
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

  localparam int COUNT_PIPE = 3;
  localparam int COUNT_W = $clog2(BEAT_W + 1);
  localparam int FIN_LAT = COUNT_PIPE + 1;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RES_ADDR_W = $clog2(HOST_BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_OUT_BEAT = BEAT_IDX_W'(HOST_BEATS - 1);

  typedef struct packed {
    logic              hdr;
    logic              last;
    logic [JOB_W-1:0]  job;
    logic              ok;
    logic [ITER_W-1:0] iterations;
    logic [CORR_W-1:0] corrected;
    logic [BEAT_W-1:0] data;
  } res_entry_t;

  localparam int ENTRY_W = $bits(res_entry_t);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                        res_we;
  logic       [RES_ADDR_W-1:0] res_waddr;
  logic       [    BEAT_W-1:0] res_wdata;
  logic                        res_re;
  logic       [RES_ADDR_W-1:0] res_raddr;
  logic       [    BEAT_W-1:0] res_rdata;

  logic       [   COUNT_W-1:0] beat_count;
  logic       [COUNT_PIPE-1:0] count_valid;
  logic       [COUNT_PIPE-1:0] count_first;
  logic       [    CORR_W-1:0] corrected;

  logic       [   FIN_LAT-1:0] fin_pipe;
  logic       [     JOB_W-1:0] fin_job_q;
  logic                        fin_ok_q;
  logic       [    ITER_W-1:0] fin_iterations_q;
  logic                        fin_ready;

  logic                        unload_active;
  logic                        need_header;
  logic       [BEAT_IDX_W-1:0] unload_beat;
  logic                        read_inflight;
  logic                        inflight_last;
  logic                        out_space;
  logic                        push_header;
  logic                        unload_read;
  logic                        out_push;
  // Pushes are issued only into free entries, so in_ready is left unused.
  // verilator lint_off UNUSEDSIGNAL
  logic                        out_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  res_entry_t                  out_in;
  res_entry_t                  out_head;
  logic       [ OUT_CNT_W-1:0] out_count;

  // ---------------------------------------------------------------------------
  // Result buffer, systematic beats only
  // ---------------------------------------------------------------------------
  always_comb begin
    res_we    = drain_valid && (drain_beat <= LAST_OUT_BEAT);
    res_waddr = RES_ADDR_W'(drain_beat);
    res_wdata = drain_hard;
    if (drain_beat == LAST_OUT_BEAT) begin
      res_wdata[BEAT_W-1:Z] = '0;
    end
  end

  // The RAM ports are held off during reset, because before the first reset
  // edge the control state is unknown and could present any address.
  eu_ram_1r1w #(
      .DEPTH(HOST_BEATS),
      .WIDTH(BEAT_W)
  ) u_result (
      .clk  (clk),
      .re   (rst_n && res_re),
      .raddr(res_raddr),
      .rdata(res_rdata),
      .we   (rst_n && res_we),
      .waddr(res_waddr),
      .wdata(res_wdata)
  );

  // ---------------------------------------------------------------------------
  // Corrected bits against the channel decisions
  // ---------------------------------------------------------------------------
  eu_popcount #(
      .WIDTH(BEAT_W),
      .PIPE (COUNT_PIPE)
  ) u_count (
      .clk(clk),
      .in (drain_hard ^ drain_chan),
      .out(beat_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid <= '0;
      count_first <= '0;
    end else begin
      count_valid <= COUNT_PIPE'({count_valid, drain_valid});
      count_first <= COUNT_PIPE'({count_first, drain_valid && (drain_beat == '0)});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= '0;
    end else if (count_valid[COUNT_PIPE-1]) begin
      corrected <= (count_first[COUNT_PIPE-1] ? '0 : corrected) + CORR_W'(beat_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Finished decode, held until its header is sent
  // ---------------------------------------------------------------------------
  // The finish flag trails the last drained beat by the count latency, so the
  // header carries the full count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_pipe <= '0;
    end else begin
      fin_pipe <= FIN_LAT'({fin_pipe, fin_valid});
    end
  end

  always_ff @(posedge clk) begin
    if (fin_valid) begin
      fin_job_q        <= fin_job;
      fin_ok_q         <= fin_ok;
      fin_iterations_q <= fin_iterations;
    end
  end

  assign fin_ready   = fin_pipe[FIN_LAT-1];
  assign free        = !(|fin_pipe) && !unload_active;

  // ---------------------------------------------------------------------------
  // Unload: header, then the 65 systematic beats of a successful decode
  // ---------------------------------------------------------------------------
  assign out_space   = (int'(out_count) + int'(read_inflight)) < OUT_DEPTH;
  assign push_header = unload_active && need_header && !read_inflight && out_space;
  assign unload_read = unload_active && !need_header && out_space;
  assign res_re      = unload_read;
  assign res_raddr   = RES_ADDR_W'(unload_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unload_active <= 1'b0;
      need_header   <= 1'b0;
      unload_beat   <= '0;
      read_inflight <= 1'b0;
      inflight_last <= 1'b0;
    end else begin
      read_inflight <= unload_read;
      if (unload_read) begin
        inflight_last <= (unload_beat == LAST_OUT_BEAT);
      end
      if (fin_ready) begin
        unload_active <= 1'b1;
        need_header   <= 1'b1;
        unload_beat   <= '0;
      end else if (push_header) begin
        need_header <= 1'b0;
        if (!fin_ok_q) begin
          unload_active <= 1'b0;
        end
      end else if (unload_read) begin
        if (unload_beat == LAST_OUT_BEAT) begin
          unload_active <= 1'b0;
        end else begin
          unload_beat <= unload_beat + 1'b1;
        end
      end
    end
  end

  assign out_push = push_header || read_inflight;

  always_comb begin
    out_in            = '0;
    out_in.hdr        = push_header;
    out_in.last       = push_header ? !fin_ok_q : inflight_last;
    out_in.job        = fin_job_q;
    out_in.ok         = fin_ok_q;
    out_in.iterations = fin_iterations_q;
    out_in.corrected  = fin_ok_q ? corrected : '0;
    out_in.data       = push_header ? '0 : res_rdata;
  end

  eu_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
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
