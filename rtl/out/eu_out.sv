// =============================================================================
// eu_out.sv : completion gate, CRC guard and host output
// =============================================================================

module eu_out
  import eu_pkg::*;
#(
    parameter int NUM_JOBS     = 256,
    parameter int NUM_SECTIONS = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
           eu_verdict_if.dst                  verdict,
           eu_ctx_if.dst                      ctx,
           eu_slot_rd_if.reader               clean_rd,
           eu_slot_rel_if.src                 rel,
           eu_dec_res_if.dst                  dec,
           eu_status_req_if.dst               status_req,
           eu_gate_clr_if.dst                 gate_clr,
           eu_note_if.src                     note,
           eu_member_beat_if.src              member,
    output logic                              host_tvalid,
    input  logic                              host_tready,
    output logic                 [BEAT_W-1:0] host_tdata,
    output logic                 [ TAG_W-1:0] host_tid,
    output eu_status_t                        host_tuser,
    output logic                              host_tlast,
    output eu_out_evt_t                       evt,
    output eu_out_stat_t                      stat
);

  // Clean notices are never held back, so their queue covers a long stall of
  // the notice port; the other sources wait for room instead.
  localparam int CLEAN_NOTE_DEPTH = 32;
  localparam int NOTE_DEPTH = 8;
  localparam int STATUS_DEPTH = 4;

  localparam int SEC_W = $clog2(NUM_SECTIONS);
  localparam int BUF_DEPTH = NUM_SECTIONS * HOST_BEATS;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int NOTE_CNT_W = $clog2(NOTE_DEPTH + 1);
  localparam int STATUS_CNT_W = $clog2(STATUS_DEPTH + 1);
  localparam int CLAIM_PORTS = 3;
  localparam int CLAIM_CLEAN = 0;
  localparam int CLAIM_DEC = 1;
  localparam int CLAIM_STATUS = 2;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             lost;
  } clean_note_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    note_src_e         src;
    note_result_e      result;
    logic [ITER_W-1:0] iterations;
  } note_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [TAG_W-1:0]  tid;
    eu_status_t        user;
    logic              last;
  } host_t;

  // ---------------------------------------------------------------------------
  // Context store and completion gate
  // ---------------------------------------------------------------------------
  logic  [            1:0]              ctx_rd_valid;
  logic  [            1:0][  JOB_W-1:0] ctx_rd_job;
  dest_e [            1:0]              ctx_rd_dest;
  logic  [            1:0][  TAG_W-1:0] ctx_rd_tag;
  logic  [            1:0][RETRY_W-1:0] ctx_rd_retries;
  logic  [CLAIM_PORTS-1:0]              claim_valid;
  logic  [CLAIM_PORTS-1:0][  JOB_W-1:0] claim_job;
  logic  [CLAIM_PORTS-1:0]              claim_won;
  logic                                 verdict_clean;

  assign verdict_clean   = verdict.valid && (verdict.verdict == VERDICT_CLEAN);
  assign ctx_rd_valid[0] = verdict_clean;
  assign ctx_rd_job[0]   = verdict.job;

  eu_out_ctx #(
      .NUM_JOBS(NUM_JOBS),
      .PORTS   (2)
  ) u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (ctx.valid),
      .wr_job    (ctx.job),
      .wr_dest   (ctx.info.dest),
      .wr_tag    (ctx.info.tag),
      .wr_retries(ctx.info.retries),
      .rd_valid  (ctx_rd_valid),
      .rd_job    (ctx_rd_job),
      .rd_dest   (ctx_rd_dest),
      .rd_tag    (ctx_rd_tag),
      .rd_retries(ctx_rd_retries)
  );

  eu_out_gate #(
      .NUM_JOBS(NUM_JOBS),
      .PORTS   (CLAIM_PORTS)
  ) u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_valid(claim_valid),
      .claim_job  (claim_job),
      .claim_won  (claim_won),
      .clr_valid  (gate_clr.valid),
      .clr_job    (gate_clr.job)
  );

  // ---------------------------------------------------------------------------
  // Clean bypass
  // ---------------------------------------------------------------------------
  logic               clean_note_valid;
  logic [  JOB_W-1:0] clean_note_job;
  logic               clean_note_lost;
  logic               clean_beat_valid;
  logic               clean_beat_ready;
  logic [ BEAT_W-1:0] clean_beat_data;
  logic [  TAG_W-1:0] clean_beat_tag;
  logic [RETRY_W-1:0] clean_beat_retries;
  logic               clean_beat_last;
  logic               clean_next_waiting;

  eu_out_clean u_clean (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand_valid  (verdict_clean),
      .cand_job    (verdict.job),
      .cand_slot   (verdict.slot),
      .cand_dest   (ctx_rd_dest[0]),
      .cand_tag    (ctx_rd_tag[0]),
      .cand_retries(ctx_rd_retries[0]),
      .claim_valid (claim_valid[CLAIM_CLEAN]),
      .claim_job   (claim_job[CLAIM_CLEAN]),
      .claim_won   (claim_won[CLAIM_CLEAN]),
      .note_valid  (clean_note_valid),
      .note_job    (clean_note_job),
      .note_lost   (clean_note_lost),
      .rel_valid   (rel.valid),
      .rel_slot    (rel.slot),
      .clean_rd    (clean_rd),
      .beat_valid  (clean_beat_valid),
      .beat_ready  (clean_beat_ready),
      .beat_data   (clean_beat_data),
      .beat_tag    (clean_beat_tag),
      .beat_retries(clean_beat_retries),
      .beat_last   (clean_beat_last),
      .next_waiting(clean_next_waiting)
  );

  // ---------------------------------------------------------------------------
  // Decoder results and the result buffer
  // ---------------------------------------------------------------------------
  logic                          note_room;
  // The present reservation count is for the checker
  // verilator lint_off UNUSEDSIGNAL
  logic         [           1:0] dec_note_reserved;
  // verilator lint_on UNUSEDSIGNAL
  logic         [           1:0] dec_reserved_next;
  logic                          dec_ctx_valid;
  logic         [     JOB_W-1:0] dec_ctx_job;
  logic                          dec_note_valid;
  logic         [     JOB_W-1:0] dec_note_job;
  note_result_e                  dec_note_result;
  logic         [    ITER_W-1:0] dec_note_iterations;
  logic                          dec_hdr_held;
  logic                          release_valid;
  logic                          release_member;
  logic         [     JOB_W-1:0] release_job;
  logic         [     SEC_W-1:0] release_section;
  logic         [     TAG_W-1:0] release_tag;
  eu_status_t                    release_status;
  logic                          host_free_valid;
  logic         [     SEC_W-1:0] host_free_section;
  logic                          member_free_valid;
  logic         [     SEC_W-1:0] member_free_section;
  logic                          buf_we;
  logic         [BUF_ADDR_W-1:0] buf_waddr;
  logic         [    BEAT_W-1:0] buf_wdata;
  logic                          buf_re;
  logic         [BUF_ADDR_W-1:0] buf_raddr;
  logic         [    BEAT_W-1:0] buf_rdata;
  logic                          host_buf_req;
  logic                          host_buf_gnt;
  logic         [BUF_ADDR_W-1:0] host_buf_raddr;
  logic                          dec_miscorrection;
  logic                          dec_rebuild_guard;
  logic                          dec_failed;

  eu_out_dec #(
      .NUM_SECTIONS(NUM_SECTIONS)
  ) u_dec (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec                (dec),
      .note_room          (note_room),
      .note_reserved      (dec_note_reserved),
      .reserved_next      (dec_reserved_next),
      .ctx_rd_valid       (dec_ctx_valid),
      .ctx_rd_job         (dec_ctx_job),
      .ctx_tag            (ctx_rd_tag[1]),
      .ctx_retries        (ctx_rd_retries[1]),
      .ctx_dest           (ctx_rd_dest[1]),
      .claim_valid        (claim_valid[CLAIM_DEC]),
      .claim_job          (claim_job[CLAIM_DEC]),
      .claim_won          (claim_won[CLAIM_DEC]),
      .note_valid         (dec_note_valid),
      .note_job           (dec_note_job),
      .note_result        (dec_note_result),
      .note_iterations    (dec_note_iterations),
      .hdr_held           (dec_hdr_held),
      .release_valid      (release_valid),
      .release_member     (release_member),
      .release_job        (release_job),
      .release_section    (release_section),
      .release_tag        (release_tag),
      .release_status     (release_status),
      .host_free_valid    (host_free_valid),
      .host_free_section  (host_free_section),
      .member_free_valid  (member_free_valid),
      .member_free_section(member_free_section),
      .buf_we             (buf_we),
      .buf_waddr          (buf_waddr),
      .buf_wdata          (buf_wdata),
      .miscorrection      (dec_miscorrection),
      .rebuild_guard      (dec_rebuild_guard),
      .dec_fail           (dec_failed),
      .sections_free      (stat.sections_free)
  );

  // Both ports are held off during reset, because before the first reset edge
  // the fill and decoder state can present an address beyond the buffer.
  eu_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BEAT_W)
  ) u_result_buf (
      .clk  (clk),
      .re   (rst_n && buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we   (rst_n && buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata)
  );

  // ---------------------------------------------------------------------------
  // Status requests, claimed one cycle after the context read
  // ---------------------------------------------------------------------------
  logic                          status_pending;
  logic                          status_pending_next;
  logic                          status_fresh;
  logic       [       JOB_W-1:0] status_job;
  outcome_e                      status_outcome;
  path_e                         status_path;
  logic       [      ITER_W-1:0] status_iterations;
  logic       [       TAG_W-1:0] status_tag_q;
  logic       [     RETRY_W-1:0] status_retries_q;
  logic       [       TAG_W-1:0] status_tag;
  logic       [     RETRY_W-1:0] status_retries;
  logic                          status_claim;
  logic                          status_accept;
  logic                          status_won;
  eu_status_t                    status_word;
  logic       [STATUS_CNT_W-1:0] status_count_next;
  logic       [  NOTE_CNT_W-1:0] note_count;
  logic       [  NOTE_CNT_W-1:0] note_count_next;
  logic                          status_room;

  // A decode notice takes the notice queue first, and a held decoder header
  // takes the notice room and the shared context port first.
  assign status_claim = status_pending && !dec_note_valid;
  assign status_req.ready = (!status_pending || status_claim) && note_room && status_room &&
      !dec_hdr_held;
  assign status_accept = status_req.valid && status_req.ready;
  assign status_pending_next = status_accept || (status_pending && !status_claim);

  // The notice room and the status room are flops loaded from the next
  // counts, so that dec.ready and status_req.ready leave a short cone of flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_room   <= 1'b1;
      status_room <= 1'b1;
    end else begin
      note_room <= (int'(note_count_next) + int'(dec_reserved_next) + int'(status_pending_next)) <
          NOTE_DEPTH;
      status_room <= (int'(status_count_next) + int'(status_pending_next)) < STATUS_DEPTH;
    end
  end

  assign ctx_rd_valid[1] = dec_ctx_valid || status_accept;
  assign ctx_rd_job[1] = dec_ctx_valid ? dec_ctx_job : status_req.job;

  assign status_tag = status_fresh ? ctx_rd_tag[1] : status_tag_q;
  assign status_retries = status_fresh ? ctx_rd_retries[1] : status_retries_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_pending <= 1'b0;
      status_fresh   <= 1'b0;
    end else begin
      status_pending <= status_pending_next;
      status_fresh   <= status_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (status_accept) begin
      status_job        <= status_req.job;
      status_outcome    <= status_req.outcome;
      status_path       <= status_req.path;
      status_iterations <= status_req.iterations;
    end
    if (status_fresh) begin
      status_tag_q     <= ctx_rd_tag[1];
      status_retries_q <= ctx_rd_retries[1];
    end
  end

  assign claim_valid[CLAIM_STATUS] = status_claim;
  assign claim_job[CLAIM_STATUS]   = status_job;
  assign status_won                = status_claim && claim_won[CLAIM_STATUS];

  always_comb begin
    status_word            = '0;
    status_word.outcome    = status_outcome;
    status_word.path       = status_path;
    status_word.retries    = status_retries;
    status_word.iterations = status_iterations;
  end

  // ---------------------------------------------------------------------------
  // Released sections and status beats
  // ---------------------------------------------------------------------------
  logic                    fill_beat_valid;
  logic                    fill_beat_ready;
  logic       [BEAT_W-1:0] fill_beat_data;
  logic       [ TAG_W-1:0] fill_beat_tag;
  eu_status_t              fill_beat_status;
  logic                    fill_beat_last;

  eu_out_fill #(
      .NUM_SECTIONS(NUM_SECTIONS),
      .STATUS_DEPTH(STATUS_DEPTH)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .section_valid    (release_valid && !release_member),
      .section_id       (release_section),
      .section_tag      (release_tag),
      .section_status   (release_status),
      .status_valid     (status_won),
      .status_tag       (status_tag),
      .status_status    (status_word),
      .status_count_next(status_count_next),
      .buf_req          (host_buf_req),
      .buf_gnt          (host_buf_gnt),
      .buf_raddr        (host_buf_raddr),
      .buf_rdata        (buf_rdata),
      .free_valid       (host_free_valid),
      .free_section     (host_free_section),
      .beat_valid       (fill_beat_valid),
      .beat_ready       (fill_beat_ready),
      .beat_data        (fill_beat_data),
      .beat_tag         (fill_beat_tag),
      .beat_status      (fill_beat_status),
      .beat_last        (fill_beat_last)
  );

  // ---------------------------------------------------------------------------
  // Released member sections
  // ---------------------------------------------------------------------------
  eu_out_member #(
      .NUM_SECTIONS(NUM_SECTIONS)
  ) u_member (
      .clk          (clk),
      .rst_n        (rst_n),
      .section_valid(release_valid && release_member),
      .section_id   (release_section),
      .section_job  (release_job),
      .section_tag  (release_tag),
      .host_req     (host_buf_req),
      .host_raddr   (host_buf_raddr),
      .host_gnt     (host_buf_gnt),
      .buf_re       (buf_re),
      .buf_raddr    (buf_raddr),
      .buf_rdata    (buf_rdata),
      .free_valid   (member_free_valid),
      .free_section (member_free_section),
      .member       (member)
  );

  // ---------------------------------------------------------------------------
  // Notices, clean ones first
  // ---------------------------------------------------------------------------
  clean_note_t clean_note_in;
  clean_note_t clean_note_next;
  logic        clean_note_next_valid;
  logic        clean_note_head_valid;
  logic        clean_note_pop;
  logic        clean_note_in_ready;
  note_t       note_in;
  note_t       note_next;
  logic        note_next_valid;
  logic        note_head_valid;
  logic        note_push;
  logic        note_pop;
  logic        note_in_ready;
  // The queue heads are for the checker
  // verilator lint_off UNUSEDSIGNAL
  clean_note_t clean_note_head;
  note_t       note_head;
  // verilator lint_on UNUSEDSIGNAL

  assign clean_note_in = '{job: clean_note_job, lost: clean_note_lost};

  eu_fifo_head #(
      .WIDTH($bits(clean_note_t)),
      .DEPTH(CLEAN_NOTE_DEPTH)
  ) u_clean_notes (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (clean_note_valid && clean_note_in_ready),
      .in_ready  (clean_note_in_ready),
      .in_data   (clean_note_in),
      .out_valid (clean_note_head_valid),
      .out_ready (clean_note_pop),
      .out_data  (clean_note_head),
      // The arbiter needs no fill level
      // verilator lint_off PINCONNECTEMPTY
      .count     (),
      // verilator lint_on PINCONNECTEMPTY
      .next_valid(clean_note_next_valid),
      .next_data (clean_note_next)
  );

  assign note_push = dec_note_valid || status_claim;

  always_comb begin
    if (dec_note_valid) begin
      note_in = '{
          job: dec_note_job,
          src: NOTE_DECODE,
          result: dec_note_result,
          iterations: dec_note_iterations
      };
    end else begin
      note_in = '{
          job: status_job,
          src: NOTE_STATUS,
          result: claim_won[CLAIM_STATUS] ? NOTE_DONE : NOTE_LOST,
          iterations: '0
      };
    end
  end

  eu_fifo_head #(
      .WIDTH($bits(note_t)),
      .DEPTH(NOTE_DEPTH)
  ) u_notes (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (note_push && note_in_ready),
      .in_ready  (note_in_ready),
      .in_data   (note_in),
      .out_valid (note_head_valid),
      .out_ready (note_pop),
      .out_data  (note_head),
      .count     (note_count),
      .next_valid(note_next_valid),
      .next_data (note_next)
  );

  assign clean_note_pop  = clean_note_head_valid && note.ready;
  assign note_pop        = !clean_note_head_valid && note_head_valid && note.ready;
  assign note_count_next = note_count + NOTE_CNT_W'(note_push && note_in_ready) -
      NOTE_CNT_W'(note_pop);

  // The port is loaded with the choice between the next heads of both queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note.valid <= 1'b0;
    end else begin
      note.valid <= clean_note_next_valid || note_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (clean_note_next_valid) begin
      note.job        <= clean_note_next.job;
      note.source     <= NOTE_BYPASS;
      note.result     <= clean_note_next.lost ? NOTE_LOST : NOTE_DONE;
      note.iterations <= '0;
    end else begin
      note.job        <= note_next.job;
      note.source     <= note_next.src;
      note.result     <= note_next.result;
      note.iterations <= note_next.iterations;
    end
  end

  // ---------------------------------------------------------------------------
  // Host output, clean beats first
  // ---------------------------------------------------------------------------
  host_t      host_in;
  host_t      host_head;
  logic       host_in_ready;
  eu_status_t clean_status;
  logic       clean_sel;
  logic       clean_fire;
  logic       fill_fire;
  logic       fill_turn;

  always_comb begin
    clean_status = '0;
    if (clean_beat_last) begin
      clean_status.outcome = OUTCOME_CLEAN;
      clean_status.path    = PATH_BYPASS;
      clean_status.retries = clean_beat_retries;
    end
  end

  // A clean completion that ends with another clean one waiting hands the
  // output to the waiting other completion until its last beat. Clean beats
  // otherwise win every beat, so a ready host never sees the turn.
  assign clean_sel  = clean_beat_valid && !fill_turn;
  assign clean_fire = clean_sel && host_in_ready;
  assign fill_fire  = fill_beat_valid && fill_beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_turn <= 1'b0;
    end else if (clean_fire && clean_beat_last && clean_next_waiting && fill_beat_valid) begin
      fill_turn <= 1'b1;
    end else if (fill_fire && fill_beat_last) begin
      fill_turn <= 1'b0;
    end
  end

  always_comb begin
    if (clean_sel) begin
      host_in = '{
          data: clean_beat_data,
          tid: clean_beat_tag,
          user: clean_status,
          last: clean_beat_last
      };
    end else begin
      host_in = '{
          data: fill_beat_data,
          tid: fill_beat_tag,
          user: fill_beat_status,
          last: fill_beat_last
      };
    end
  end

  assign clean_beat_ready = host_in_ready && !fill_turn;
  assign fill_beat_ready  = host_in_ready && !clean_sel;

  eu_skid #(
      .WIDTH($bits(host_t))
  ) u_host_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (clean_sel || fill_beat_valid),
      .in_ready (host_in_ready),
      .in_data  (host_in),
      .out_valid(host_tvalid),
      .out_ready(host_tready),
      .out_data (host_head)
  );

  assign host_tdata = host_head.data;
  assign host_tid   = host_head.tid;
  assign host_tuser = host_head.user;
  // The slice data register is not reset, so the last flag is gated with the
  // valid to keep the output known from reset
  assign host_tlast = host_tvalid && host_head.last;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [1:0] lost_now;
  logic [2:0] dup_total;
  logic [2:0] dup_backlog;
  logic       host_done;

  // Lost claims of one cycle are reported over the following cycles
  assign lost_now  = 2'(claim_valid[CLAIM_CLEAN] && !claim_won[CLAIM_CLEAN]) +
      2'(claim_valid[CLAIM_DEC] && !claim_won[CLAIM_DEC]) +
      2'(claim_valid[CLAIM_STATUS] && !claim_won[CLAIM_STATUS]);
  assign dup_total = dup_backlog + 3'(lost_now);
  assign host_done = host_tvalid && host_tready && host_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dup_backlog <= '0;
      evt         <= '0;
    end else begin
      dup_backlog <= dup_total - 3'(dup_total != '0);
      evt.dup_claim <= (dup_total != '0);
      evt.cpl_clean <= host_done && (host_tuser.outcome == OUTCOME_CLEAN);
      evt.cpl_corrected <= host_done && (host_tuser.outcome == OUTCOME_CORRECTED);
      evt.cpl_status    <= host_done && (host_tuser.outcome != OUTCOME_CLEAN) &&
          (host_tuser.outcome != OUTCOME_CORRECTED);
      evt.miscorrection <= dec_miscorrection;
      evt.rebuild_guard <= dec_rebuild_guard;
      evt.dec_fail <= dec_failed;
    end
  end

endmodule
