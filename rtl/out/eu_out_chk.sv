// =============================================================================
// eu_out_chk.sv : eu_out gate, section, stream and notice rules
// =============================================================================

module eu_out_chk
  import eu_pkg::*;
#(
    parameter int NUM_JOBS     = 256,
    parameter int NUM_SECTIONS = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // Context writes and clean verdicts
    input logic                                             ctx_write,
    input logic       [               JOB_W-1:0]            ctx_job,
    input dest_e                                            ctx_dest,
    input logic       [               TAG_W-1:0]            ctx_tag,
    input logic                                             verdict_clean,
    input logic       [               JOB_W-1:0]            verdict_job,
    // Gate
    input logic       [                     2:0]            claim_valid,
    input logic       [                     2:0][JOB_W-1:0] claim_job,
    input logic       [                     2:0]            claim_won,
    input logic                                             clr_valid,
    input logic       [               JOB_W-1:0]            clr_job,
    // Notices
    input logic                                             clean_note_valid,
    input logic                                             clean_note_in_ready,
    input logic                                             note_push,
    input logic                                             note_in_ready,
    input logic                                             dec_note_valid,
    input logic                                             status_accept,
    input logic                                             status_claim,
    input logic                                             note_valid,
    input logic       [               JOB_W-1:0]            note_job,
    input note_src_e                                        note_source,
    input note_result_e                                     note_result,
    input logic       [              ITER_W-1:0]            note_iterations,
    input logic                                             head_valid,
    input logic       [               JOB_W-1:0]            head_job,
    input note_src_e                                        head_source,
    input note_result_e                                     head_result,
    input logic       [              ITER_W-1:0]            head_iterations,
    input logic                                             note_room,
    input logic                                             note_room_now,
    input logic                                             status_room,
    input logic                                             status_room_now,
    // Decoder intake
    input logic                                             dec_valid,
    input logic                                             dec_ready,
    input logic                                             dec_hdr,
    input logic                                             dec_ok,
    input logic                                             dec_last,
    input logic       [              BEAT_W-1:0]            dec_data,
    input logic                                             dec_in_data,
    input logic                                             dec_hdr_ok_held,
    input logic       [          BEAT_IDX_W-1:0]            dec_beat,
    input logic       [$clog2(NUM_SECTIONS)-1:0]            dec_section,
    // Section accounting
    input logic       [        NUM_SECTIONS-1:0]            free_mask,
    input logic       [                     1:0]            finish_valid,
    input logic       [                     1:0]            finish_check,
    input logic                                             fill_active,
    input logic                                             fill_load,
    input logic       [$clog2(NUM_SECTIONS)-1:0]            fill_section,
    input logic                                             release_valid,
    input logic                                             release_member,
    input logic       [               JOB_W-1:0]            release_job,
    input logic       [$clog2(NUM_SECTIONS)-1:0]            release_section,
    input logic                                             section_in_ready,
    input logic                                             status_in_ready,
    input logic                                             status_push,
    // Clean reader
    input logic                                             clean_req,
    input logic                                             clean_gnt,
    input logic                                             clean_last,
    input logic                                             clean_rel,
    input logic                                             clean_rvalid,
    input logic                                             clean_expect,
    input logic                                             clean_flight_room,
    input logic                                             clean_buf_ready,
    input logic                                             clean_queue_push,
    input logic                                             clean_queue_ready,
    input logic                                             fill_push,
    input logic                                             fill_buf_ready,
    // Member reader and the shared read port
    input logic                                             member_load,
    input logic       [$clog2(NUM_SECTIONS)-1:0]            member_load_section,
    input logic                                             member_queue_ready,
    input logic                                             member_push,
    input logic                                             member_buf_ready,
    input logic       [$clog2(NUM_SECTIONS)-1:0]            member_head_section,
    input logic                                             host_read_req,
    input logic                                             host_read_gnt,
    input logic                                             member_read_gnt,
    input logic       [                     2:0]            dup_backlog,
    input logic                                             dup_event,
    input logic       [            NUM_JOBS-1:0]            gate_completed,
    // Output arbiter
    input logic                                             clean_fire,
    input logic                                             clean_beat_last,
    input logic                                             clean_next_waiting,
    input logic                                             fill_beat_valid,
    input logic                                             fill_fire,
    input logic                                             fill_beat_last,
    // Host stream
    input logic                                             host_tvalid,
    input logic                                             host_tready,
    input logic       [              BEAT_W-1:0]            host_tdata,
    input logic       [               TAG_W-1:0]            host_tid,
    input eu_status_t                                       host_tuser,
    input logic                                             host_tlast,
    // Member stream
    input logic                                             member_valid,
    input logic                                             member_ready,
    input logic       [               JOB_W-1:0]            member_job,
    input logic       [               JOB_W-1:0]            member_parent,
    input logic       [               ACC_W-1:0]            member_acc,
    input logic       [              BEAT_W-1:0]            member_data,
    input logic                                             member_last
);

  localparam int ADDR_W = $clog2(NUM_JOBS);

  // ---------------------------------------------------------------------------
  // One winning claim a job between gate clears
  // ---------------------------------------------------------------------------
  logic [NUM_JOBS-1:0] won_seen;
  logic [NUM_JOBS-1:0] won_after_clear;
  logic                second_win;
  logic [         2:0] claim_free;
  logic [         2:0] lost_claims;
  int                  dup_open;

  always_comb begin
    won_after_clear = won_seen;
    if (clr_valid) begin
      won_after_clear[clr_job[ADDR_W-1:0]] = 1'b0;
    end
    second_win = 1'b0;
    claim_free = '0;
    for (int port = 0; port < 3; port++) begin
      claim_free[port] = !won_after_clear[claim_job[port][ADDR_W-1:0]];
      if (claim_valid[port] && claim_won[port]) begin
        second_win = second_win || won_after_clear[claim_job[port][ADDR_W-1:0]];
      end
      if (claim_valid[port]) begin
        won_after_clear[claim_job[port][ADDR_W-1:0]] = 1'b1;
      end
    end
  end

  assign lost_claims = claim_valid & ~claim_won;

  // Dropped claims not yet reported by a dup_claim event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      won_seen <= '0;
      dup_open <= 0;
    end else begin
      won_seen <= won_after_clear;
      dup_open <= dup_open + $countones(lost_claims) - int'(dup_event);
    end
  end

  a_one_win :
  assert property (@(posedge clk) disable iff (!rst_n) !second_win);

  // The first claim of a job since its clear wins, and every other is dropped
  a_first_claim_wins :
  assert property (@(posedge clk) disable iff (!rst_n) claim_won == (claim_valid & claim_free));

  // A won completion stays recorded until its job is cleared
  a_completion_held :
  assert property (@(posedge clk) disable iff (!rst_n) gate_completed == won_seen);

  // Each dropped claim raises exactly one dup_claim event
  a_dup_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      dup_open == int'(dup_backlog) + int'(dup_event));

  a_dup_reported :
  assert property (@(posedge clk) disable iff (!rst_n) lost_claims != '0 |=> dup_event);

  // ---------------------------------------------------------------------------
  // Section conservation
  // ---------------------------------------------------------------------------
  int   held;
  int   queued_sections;
  int   member_sections;
  logic member_free;

  assign member_free = member_valid && member_ready && member_last;

  // Host sections between release and their read, member sections between
  // release and their last beat taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_sections <= 0;
      member_sections <= 0;
    end else begin
      queued_sections <= queued_sections + int'(release_valid && !release_member) - int'(fill_load);
      member_sections <= member_sections + int'(release_valid && release_member) -
          int'(member_free);
    end
  end

  always_comb begin
    held = int'(dec_in_data) + queued_sections + int'(fill_active) + member_sections;
    for (int stage = 0; stage < 2; stage++) begin
      held += int'(finish_valid[stage] && finish_check[stage]);
    end
    for (int sec = 0; sec < NUM_SECTIONS; sec++) begin
      held += int'(free_mask[sec]);
    end
  end

  a_sections :
  assert property (@(posedge clk) disable iff (!rst_n) held == NUM_SECTIONS);

  a_section_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_member |-> section_in_ready);

  a_member_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && release_member |-> member_queue_ready);

  a_status_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> status_in_ready);

  // ---------------------------------------------------------------------------
  // Only sections whose CRCs match leave for the host (bit-serial recheck)
  // ---------------------------------------------------------------------------
  logic [       CRC_W-1:0] shadow_a;
  logic [       CRC_W-1:0] shadow_b;
  logic [NUM_SECTIONS-1:0] section_good;

  function automatic logic [CRC_W-1:0] crc_bits(logic [CRC_W-1:0] crc, logic [BEAT_W-1:0] bits,
                                                int first, int count);
    logic feedback;
    for (int i = first; i < first + count; i++) begin
      feedback = crc[CRC_W-1] ^ bits[i];
      crc      = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  always_ff @(posedge clk) begin
    logic [CRC_W-1:0] final_a;
    logic [CRC_W-1:0] final_b;
    if (!rst_n) begin
      shadow_a     <= CRC_INIT;
      shadow_b     <= CRC_INIT;
      section_good <= '0;
    end else if (dec_valid && dec_ready && !dec_hdr) begin
      if (dec_beat == '0) begin
        shadow_a <= crc_bits(CRC_INIT, dec_data, 0, BEAT_W);
        shadow_b <= CRC_INIT;
      end else if (int'(dec_beat) < CRC_A_BEATS) begin
        shadow_a <= crc_bits(shadow_a, dec_data, 0, BEAT_W);
      end else if (int'(dec_beat) < USER_BEATS) begin
        shadow_b <= crc_bits(shadow_b, dec_data, 0, BEAT_W);
      end
      if (dec_last) begin
        final_a = crc_bits(shadow_a, dec_data, META_A_LSB, META_HALF_W);
        final_b = crc_bits(shadow_b, dec_data, META_B_LSB, META_HALF_W);
        section_good[dec_section] <= (int'(dec_beat) == META_BEAT) &&
            (final_a == dec_data[CRC_A_LSB+:CRC_W]) && (final_b == dec_data[CRC_B_LSB+:CRC_W]);
      end
    end
  end

  a_guarded_release :
  assert property (@(posedge clk) disable iff (!rst_n) fill_load |-> section_good[fill_section]);

  a_guarded_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_load |-> section_good[member_load_section]);

  // ---------------------------------------------------------------------------
  // Decoder result shape
  // ---------------------------------------------------------------------------
  a_dec_header_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_hdr == !(dec_in_data || dec_hdr_ok_held));

  // The beat count is only meaningful once the held header has its section
  a_dec_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_hdr && dec_in_data |-> dec_last == (int'(dec_beat) == META_BEAT));

  a_dec_fail_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_hdr |-> dec_last == !dec_ok);

  // ---------------------------------------------------------------------------
  // One notice a clean host verdict, decoder result and status request
  // ---------------------------------------------------------------------------
  dest_e [NUM_JOBS-1:0] dest_seen;
  logic                 expect_clean_note;
  int                   dec_open;
  int                   status_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dest_seen         <= '0;
      expect_clean_note <= 1'b0;
      dec_open          <= 0;
      status_open       <= 0;
    end else begin
      if (ctx_write) begin
        dest_seen[ctx_job[ADDR_W-1:0]] <= ctx_dest;
      end
      expect_clean_note <= verdict_clean && ((ctx_write && ctx_job == verdict_job) ?
          (ctx_dest == DEST_HOST) : (dest_seen[verdict_job[ADDR_W-1:0]] == DEST_HOST));
      dec_open <= dec_open + int'(dec_valid && dec_ready && dec_hdr) - int'(dec_note_valid);
      status_open <= status_open + int'(status_accept) - int'(status_claim);
    end
  end

  a_clean_note :
  assert property (@(posedge clk) disable iff (!rst_n) clean_note_valid == expect_clean_note);

  // One header held, two outcomes in the finish stages
  a_dec_note_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dec_open >= 0 && dec_open <= 3);

  a_status_note_bound :
  assert property (@(posedge clk) disable iff (!rst_n) status_open >= 0 && status_open <= 1);

  a_clean_note_room :
  assert property (@(posedge clk) disable iff (!rst_n) clean_note_valid |-> clean_note_in_ready);

  a_note_room :
  assert property (@(posedge clk) disable iff (!rst_n) note_push |-> note_in_ready);

  // The notice port and the room flags, loaded a cycle ahead, equal the
  // values formed from the present queue heads and counts
  a_note_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) note_valid == head_valid);

  a_note_word_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_valid |-> note_job == head_job && note_source == head_source &&
      note_result == head_result && note_iterations == head_iterations);

  a_note_room_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) note_room == note_room_now);

  a_status_room_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) status_room == status_room_now);

  a_dup_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) dup_backlog < 3'd6);

  // ---------------------------------------------------------------------------
  // Clean reader
  // ---------------------------------------------------------------------------
  a_clean_rel_last :
  assert property (@(posedge clk) disable iff (!rst_n) clean_req && clean_rel |-> clean_last);

  // Read data comes back in request order, one beat for each read taken
  a_clean_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) clean_rvalid |-> clean_expect);

  a_clean_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n) clean_rvalid |-> clean_buf_ready);

  a_clean_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) clean_queue_push |-> clean_queue_ready);

  a_fill_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_buf_ready);

  a_clean_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) clean_req && clean_gnt |-> clean_flight_room);

  // ---------------------------------------------------------------------------
  // Output arbiter
  // ---------------------------------------------------------------------------
  // A waiting other beat sees at most one clean completion pass when the host
  // takes every beat. The second one is allowed for a clean claim that lands
  // just after a clean end while the host stalls through the gap.
  localparam int FILL_WAIT_BEATS = 2 * HOST_BEATS;

  logic [7:0] clean_passed;
  logic       other_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_passed <= '0;
    end else if (!fill_beat_valid || fill_fire) begin
      clean_passed <= '0;
    end else if (clean_fire) begin
      clean_passed <= clean_passed + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_owed <= 1'b0;
    end else if (clean_fire && clean_beat_last && clean_next_waiting && fill_beat_valid) begin
      other_owed <= 1'b1;
    end else if (fill_fire && fill_beat_last) begin
      other_owed <= 1'b0;
    end
  end

  a_fill_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(clean_passed) <= FILL_WAIT_BEATS);

  a_other_sent_whole :
  assert property (@(posedge clk) disable iff (!rst_n) other_owed |-> !clean_fire);

  // ---------------------------------------------------------------------------
  // Destination of released sections
  // ---------------------------------------------------------------------------
  logic  [    NUM_JOBS-1:0][TAG_W-1:0] tag_seen;
  dest_e [NUM_SECTIONS-1:0]            section_dest;
  logic  [NUM_SECTIONS-1:0][JOB_W-1:0] section_job;
  logic  [NUM_SECTIONS-1:0][TAG_W-1:0] section_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_seen     <= '0;
      section_dest <= '0;
      section_job  <= '0;
      section_tag  <= '0;
    end else begin
      if (ctx_write) begin
        tag_seen[ctx_job[ADDR_W-1:0]] <= ctx_tag;
      end
      if (release_valid) begin
        section_dest[release_section] <= dest_seen[release_job[ADDR_W-1:0]];
        section_job[release_section]  <= release_job;
        section_tag[release_section]  <= tag_seen[release_job[ADDR_W-1:0]];
      end
    end
  end

  a_host_section_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_load |-> section_dest[fill_section] == DEST_HOST);

  a_member_section_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_load |-> section_dest[member_load_section] == DEST_MEMBER);

  // ---------------------------------------------------------------------------
  // Shared read port
  // ---------------------------------------------------------------------------
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_read_gnt && member_read_gnt));

  a_host_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_req && !host_read_gnt |=> !host_read_req || host_read_gnt);

  a_member_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n) member_push |-> member_buf_ready);

  // ---------------------------------------------------------------------------
  // Member stream
  // ---------------------------------------------------------------------------
  logic           [BEAT_IDX_W-1:0] member_beats;
  int                              member_open;
  // The zero field of the tag is not checked
  // verilator lint_off UNUSEDSIGNAL
  eu_member_tag_t                  head_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_beats <= '0;
      member_open  <= 0;
    end else begin
      if (member_valid && member_ready) begin
        member_beats <= member_last ? '0 : member_beats + 1'b1;
      end
      member_open <= member_open + int'(release_valid && release_member) - int'(member_free);
    end
  end

  a_member_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid && !member_ready |=> member_valid && $stable(
      {member_job, member_parent, member_acc, member_data, member_last}
  ));

  a_member_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid |-> member_last == (int'(member_beats) == META_BEAT));

  a_member_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid |-> member_open > 0 && member_open <= NUM_SECTIONS);

  a_member_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid |-> section_dest[member_head_section] == DEST_MEMBER &&
      member_job == section_job[member_head_section]);

  assign head_tag = eu_member_tag_t'(section_tag[member_head_section]);

  a_member_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid |-> member_parent == head_tag.parent && member_acc == head_tag.acc);

  a_member_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_valid && member_last |-> member_data[BEAT_W-1:Z] == '0);

  // ---------------------------------------------------------------------------
  // Host stream
  // ---------------------------------------------------------------------------
  a_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_tvalid && !host_tready |=> host_tvalid && $stable(
      {host_tdata, host_tid, host_tuser, host_tlast}
  ));

  a_host_user_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_tvalid && !host_tlast |-> host_tuser == '0);

  a_host_meta_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_tvalid && host_tlast |-> host_tdata[BEAT_W-1:META_W] == '0);

  // Cover points
  c_bypass_fire :
  cover property (@(posedge clk) disable iff (!rst_n) clean_fire);

  c_host_stall :
  cover property (@(posedge clk) disable iff (!rst_n) host_tvalid && !host_tready);

  c_claim_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |(claim_valid & ~claim_won));

