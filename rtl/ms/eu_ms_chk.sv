// =============================================================================
// eu_ms_chk.sv : eu_ms link rules and posterior hazard checks
// =============================================================================

module eu_ms_chk
  import eu_pkg::*;
  import eu_ms_pkg::*;
#(
    parameter int LLR_PAYLOAD_W = 1,
    parameter int RES_PAYLOAD_W = 1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           llr_valid,
    input logic                                           llr_ready,
    input logic                                           llr_idle,
    input logic      [   BEAT_IDX_W-1:0]                  llr_beat,
    input logic                                           llr_last,
    input logic      [        JOB_W-1:0]                  llr_job,
    input logic      [LLR_PAYLOAD_W-1:0]                  llr_payload,
    input logic                                           res_valid,
    input logic                                           res_ready,
    input logic                                           res_hdr,
    input logic      [        JOB_W-1:0]                  res_job,
    input logic                                           res_ok,
    input logic                                           res_last,
    input logic      [       CORR_W-1:0]                  res_corrected,
    input logic      [       ITER_W-1:0]                  res_iterations,
    input path_e                                          res_path,
    input logic      [RES_PAYLOAD_W-1:0]                  res_payload,
    input logic      [    MSG_MAG_W-1:0]                  offset,
    input logic      [  LANE_GROUPS-1:0][    MSG_MAG_W-1:0] lane_offset,
    input lane_read_t                                     read_fields,
    input lane_read_t [  LANE_GROUPS-1:0]                  lane_read,
    input lane_term_t                                     term_fields,
    input lane_term_t [  LANE_GROUPS-1:0]                  lane_term,
    input logic                                           sum_load,
    input logic      [  LANE_GROUPS-1:0]                  lane_sum_load,
    input logic                                           dec_start,
    input logic                                           dec_abort,
    input logic                                           rd_post_re,
    input logic      [        COL_W-1:0]                  rd_post_col,
    input logic      [    BASE_COLS-1:0][      CNT_W-1:0] pending,
    input post_src_e                                      read_issued_source,
    input logic                                           read_busy,
    input logic                                           read_active,
    input logic                                           read_used,
    input logic      [        COL_W-1:0]                  read_used_col,
    input post_src_e                                      read_used_source,
    input post_vec_t                                      read_used_post,
    input logic                                           wr_post_we,
    input logic      [        COL_W-1:0]                  wr_post_col,
    input logic                                           write_busy,
    input logic                                           write_first,
    input logic                                           write_iter_end,
    input logic      [              1:0]                  post_we,
    input logic      [              1:0][POST_ADDR_W-1:0] post_waddr,
    input post_vec_t                                      post_wdata        [2],
    input logic                                           load_valid,
    input logic                                           drain_active,
    input logic                                           token,
    input logic      [              1:0]                  tokens,
    input logic                                           check_valid,
    input logic                                           check_zero,
    input logic      [   ITER_CNT_W-1:0]                  iterations,
    input logic      [   ITER_CNT_W-1:0]                  limit,
    input logic                                           job_ended,
    input logic                                           beginning,
    input logic                                           skipping,
    input logic                                           decoding,
    input logic                                           ok
);

  localparam logic [BEAT_IDX_W-1:0] LAST_CW_BEAT = BEAT_IDX_W'(LAST_BEAT);

  // ---------------------------------------------------------------------------
  // LLR link
  // ---------------------------------------------------------------------------
  logic [BEAT_IDX_W-1:0] expect_beat;
  logic [     JOB_W-1:0] load_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_beat <= '0;
      load_job    <= '0;
    end else if (llr_valid && llr_ready) begin
      expect_beat <= (expect_beat == LAST_CW_BEAT) ? '0 : expect_beat + 1'b1;
      if (expect_beat == '0) begin
        load_job <= llr_job;
      end
    end
  end

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_payload
  ));

  a_llr_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && llr_ready |-> llr_beat == expect_beat && llr_last == (expect_beat == LAST_CW_BEAT));

  a_llr_job_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && llr_ready && expect_beat != '0 |-> llr_job == load_job);

  a_idle_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) llr_idle |-> llr_ready && expect_beat == '0);

  // ---------------------------------------------------------------------------
  // Result link: a header, then 65 beats after a success
  // ---------------------------------------------------------------------------
  logic                  res_in_data;
  logic [BEAT_IDX_W-1:0] res_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_in_data <= 1'b0;
      res_beats   <= '0;
    end else if (res_valid && res_ready) begin
      if (res_hdr) begin
        res_in_data <= res_ok;
        res_beats   <= '0;
      end else begin
        res_in_data <= !res_last;
        res_beats   <= res_beats + 1'b1;
      end
    end
  end

  // Jobs of loaded codewords, oldest first, each reported by one header
  localparam int JOBS_HELD = 4;
  localparam int HELD_W = $clog2(JOBS_HELD + 1);

  logic [JOBS_HELD-1:0][JOB_W-1:0] held_job;
  logic [   HELD_W-1:0]            held_count;
  logic                            job_push;
  logic                            job_pop;

  assign job_push = llr_valid && llr_ready && expect_beat == '0;
  assign job_pop  = res_valid && res_ready && res_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + HELD_W'(job_push) - HELD_W'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      for (int i = 0; i < JOBS_HELD - 1; i++) begin
        held_job[i] <= held_job[i+1];
      end
    end
    if (job_push) begin
      held_job[int'(held_count)-int'(job_pop)] <= llr_job;
    end
  end

  a_jobs_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_count) < JOBS_HELD);

  a_header_owed :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> held_count != '0);

  a_header_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> res_job == held_job[0]);

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_payload
  ));

  a_res_path :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_path == PATH_MS);

  a_res_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_hdr == !res_in_data);

  a_res_fail_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr && !res_ok |-> res_last && res_corrected == '0);

  a_res_ok_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr && res_ok |-> !res_last && res_iterations != '0);

  a_res_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_hdr |-> res_last == (res_beats == BEAT_IDX_W'(HOST_BEATS - 1)));

  a_res_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr |-> res_iterations <= ITER_W'(MS_MAX_ITER));

  // ---------------------------------------------------------------------------
  // Posterior hazards
  // ---------------------------------------------------------------------------
  // A column read by the read engine is owed one write by the write engine.
  // The counts follow the RAM and engine ports only, apart from the engine
  // scoreboard. shadow holds what the posterior RAM holds, from its write ports.
  localparam int USE_LAT = 2;

  typedef struct packed {
    logic             valid;
    logic [COL_W-1:0] col;
    logic [CNT_W-1:0] seen;
    post_src_e        source;
  } read_tag_t;

  logic      [BASE_COLS-1:0][CNT_W-1:0] owed;
  logic      [BASE_COLS-1:0][CNT_W-1:0] landed;
  post_vec_t                            shadow        [BASE_COLS];
  read_tag_t                            read_pipe     [USE_LAT+1];
  post_vec_t                            used_post;
  logic      [    CNT_W-1:0]            owed_cols_max;
  logic                                 owed_clear;
  logic                                 pending_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || dec_start || dec_abort) begin
      owed   <= '0;
      landed <= '0;
    end else begin
      for (int c = 0; c < BASE_COLS; c++) begin
        owed[c] <= owed[c] + CNT_W'(rd_post_re && int'(rd_post_col) == c) -
            CNT_W'(wr_post_we && int'(wr_post_col) == c);
        landed[c] <= landed[c] + CNT_W'(wr_post_we && int'(wr_post_col) == c);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (rst_n && post_we[b] && 2 * int'(post_waddr[b]) + b < BASE_COLS) begin
        shadow[2*int'(post_waddr[b])+b] <= post_wdata[b];
      end
    end
  end

  always_comb begin
    owed_cols_max = '0;
    owed_clear    = 1'b1;
    pending_clear = 1'b1;
    for (int c = 0; c < BASE_COLS; c++) begin
      if (owed[c] > owed_cols_max) begin
        owed_cols_max = owed[c];
      end
      owed_clear    = owed_clear && owed[c] == '0;
      pending_clear = pending_clear && pending[c] == '0;
    end
  end

  // Each read is followed to the cycle after its posterior is used, with the
  // landed count its value must follow: every write owed at its issue.
  always_ff @(posedge clk) begin
    if (!rst_n || dec_start || dec_abort) begin
      for (int d = 0; d <= USE_LAT; d++) begin
        read_pipe[d] <= '0;
      end
    end else begin
      read_pipe[0] <= '{
          valid: rd_post_re,
          col: rd_post_col,
          seen: landed[rd_post_col] + owed[rd_post_col],
          source: SRC_RAM
      };
      read_pipe[1] <= read_pipe[0];
      read_pipe[2] <= read_pipe[1];
      read_pipe[2].source <= read_used_source;
    end
  end

  always_ff @(posedge clk) begin
    used_post <= read_used_post;
  end

  // The issue cycle is not checked against the RAM, only the RAM read a
  // cycle later, when a write of that cycle has not yet landed.
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pipe[0].valid && read_issued_source == SRC_RAM |->
      landed[read_pipe[0].col] == read_pipe[0].seen);

  a_used_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_used == read_pipe[1].valid && (!read_used || read_used_col == read_pipe[1].col));

  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pipe[2].valid |-> landed[read_pipe[2].col] == read_pipe[2].seen &&
      used_post == shadow[read_pipe[2].col]);

  a_forward_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pipe[2].valid && read_pipe[2].source != SRC_RAM |->
      used_post == shadow[read_pipe[2].col]);

  a_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_post_we |-> owed[wr_post_col] != '0);

  a_scoreboard :
  assert property (@(posedge clk) disable iff (!rst_n) pending == owed);

  a_two_writes :
  assert property (@(posedge clk) disable iff (!rst_n) owed_cols_max <= CNT_W'(2));

  a_read_column :
  assert property (@(posedge clk) disable iff (!rst_n) rd_post_re |-> int'(rd_post_col) < BASE_COLS);

  // ---------------------------------------------------------------------------
  // Decode end
  // ---------------------------------------------------------------------------
  // Every decode end leaves no posterior write in flight. A decode that has
  // read its last iteration owes no write, and the scoreboard and the read
  // stages are empty after any end.
  logic test_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || dec_start || dec_abort) begin
      test_owed <= 1'b0;
    end else if (write_iter_end) begin
      test_owed <= 1'b1;
    end else if (check_valid) begin
      test_owed <= 1'b0;
    end
  end

  a_end_writes_done :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort |-> !write_busy);

  a_end_limit_drained :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort && !read_active |-> owed_clear);

  a_end_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_abort |=> pending_clear && !read_busy && !write_busy);

  a_iteration_waits_test :
  assert property (@(posedge clk) disable iff (!rst_n) write_first |-> !test_owed);

  // ---------------------------------------------------------------------------
  // Port ownership and engine bounds
  // ---------------------------------------------------------------------------
  a_post_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && wr_post_we));

  a_post_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_active && rd_post_re));

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) token |-> tokens < 2'd2);

  // The lanes map the check sums with the offset one cycle before the
  // hand-over samples them, so the offset must not move while reads are in
  // flight.
  a_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_busy |=> $stable(offset));

  // ---------------------------------------------------------------------------
  // Lane group copies
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_lane_copy
    a_lane_read :
    assert property (@(posedge clk) disable iff (!rst_n) lane_read[g] == read_fields);

    a_lane_term :
    assert property (@(posedge clk) disable iff (!rst_n) lane_term[g] == term_fields);

    a_lane_sum_load :
    assert property (@(posedge clk) disable iff (!rst_n) lane_sum_load[g] == sum_load);

    a_lane_offset :
    assert property (@(posedge clk) disable iff (!rst_n) lane_offset[g] == offset);
  end

  a_iteration_limit :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> iterations < limit);

  // ---------------------------------------------------------------------------
  // Ended jobs
  // ---------------------------------------------------------------------------
  // The bound is the first iteration, the longest, and the zero-test pipeline.
  localparam int ENDED_STOP_MAX = eu_code_pkg::MS_CYCLES_1 + 16;
  localparam int ENDED_AGE_W = $clog2(ENDED_STOP_MAX + 2);

  logic [ENDED_AGE_W-1:0] ended_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !(decoding && job_ended)) begin
      ended_age <= '0;
    end else if (int'(ended_age) <= ENDED_STOP_MAX) begin
      ended_age <= ended_age + 1'b1;
    end
  end

  a_ended_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) beginning && job_ended |-> !dec_start);

  a_ended_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) skipping |-> job_ended ##1 !decoding);

  a_ended_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && job_ended && check_valid |=> !decoding && ok == $past(
      check_zero
  ));

  a_ended_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ended_age) <= ENDED_STOP_MAX);

