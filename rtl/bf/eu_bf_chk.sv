// =============================================================================
// eu_bf_chk.sv : eu_bf buffer ownership and link rules
// =============================================================================

module eu_bf_chk
  import eu_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  job_valid,
    input logic                                  job_ready,
    input logic [     JOB_W-1:0]                 job_id,
    input logic                                  rd_req,
    input logic                                  rd_gnt,
    input logic                                  rd_rvalid,
    input logic                                  rd_last,
    input logic [    SLOT_W-1:0]                 rd_slot,
    input logic [BEAT_IDX_W-1:0]                 rd_beat,
    input logic                                  res_valid,
    input logic                                  res_ready,
    input logic                                  res_hdr,
    input logic [     JOB_W-1:0]                 res_job,
    input logic                                  res_ok,
    input logic [    ITER_W-1:0]                 res_iterations,
    input logic [    CORR_W-1:0]                 res_corrected,
    input logic [    BEAT_W-1:0]                 res_data,
    input logic                                  res_last,
    input logic                                  load_active,
    input logic                                  load_buf,
    input logic                                  core_busy,
    input logic                                  dec_buf,
    input logic                                  core_done,
    input logic                                  core_ok,
    input logic                                  unload_active,
    input logic                                  unload_buf,
    input logic                                  unload_read,
    input logic                                  unload_done,
    input logic [           1:0]                 ram_we,
    input logic [           1:0]                 ram_re,
    input logic [           1:0][BEAT_IDX_W-1:0] ram_waddr,
    input logic [           1:0][BEAT_IDX_W-1:0] ram_raddr
);

  localparam int BUFFERS = 2;
  localparam int OUT_DEPTH = 3;
  localparam int JOBS_HELD = BUFFERS + OUT_DEPTH;
  localparam int HELD_W = $clog2(JOBS_HELD + 1);

  // ---------------------------------------------------------------------------
  // Roles seen from the engines
  // ---------------------------------------------------------------------------
  logic [BUFFERS-1:0] loading;
  logic [BUFFERS-1:0] decoding;
  logic [BUFFERS-1:0] unloading;
  logic [BUFFERS-1:0] unload_owed;
  logic [BUFFERS-1:0][BEAT_IDX_W-1:0] unload_reads;
  logic [BUFFERS-1:0] core_ok_q;
  logic [BUFFERS-1:0][HOST_BEATS-1:0] held_words;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      loading[b]   = load_active && (int'(load_buf) == b);
      decoding[b]  = core_busy && (int'(dec_buf) == b);
      unloading[b] = unload_active && (int'(unload_buf) == b);
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    // A buffer may load while it unloads, never while it decodes
    a_one_role :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {loading[b] || unloading[b], decoding[b]}
    ));

    a_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n) ram_we[b] |-> loading[b] || decoding[b]);

    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n) ram_re[b] |-> unloading[b] || decoding[b]);

    // A decoded buffer owes its result until the header of a failure or the
    // last of the 65 systematic reads of a success has gone.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unload_owed[b]  <= 1'b0;
        unload_reads[b] <= '0;
      end else if (core_done && int'(dec_buf) == b) begin
        unload_owed[b]  <= 1'b1;
        unload_reads[b] <= '0;
      end else if (unloading[b] && unload_done && !core_ok_q[b]) begin
        unload_owed[b] <= 1'b0;
      end else if (unloading[b] && unload_read) begin
        unload_reads[b] <= unload_reads[b] + 1'b1;
        if (int'(unload_reads[b]) == HOST_BEATS - 1) begin
          unload_owed[b] <= 1'b0;
        end
      end
    end

    a_load_while_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        loading[b] && unload_owed[b] |-> unloading[b]);

    // The systematic words of a success are held from the end of the decode
    // until the unload has read each one, and the load never requests or
    // writes a held word.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_words[b] <= '0;
      end else if (core_done && int'(dec_buf) == b) begin
        held_words[b] <= core_ok ? '1 : '0;
      end else if (ram_re[b] && unloading[b] && int'(ram_raddr[b]) < HOST_BEATS) begin
        held_words[b][ram_raddr[b]] <= 1'b0;
      end
    end

    a_request_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req && loading[b] && int'(rd_beat) < HOST_BEATS |-> !held_words[b][rd_beat]);

    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_we[b] && loading[b] && int'(ram_waddr[b]) < HOST_BEATS |->
        !held_words[b][ram_waddr[b]]);

    a_decode_owed :
    assert property (@(posedge clk) disable iff (!rst_n) unload_owed[b] |-> !decoding[b]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_ok_q <= '0;
    end else if (core_done) begin
      core_ok_q[dec_buf] <= core_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Bulk reads only while loading, data only for outstanding reads
  // ---------------------------------------------------------------------------
  logic [BEAT_IDX_W:0] reads_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + (BEAT_IDX_W + 1)'(rd_req && rd_gnt) - (BEAT_IDX_W + 1)'(rd_rvalid);
    end
  end

  a_read_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> load_active);

  a_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rvalid |-> reads_out != '0 || (rd_req && rd_gnt));

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req |-> rd_last == (int'(rd_beat) == LAST_BEAT));

  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req && !rd_gnt |=> rd_req && $stable(
      rd_slot
  ) && $stable(
      rd_beat
  ));

  // ---------------------------------------------------------------------------
  // Result link
  // ---------------------------------------------------------------------------
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      {res_hdr, res_job, res_ok, res_iterations, res_corrected, res_data, res_last}
  ));

  // Headers leave in dispatch order, one for every accepted job. Failure
  // headers can wait in the output FIFO after their buffers have taken new
  // jobs, so a job is held either by a buffer or by a FIFO entry.
  logic [JOBS_HELD-1:0][JOB_W-1:0] held_job;
  logic [   HELD_W-1:0]            held_count;
  logic                            job_take;
  logic                            hdr_take;
  logic                            in_result;

  assign job_take = job_valid && job_ready;
  assign hdr_take = res_valid && res_ready && res_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      held_job   <= '0;
    end else begin
      if (hdr_take) begin
        for (int q = 0; q < JOBS_HELD - 1; q++) begin
          held_job[q] <= held_job[q+1];
        end
      end
      if (job_take) begin
        held_job[int'(held_count)-int'(hdr_take)] <= job_id;
      end
      held_count <= held_count + HELD_W'(job_take) - HELD_W'(hdr_take);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_result <= 1'b0;
    end else if (res_valid && res_ready) begin
      in_result <= !res_last;
    end
  end

  a_jobs_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_count) <= JOBS_HELD);

  a_header_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take |-> held_count != '0 && res_job == held_job[0]);

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_hdr == !in_result);

  a_failure_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr |-> res_last == !res_ok);

  // Cover points
  c_decode_iter0 :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_hdr && res_ok && res_iterations == '0);

  c_decode_iter1 :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_hdr && res_ok && res_iterations == ITER_W'(1));

  c_decode_iter_many :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_hdr && res_ok && res_iterations > ITER_W'(1));

  c_decode_fail :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_hdr && !res_ok);

endmodule

bind eu_bf eu_bf_chk u_eu_bf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_id        (job_id),
    .rd_req        (rd_req),
    .rd_gnt        (rd_gnt),
    .rd_rvalid     (rd_rvalid),
    .rd_last       (rd_last),
    .rd_slot       (rd_slot),
    .rd_beat       (rd_beat),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_hdr       (res_hdr),
    .res_job       (res_job),
    .res_ok        (res_ok),
    .res_iterations(res_iterations),
    .res_corrected (res_corrected),
    .res_data      (res_data),
    .res_last      (res_last),
    .load_active   (load_active),
    .load_buf      (load_buf),
    .core_busy     (core_busy),
    .dec_buf       (dec_buf),
    .core_done     (core_done),
    .core_ok       (core_ok),
    .unload_active (unload_active),
    .unload_buf    (unload_buf),
    .unload_read   (unload_read),
    .unload_done   (unload_done),
    .ram_we        (ram_we),
    .ram_re        (ram_re),
    .ram_waddr     (ram_waddr),
    .ram_raddr     (ram_raddr)
);