endmodule

bind eu_out eu_out_chk #(
    .NUM_JOBS    (NUM_JOBS),
    .NUM_SECTIONS(NUM_SECTIONS)
) u_eu_out_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctx_write          (ctx.valid),
    .ctx_job            (ctx.job),
    .ctx_dest           (ctx.info.dest),
    .ctx_tag            (ctx.info.tag),
    .verdict_clean      (verdict_clean),
    .verdict_job        (verdict.job),
    .claim_valid        (claim_valid),
    .claim_job          (claim_job),
    .claim_won          (claim_won),
    .clr_valid          (gate_clr.valid),
    .clr_job            (gate_clr.job),
    .clean_note_valid   (clean_note_valid),
    .clean_note_in_ready(clean_note_in_ready),
    .note_push          (note_push),
    .note_in_ready      (note_in_ready),
    .dec_note_valid     (dec_note_valid),
    .status_accept      (status_accept),
    .status_claim       (status_claim),
    .note_valid         (note.valid),
    .note_job           (note.job),
    .note_source        (note.source),
    .note_result        (note.result),
    .note_iterations    (note.iterations),
    .head_valid         (clean_note_head_valid || note_head_valid),
    .head_job           (clean_note_head_valid ? clean_note_head.job : note_head.job),
    .head_source        (clean_note_head_valid ? NOTE_BYPASS : note_head.src),
    .head_result        (clean_note_head_valid ? (clean_note_head.lost ? NOTE_LOST : NOTE_DONE) :
                             note_head.result),
    .head_iterations    (clean_note_head_valid ? '0 : note_head.iterations),
    .note_room          (note_room),
    .note_room_now      ((int'(note_count) + int'(dec_note_reserved) + int'(status_pending)) <
                             NOTE_DEPTH),
    .status_room        (status_room),
    .status_room_now    ((int'(u_fill.status_count) + int'(status_pending)) < STATUS_DEPTH),
    .dec_valid          (dec.valid),
    .dec_ready          (dec.ready),
    .dec_hdr            (dec.hdr),
    .dec_ok             (dec.ok),
    .dec_last           (dec.last),
    .dec_data           (dec.data),
    .dec_in_data        (u_dec.in_data),
    .dec_hdr_ok_held    (u_dec.hdr_held && u_dec.hdr.ok),
    .dec_beat           (u_dec.wr_beat),
    .dec_section        (u_dec.cur.section),
    .free_mask          (u_dec.free_mask),
    .finish_valid       (u_dec.finish_valid),
    .finish_check       ({u_dec.finish[1].check, u_dec.finish[0].check}),
    .fill_active        (u_fill.read_active),
    .fill_load          (u_fill.section_load),
    .fill_section       (u_fill.section_head.section),
    .release_valid      (release_valid),
    .release_member     (release_member),
    .release_job        (release_job),
    .release_section    (release_section),
    .section_in_ready   (u_fill.section_in_ready),
    .status_in_ready    (u_fill.status_in_ready),
    .status_push        (status_won),
    .clean_req          (clean_rd.req),
    .clean_gnt          (clean_rd.gnt),
    .clean_last         (clean_rd.last),
    .clean_rel          (clean_rd.rel),
    .clean_rvalid       (clean_rd.rvalid),
    .clean_expect       (u_clean.flight_valid),
    .clean_flight_room  (u_clean.flight_in_ready),
    .clean_buf_ready    (u_clean.buf_in_ready),
    .clean_queue_push   (u_clean.queue_push),
    .clean_queue_ready  (u_clean.queue_in_ready),
    .fill_push          (u_fill.issued.valid),
    .fill_buf_ready     (u_fill.buf_in_ready),
    .member_load        (u_member.section_pop),
    .member_load_section(u_member.section_head.section),
    .member_queue_ready (u_member.section_in_ready),
    .member_push        (u_member.issued_valid),
    .member_buf_ready   (u_member.buf_in_ready),
    .member_head_section(u_member.buf_head.owner.section),
    .host_read_req      (host_buf_req),
    .host_read_gnt      (host_buf_gnt),
    .member_read_gnt    (u_member.read_gnt),
    .dup_backlog        (dup_backlog),
    .dup_event          (evt.dup_claim),
    .gate_completed     (u_gate.completed),
    .clean_fire         (clean_fire),
    .clean_beat_last    (clean_beat_last),
    .clean_next_waiting (clean_next_waiting),
    .fill_beat_valid    (fill_beat_valid),
    .fill_fire          (fill_fire),
    .fill_beat_last     (fill_beat_last),
    .host_tvalid        (host_tvalid),
    .host_tready        (host_tready),
    .host_tdata         (host_tdata),
    .host_tid           (host_tid),
    .host_tuser         (host_tuser),
    .host_tlast         (host_tlast),
    .member_valid       (member.valid),
    .member_ready       (member.ready),
    .member_job         (member.job),
    .member_parent      (member.parent),
    .member_acc         (member.acc),
    .member_data        (member.data),
    .member_last        (member.last)
);
