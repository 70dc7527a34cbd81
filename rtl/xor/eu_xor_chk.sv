// =============================================================================
// eu_xor_chk.sv : eu_xor handshakes, member accounting and result streams
// =============================================================================

module eu_xor_chk
  import eu_pkg::*;
#(
    parameter int NUM_ACC   = 2,
    parameter int ACC_IDX_W = 1,
    parameter int REQ_W     = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       req_valid,
    input logic                                       req_ready,
    input logic           [     REQ_W-1:0]            req_fields,
    input logic                                       queue_in_ready,
    input logic                                       evt_valid,
    input logic                                       evt_ready,
    input logic           [     JOB_W-1:0]            evt_job,
    input rebuild_evt_e                               evt_kind,
    input logic                                       evt_push,
    input logic                                       evt_in_ready,
    input logic                                       member_valid,
    input logic                                       member_ready,
    input logic           [     JOB_W-1:0]            member_parent,
    input logic           [     ACC_W-1:0]            member_acc,
    input logic           [     DIE_W-1:0]            member_die,
    input logic           [   BLOCK_W-1:0]            member_block,
    input logic           [    PAGE_W-1:0]            member_page,
    input logic           [     CWI_W-1:0]            member_cw,
    input logic           [   PTYPE_W-1:0]            member_ptype,
    input logic           [DEADLINE_W-1:0]            member_deadline,
    input logic                                       rpt_valid,
    input logic           [     JOB_W-1:0]            rpt_parent,
    input logic           [     ACC_W-1:0]            rpt_acc,
    input member_result_e                             rpt_result,
    input logic                                       clean_push,
    input logic                                       clean_push_ready,
    input logic                                       beat_valid,
    input logic                                       beat_ready,
    input logic           [     JOB_W-1:0]            beat_job,
    input logic           [     JOB_W-1:0]            beat_parent,
    input logic           [     ACC_W-1:0]            beat_acc,
    input logic           [    BEAT_W-1:0]            beat_data,
    input logic                                       beat_last,
    input logic                                       bulk_req,
    input logic                                       bulk_gnt,
    input logic           [    SLOT_W-1:0]            bulk_slot,
    input plane_e                                     bulk_plane,
    input logic           [BEAT_IDX_W-1:0]            bulk_beat,
    input logic                                       bulk_last,
    input logic                                       bulk_rel,
    input logic                                       bulk_rvalid,
    input logic                                       tag_in_ready,
    input logic                                       clean_take,
    input logic                                       held_valid,
    input logic                                       res_valid,
    input logic                                       res_ready,
    input logic                                       res_hdr,
    input logic           [     JOB_W-1:0]            res_job,
    input logic                                       res_ok,
    input path_e                                      res_path,
    input logic           [    ITER_W-1:0]            res_iterations,
    input logic           [    CORR_W-1:0]            res_corrected,
    input logic           [    BEAT_W-1:0]            res_data,
    input logic                                       res_last,
    input logic                                       stream_take,
    input logic                                       stream_flip,
    input logic           [     DIE_W-1:0]            stream_die,
    input logic           [     DIE_W-1:0]            stream_parity,
    input logic           [   NUM_ACC-1:0]            acc_idle,
    input logic           [   NUM_ACC-1:0]            acc_run,
    input logic           [   NUM_ACC-1:0]            acc_clear,
    input logic           [   NUM_ACC-1:0][JOB_W-1:0] acc_owner
);

  localparam int COUNT_W = DIE_W + 2;
  localparam int CLEAN_MAX = ACC_MEMBERS * NUM_ACC;
  localparam int CLEAN_PTR_W = $clog2(CLEAN_MAX);
  localparam logic [BEAT_IDX_W-1:0] LAST_OUT_BEAT = BEAT_IDX_W'(HOST_BEATS - 1);

  // ---------------------------------------------------------------------------
  // Handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_fields
  ));

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      {evt_job, evt_kind}
  ));

  a_member_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid && !member_ready |=> member_valid && $stable(
      {member_parent, member_acc, member_die, member_block, member_page, member_cw,
       member_ptype, member_deadline}
  ));

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      {beat_job, beat_parent, beat_acc, beat_data, beat_last}
  ));

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      {res_hdr, res_job, res_ok, res_path, res_iterations, res_corrected, res_data, res_last}
  ));

  a_bulk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_req && !bulk_gnt |=> bulk_req && $stable(
      {bulk_slot, bulk_beat}
  ));

  // ---------------------------------------------------------------------------
  // Queues written only with room
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> queue_in_ready);

  a_evt_room :
  assert property (@(posedge clk) disable iff (!rst_n) evt_push |-> evt_in_ready);

  a_clean_room :
  assert property (@(posedge clk) disable iff (!rst_n) clean_push |-> clean_push_ready);

  // ---------------------------------------------------------------------------
  // Bulk reads: hard plane, beats 0 to 64, slot released with the last
  // ---------------------------------------------------------------------------
  logic [  BEAT_IDX_W:0] reads_out;
  logic [BEAT_IDX_W-1:0] next_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
      next_read <= '0;
    end else begin
      reads_out <= reads_out + (BEAT_IDX_W + 1)'(bulk_req && bulk_gnt) -
          (BEAT_IDX_W + 1)'(bulk_rvalid);
      if (bulk_req && bulk_gnt) begin
        next_read <= bulk_last ? '0 : next_read + 1'b1;
      end
    end
  end

  a_bulk_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_req |-> bulk_plane == PLANE_HARD && bulk_beat == next_read &&
      bulk_last == (bulk_beat == LAST_OUT_BEAT) && bulk_rel == bulk_last);

  // Read data returns in grant order, at most TAG_OPEN reads open
  localparam int TAG_OPEN = SLOT_RD_LAT + 5;

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req && bulk_gnt |-> tag_in_ready);

  a_bulk_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reads_out) <= TAG_OPEN);

  // A returned beat enters the read-modify-write at once or one cycle later,
  // and member beats wait while it is held
  logic [1:0] clean_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_waiting <= '0;
    end else begin
      clean_waiting <= clean_waiting + 2'(bulk_rvalid) - 2'(clean_take);
    end
  end

  a_clean_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(clean_waiting) <= 1 && (clean_waiting != '0) == held_valid);

  a_beat_not_with_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_ready |-> !held_valid);

  c_clean_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid && bulk_rvalid);

  a_bulk_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_rvalid |-> reads_out != '0 || (bulk_req && bulk_gnt));

  // ---------------------------------------------------------------------------
  // Released member sections: 65 beats of one member
  // ---------------------------------------------------------------------------
  logic [BEAT_IDX_W-1:0] section_beat;
  logic [JOB_W-1:0] section_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      section_beat <= '0;
      section_job  <= '0;
    end else if (beat_valid && beat_ready) begin
      section_beat <= beat_last ? '0 : section_beat + 1'b1;
      section_job  <= beat_job;
    end
  end

  a_section_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_last == (section_beat == LAST_OUT_BEAT));

  a_section_one_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && section_beat != '0 |-> beat_job == section_job);

  // ---------------------------------------------------------------------------
  // Member accounting for each accumulator
  // ---------------------------------------------------------------------------
  logic                                 member_fire;
  logic                                 member_offer;
  logic                                 member_valid_q;
  logic                                 member_ready_q;
  logic [ CLEAN_MAX-1:0][ACC_IDX_W-1:0] clean_acc;
  logic [ CLEAN_PTR_W:0]                clean_count;
  logic [BEAT_IDX_W-1:0]                clean_beats;
  logic                                 clean_done;

  assign member_fire  = member_valid && member_ready;
  assign member_offer = member_valid && (!member_valid_q || member_ready_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_valid_q <= 1'b0;
      member_ready_q <= 1'b0;
    end else begin
      member_valid_q <= member_valid;
      member_ready_q <= member_ready;
    end
  end

  // Clean reads complete in report order, each with 65 data beats
  assign clean_done = bulk_rvalid && (clean_beats == LAST_OUT_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_count <= '0;
      clean_beats <= '0;
      clean_acc   <= '0;
    end else begin
      if (bulk_rvalid) begin
        clean_beats <= clean_done ? '0 : clean_beats + 1'b1;
      end
      if (clean_done) begin
        for (int q = 0; q < CLEAN_MAX - 1; q++) begin
          clean_acc[q] <= clean_acc[q+1];
        end
      end
      if (clean_push) begin
        clean_acc[int'(clean_count)-int'(clean_done)] <= ACC_IDX_W'(rpt_acc);
      end
      clean_count <= clean_count + (CLEAN_PTR_W + 1)'(clean_push) - (CLEAN_PTR_W + 1)'(clean_done);
    end
  end

  a_clean_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(clean_count) <= CLEAN_MAX);

  a_clean_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_rvalid |-> clean_count != '0);

  for (genvar a = 0; a < NUM_ACC; a++) begin : g_acc
    logic                 requested;
    logic                 reported;
    logic                 owned;
    logic                 section_in;
    logic [  COUNT_W-1:0] flight;
    logic [  COUNT_W-1:0] released;
    logic [  COUNT_W-1:0] sections;
    logic [CLEAN_PTR_W:0] clean_here;
    logic                 aborted;
    logic                 any_die;
    logic [    DIE_W-1:0] last_die;

    assign requested = member_fire && int'(member_acc) == a;
    assign reported = rpt_valid && int'(rpt_acc) == a;
    assign owned = reported && acc_run[a] && rpt_parent == acc_owner[a];
    assign section_in = beat_valid && beat_ready && beat_last && int'(beat_acc) == a &&
        acc_run[a] && beat_parent == acc_owner[a];

    always_comb begin
      clean_here = '0;
      for (int q = 0; q < CLEAN_MAX; q++) begin
        if (q < int'(clean_count) && int'(clean_acc[q]) == a) begin
          clean_here = clean_here + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight   <= '0;
        released <= '0;
        sections <= '0;
        aborted  <= 1'b0;
        any_die  <= 1'b0;
        last_die <= '0;
      end else begin
        flight <= flight + COUNT_W'(requested) - COUNT_W'(reported);
        if (acc_clear[a]) begin
          released <= '0;
          sections <= '0;
          aborted  <= 1'b0;
          any_die  <= 1'b0;
        end else begin
          released <= released + COUNT_W'(owned && rpt_result == MEMBER_RELEASED);
          sections <= sections + COUNT_W'(section_in);
          if (owned && rpt_result == MEMBER_FAILED) begin
            aborted <= 1'b1;
          end
          if (requested) begin
            any_die  <= 1'b1;
            last_die <= member_die;
          end
        end
      end
    end

    a_flight_limit :
    assert property (@(posedge clk) disable iff (!rst_n) int'(flight) <= ACC_MEMBERS);

    a_report_requested :
    assert property (@(posedge clk) disable iff (!rst_n) reported |-> flight != '0);

    a_request_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        requested |-> acc_run[a] && member_parent == acc_owner[a]);

    a_request_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        requested && any_die |-> member_die > last_die);

    a_no_request_after_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        member_offer && int'(member_acc) == a |-> !aborted);

    c_acc_reuse :
    cover property (@(posedge clk) disable iff (!rst_n)
        evt_valid && evt_ready && evt_kind == REBUILD_ABORT && evt_job == acc_owner[a] &&
        flight != '0);

    a_return_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        !acc_idle[a] ##1 acc_idle[a] |-> flight == '0 && released == sections &&
        clean_here == '0);
  end

  // ---------------------------------------------------------------------------
  // Rebuild events: one abort a rebuild, never followed by a rebuilt codeword
  // ---------------------------------------------------------------------------
  logic [MAX_JOBS-1:0] abort_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_sent <= '0;
    end else if (evt_valid && evt_ready) begin
      abort_sent[evt_job] <= (evt_kind == REBUILD_ABORT);
    end
  end

  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_kind == REBUILD_ABORT |-> !abort_sent[evt_job]);

  a_abort_not_streamed :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_kind == REBUILD_STREAMED |-> !abort_sent[evt_job]);

  // ---------------------------------------------------------------------------
  // Result streams: a header, then exactly 65 beats
  // ---------------------------------------------------------------------------
  logic                  in_result;
  logic [BEAT_IDX_W-1:0] result_beat;
  logic [     JOB_W-1:0] result_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_result   <= 1'b0;
      result_beat <= '0;
      result_job  <= '0;
    end else if (res_valid && res_ready) begin
      if (res_hdr) begin
        in_result   <= 1'b1;
        result_beat <= '0;
        result_job  <= res_job;
      end else begin
        in_result   <= !res_last;
        result_beat <= result_beat + 1'b1;
      end
    end
  end

  a_res_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_hdr == !in_result);

  a_res_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_hdr |-> res_ok && res_path == PATH_REBUILD && res_iterations == '0 &&
      res_corrected == '0 && !res_last);

  a_res_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_hdr |-> res_job == result_job &&
      res_last == (result_beat == LAST_OUT_BEAT));

  a_res_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_last |-> res_data[BEAT_W-1:Z] == '0);

  // Cover points
  c_rebuild_streamed :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ready && evt_kind == REBUILD_STREAMED);

  c_rebuild_failed :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ready && evt_kind == REBUILD_FAILED);

  c_rebuild_abort :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ready && evt_kind == REBUILD_ABORT);

  c_member_failed :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt_result == MEMBER_FAILED);

  c_reset_rebuild :
  cover property (@(posedge clk) rst_n ##1 !rst_n && |acc_run);

  c_rebuild_k :
  cover property (@(posedge clk) disable iff (!rst_n) stream_take && stream_flip);

  c_rebuild_no_k :
  cover property (@(posedge clk) disable iff (!rst_n) stream_take && !stream_flip);

  c_rebuild_parity :
  cover property (@(posedge clk) disable iff (!rst_n) stream_take && stream_die == stream_parity);

endmodule

bind eu_xor eu_xor_chk #(
    .NUM_ACC  (NUM_ACC),
    .ACC_IDX_W(ACC_IDX_W),
    .REQ_W    ($bits(request_t))
) u_eu_xor_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       (rebuild.req_valid),
    .req_ready       (rebuild.req_ready),
    .req_fields      (queue_in),
    .queue_in_ready  (queue_in_ready),
    .evt_valid       (rebuild.evt_valid),
    .evt_ready       (rebuild.evt_ready),
    .evt_job         (rebuild.evt_job),
    .evt_kind        (rebuild.evt_kind),
    .evt_push        (evt_push),
    .evt_in_ready    (evt_in_ready),
    .member_valid    (member.req_valid),
    .member_ready    (member.req_ready),
    .member_parent   (member.req_parent),
    .member_acc      (member.req_acc),
    .member_die      (member.req_die),
    .member_block    (member.req_block),
    .member_page     (member.req_page),
    .member_cw       (member.req_cw),
    .member_ptype    (member.req_ptype),
    .member_deadline (member.req_deadline),
    .rpt_valid       (member.rpt_valid),
    .rpt_parent      (member.rpt_parent),
    .rpt_acc         (member.rpt_acc),
    .rpt_result      (member.rpt_result),
    .clean_push      (clean_push),
    .clean_push_ready(clean_push_ready),
    .beat_valid      (member_beat.valid),
    .beat_ready      (member_beat.ready),
    .beat_job        (member_beat.job),
    .beat_parent     (member_beat.parent),
    .beat_acc        (member_beat.acc),
    .beat_data       (member_beat.data),
    .beat_last       (member_beat.last),
    .bulk_req        (bulk_rd.req),
    .bulk_gnt        (bulk_rd.gnt),
    .bulk_slot       (bulk_rd.slot),
    .bulk_plane      (bulk_rd.plane),
    .bulk_beat       (bulk_rd.beat),
    .bulk_last       (bulk_rd.last),
    .bulk_rel        (bulk_rd.rel),
    .bulk_rvalid     (bulk_rd.rvalid),
    .tag_in_ready    (u_data.tag_in_ready),
    .clean_take      (u_data.clean_take),
    .held_valid      (u_data.held_valid),
    .res_valid       (res.valid),
    .res_ready       (res.ready),
    .res_hdr         (res.hdr),
    .res_job         (res.job),
    .res_ok          (res.ok),
    .res_path        (res.path),
    .res_iterations  (res.iterations),
    .res_corrected   (res.corrected),
    .res_data        (res.data),
    .res_last        (res.last),
    .stream_take     (u_data.stream_take),
    .stream_flip     (stream_flip),
    .stream_die      (acc_req[stream_acc].die),
    .stream_parity   (stripes[acc_req[stream_acc].group].parity),
    .acc_idle        (acc_idle),
    .acc_run         (acc_run),
    .acc_clear       (acc_clear),
    .acc_owner       (acc_owner)
);
