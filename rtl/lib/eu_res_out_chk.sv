// =============================================================================
// eu_res_out_chk.sv : eu_res_out sequence and link rules
// =============================================================================

module eu_res_out_chk
  import eu_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic [     JOB_W-1:0] hdr_job,
    input logic                  hdr_ok,
    input logic [    ITER_W-1:0] hdr_iterations,
    input logic [    CORR_W-1:0] hdr_corrected,
    input logic                  active,
    input logic                  read,
    input logic [BEAT_IDX_W-1:0] beat,
    input logic                  done,
    input logic                  rdata_last,
    input logic                  push_header,
    input logic                  out_push,
    input logic                  out_push_ready,
    input logic                  res_valid,
    input logic                  res_ready,
    input logic                  res_hdr,
    input logic [     JOB_W-1:0] res_job,
    input logic                  res_ok,
    input logic [    ITER_W-1:0] res_iterations,
    input logic [    CORR_W-1:0] res_corrected,
    input logic [    BEAT_W-1:0] res_data,
    input logic                  res_last
);

  localparam int COUNT_W = $clog2(HOST_BEATS + 1);

  // ---------------------------------------------------------------------------
  // Start, reads and done
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] reads;
  logic               header_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads       <= '0;
      header_sent <= 1'b0;
    end else if (start) begin
      reads       <= '0;
      header_sent <= 1'b0;
    end else begin
      if (push_header) begin
        header_sent <= 1'b1;
      end
      if (read) begin
        reads <= reads + 1'b1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);

  a_read_active :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> active && hdr_ok && header_sent);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> int'(beat) == int'(reads) && int'(reads) < HOST_BEATS);

  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (read && int'(reads) == HOST_BEATS - 1) || (!hdr_ok && !read));

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !active);

  a_data_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |=> rdata_last == (int'(reads) == HOST_BEATS));

  // Header fields are sampled by every push, up to the beat read at done
  a_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) (active && $past(
      active
  )) || $past(
      done
  ) |-> $stable(
      {hdr_job, hdr_ok, hdr_iterations, hdr_corrected}
  ));

  // ---------------------------------------------------------------------------
  // Result link
  // ---------------------------------------------------------------------------
  logic               in_result;
  logic [COUNT_W-1:0] beats_out;
  logic [  JOB_W-1:0] result_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_result  <= 1'b0;
      beats_out  <= '0;
      result_job <= '0;
    end else if (res_valid && res_ready) begin
      in_result <= !res_last;
      beats_out <= res_hdr ? '0 : beats_out + 1'b1;
      if (res_hdr) begin
        result_job <= res_job;
      end
    end
  end

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      {res_hdr, res_job, res_ok, res_iterations, res_corrected, res_data, res_last}
  ));

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_hdr == !in_result);

  a_failure_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr |-> res_last == !res_ok);

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_hdr |-> res_job == result_job &&
      res_last == (int'(beats_out) == HOST_BEATS - 1));

endmodule

bind eu_res_out eu_res_out_chk u_eu_res_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .hdr_job       (hdr_job),
    .hdr_ok        (hdr_ok),
    .hdr_iterations(hdr_iterations),
    .hdr_corrected (hdr_corrected),
    .active        (active),
    .read          (read),
    .beat          (beat),
    .done          (done),
    .rdata_last    (rdata_last),
    .push_header   (push_header),
    .out_push      (out_push),
    .out_push_ready(out_push_ready),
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
