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
  localparam int RES_ADDR_W = $clog2(HOST_BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_OUT_BEAT = BEAT_IDX_W'(HOST_BEATS - 1);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                  res_we;
  logic [RES_ADDR_W-1:0] res_waddr;
  logic [    BEAT_W-1:0] res_wdata;
  logic                  res_re;
  logic [RES_ADDR_W-1:0] res_raddr;
  logic [    BEAT_W-1:0] res_rdata;

  logic [   COUNT_W-1:0] beat_count;
  logic [COUNT_PIPE-1:0] count_valid;
  logic [COUNT_PIPE-1:0] count_first;
  logic [    CORR_W-1:0] corrected;

  logic [   FIN_LAT-1:0] fin_pipe;
  logic [     JOB_W-1:0] fin_job_q;
  logic                  fin_ok_q;
  logic [    ITER_W-1:0] fin_iterations_q;
  logic                  fin_ready;

  logic                  unload_active;
  logic [BEAT_IDX_W-1:0] unload_beat;
  logic [    CORR_W-1:0] unload_corr;
  // The buffer is freed on the active flag and beat 64 is stored masked, so
  // done and the last-beat flag are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  logic                  unload_done;
  logic                  unload_last;
  // verilator lint_on UNUSEDSIGNAL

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
  assign res_raddr   = RES_ADDR_W'(unload_beat);
  assign unload_corr = fin_ok_q ? corrected : '0;

  eu_res_out u_res_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (fin_ready),
      .hdr_job       (fin_job_q),
      .hdr_ok        (fin_ok_q),
      .hdr_iterations(fin_iterations_q),
      .hdr_corrected (unload_corr),
      .active        (unload_active),
      .read          (res_re),
      .beat          (unload_beat),
      .done          (unload_done),
      .rdata_last    (unload_last),
      .rdata         (res_rdata),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_hdr       (res_hdr),
      .res_job       (res_job),
      .res_ok        (res_ok),
      .res_iterations(res_iterations),
      .res_corrected (res_corrected),
      .res_data      (res_data),
      .res_last      (res_last)
  );

endmodule