endmodule

bind eu_ms eu_ms_chk #(
    .LLR_PAYLOAD_W(eu_pkg::JOB_W + eu_pkg::BEAT_IDX_W + 1 + eu_pkg::BEAT_W * eu_pkg::LLR_W),
    .RES_PAYLOAD_W(eu_pkg::BEAT_W + eu_pkg::JOB_W + eu_pkg::ITER_W + eu_pkg::CORR_W + 3)
) u_eu_ms_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_valid(llr.valid),
    .llr_ready(llr.ready),
    .llr_idle(llr.idle),
    .llr_beat(llr.beat),
    .llr_last(llr.last),
    .llr_job(llr.job),
    .llr_payload({llr.job, llr.beat, llr.last, llr.llr}),
    .res_valid(res.valid),
    .res_ready(res.ready),
    .res_hdr(res.hdr),
    .res_job(res.job),
    .res_ok(res.ok),
    .res_last(res.last),
    .res_corrected(res.corrected),
    .res_iterations(res.iterations),
    .res_path(res.path),
    .res_payload({res.hdr, res.job, res.ok, res.iterations, res.corrected, res.data, res.last}),
    .offset(offset[0]),
    .lane_offset(offset),
    .read_fields({u_read.s1.zero_msg, u_read.s1.pos}),
    .lane_read(u_read.lane_read),
    .term_fields({u_read.s4.valid, u_read.s4.first, u_read.s4.col, u_read.s4.pos}),
    .lane_term(u_read.lane_term),
    .sum_load(u_read.s5.valid && u_read.s5.last),
    .lane_sum_load(u_read.lane_sum_load),
    .dec_start(dec_start),
    .dec_abort(dec_abort),
    .rd_post_re(rd_post_re),
    .rd_post_col(rd_post_col),
    .pending(u_read.count),
    .read_issued_source(u_read.s0.source),
    .read_busy     (u_read.issue || u_read.s0.valid || u_read.s1.valid || u_read.s2.valid ||
                    u_read.s3.valid || u_read.s4.valid || u_read.s5.valid),
    .read_active(u_read.active),
    .read_used(u_read.s1.valid),
    .read_used_col(u_read.s1.col),
    .read_used_source(u_read.s1.source),
    .read_used_post(u_read.post_in),
    .wr_post_we(wr_post_we),
    .wr_post_col(wr_post_col),
    .write_busy    (u_write.issue || u_write.w1.valid || u_write.w2.valid || u_write.w3.valid ||
                    u_write.w4.valid),
    .write_first(u_write.issue && u_write.slot == '0),
    .write_iter_end(u_write.issue && u_write.slot_last && u_write.layer == eu_ms_pkg::LAYER_W'(eu_pkg::BASE_ROWS - 1)),
    .post_we(post_we),
    .post_waddr(post_waddr),
    .post_wdata(post_wdata),
    .load_valid(load_valid),
    .drain_active(drain_active),
    .token(u_write.token),
    .tokens(u_write.tokens),
    .check_valid(check_valid),
    .check_zero(check_zero),
    .iterations(iterations),
    .limit(limit),
    .job_ended(job_ended),
    .beginning(state == ST_BEGIN),
    .skipping(state == ST_SKIP),
    .decoding(state == ST_DECODE),
    .ok(ok)
);
