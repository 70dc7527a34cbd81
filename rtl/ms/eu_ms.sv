// =============================================================================
// eu_ms.sv : layered offset min-sum decoder
// =============================================================================

module eu_ms
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input eu_ms_cfg_t                      cfg,
    input logic             [MAX_JOBS-1:0] ended,
          eu_llr_if.dst                    llr,
          eu_dec_res_if.src                res
);

  localparam logic [BEAT_IDX_W-1:0] LAST_CW_BEAT = BEAT_IDX_W'(LAST_BEAT);
  localparam logic [ITER_W-1:0] ITER_CAP = ITER_W'(MS_MAX_ITER);
  localparam logic signed [LLR_W-1:0] LLR_FLOOR = -LLR_W'((1 << (LLR_W - 1)) - 1);
  localparam int HALF = BEAT_W / 2;

  typedef enum logic [2:0] {
    ST_LOAD,
    ST_BEGIN,
    ST_SKIP,
    ST_DECODE,
    ST_WAIT_OUT
  } state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                                         state;
  logic                                           load_open;
  logic                                           load_accept;
  logic                                           load_started;
  logic       [       JOB_W-1:0]                  job;
  logic       [       JOB_W-1:0]                  dec_job;
  logic                                           job_ended;
  logic       [  ITER_CNT_W-1:0]                  limit;
  logic       [ LANE_GROUPS-1:0][  MSG_MAG_W-1:0] offset;
  logic       [      ITER_W-1:0]                  cfg_iter;
  logic       [  ITER_CNT_W-1:0]                  iterations;
  logic                                           ok;
  logic                                           dec_start;
  logic                                           dec_abort;
  logic                                           stop;
  logic                                           release_next;
  logic       [  ITER_CNT_W-1:0]                  iterations_next;

  logic       [      BEAT_W-1:0]                  load_hard;
  post_vec_t                                      load_even;
  post_vec_t                                      load_odd;

  logic                                           drain_re;
  logic                                           drain_active;
  logic       [  BEAT_IDX_W-1:0]                  drain_beat;
  logic       [  BEAT_IDX_W-1:0]                  drain_raddr;
  logic                                           drain_valid;
  logic       [  BEAT_IDX_W-1:0]                  drain_beat_q;
  logic       [      BEAT_W-1:0]                  drain_hard;
  logic                                           fin_valid;
  logic                                           fin_ok;
  logic                                           unload_free;

  logic                                           load_valid;
  logic       [  BEAT_IDX_W-1:0]                  load_beat;
  post_vec_t                                      load_even_q;
  post_vec_t                                      load_odd_q;
  logic       [      BEAT_W-1:0]                  load_hard_q;

  logic       [             1:0]                  post_re;
  logic       [             1:0][POST_ADDR_W-1:0] post_raddr;
  post_vec_t                                      post_rdata      [2];
  logic       [             1:0]                  post_we;
  logic       [             1:0][POST_ADDR_W-1:0] post_waddr;
  post_vec_t                                      post_wdata      [2];
  logic       [             1:0]                  read_bank;

  logic       [      BEAT_W-1:0]                  chan_rdata;

  // The read issue is observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                           rd_post_re;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           rd_post_fetch;
  logic       [       COL_W-1:0]                  rd_post_col;
  logic                                           rd_sign_re;
  logic       [      SIDX_W-1:0]                  rd_sign_raddr;
  logic       [           Z-1:0]                  rd_sign_rdata;
  logic       [STATE_GROUPS-1:0]                  rd_state_re;
  logic       [STATE_GROUPS-1:0][    LAYER_W-1:0] rd_state_raddr;
  state_vec_t                                     rd_state_rdata;
  logic       [STATE_GROUPS-1:0]                  rd_state_we;
  logic       [STATE_GROUPS-1:0][    LAYER_W-1:0] rd_state_waddr;
  state_vec_t                                     rd_state_wdata;
  logic                                           rd_msg_we;
  logic       [  MSG_ADDR_W-1:0]                  rd_msg_waddr;
  msg_word_t                                      rd_msg_wdata;
  logic                                           token_next;
  hold_vec_t                                      token_state;

  logic                                           wr_msg_re;
  logic       [  MSG_ADDR_W-1:0]                  wr_msg_raddr;
  msg_word_t                                      wr_msg_rdata;
  logic                                           wr_sign_we;
  logic       [      SIDX_W-1:0]                  wr_sign_waddr;
  logic       [           Z-1:0]                  wr_sign_wdata;
  logic                                           wr_post_we;
  logic       [       COL_W-1:0]                  wr_post_col;
  post_vec_t                                      wr_post_wdata;
  write_tag_t [  WRITE_TAGS-1:0]                  wr_tags;
  logic                                           layer_done;
  logic                                           upd_valid;
  logic       [     LAYER_W-1:0]                  upd_row;
  logic       [  OTHER_ROWS-1:0]                  upd_other_valid;
  logic       [  OTHER_ROWS-1:0][    LAYER_W-1:0] upd_other_row;
  logic       [  OTHER_ROWS-1:0][    SHIFT_W-1:0] upd_other_shift;
  logic       [           Z-1:0]                  upd_delta;
  logic                                           upd_check;

  logic                                           check_valid;
  logic                                           check_zero;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign cfg_iter        = (cfg.max_iter > ITER_CAP) ? ITER_CAP : cfg.max_iter;
  assign iterations_next = iterations + 1'b1;
  assign stop            = check_zero || iterations_next == limit || job_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_LOAD;
      load_open    <= 1'b0;
      load_started <= 1'b0;
      job          <= '0;
      dec_job      <= '0;
      limit        <= '0;
      iterations   <= '0;
      ok           <= 1'b0;
      job_ended    <= 1'b0;
      dec_abort    <= 1'b0;
      drain_active <= 1'b0;
      drain_beat   <= '0;
    end else begin
      load_open    <= 1'b1;
      // The ended flag is registered to keep the job table off the stop path
      // of a running decode. The job is taken at the first of 73 beats.
      job_ended    <= ended[job];
      dec_abort    <= 1'b0;
      case (state)
        ST_LOAD: begin
          if (load_accept) begin
            load_started <= !llr.last;
            if (!load_started) begin
              job <= llr.job;
            end
            // A job ended by the last beat goes around the decode through
            // ST_SKIP, so dec_start depends on the state and the limit only.
            // This is the same sample of ended[job] that job_ended takes.
            if (llr.last) begin
              state <= ended[job] ? ST_SKIP : ST_BEGIN;
            end
          end
        end
        ST_BEGIN, ST_SKIP: begin
          dec_job    <= job;
          limit      <= ITER_CNT_W'(cfg_iter);
          iterations <= '0;
          ok         <= 1'b0;
          state      <= dec_start ? ST_DECODE : ST_WAIT_OUT;
        end
        // An ended job stops at the next zero test as if it reached the limit
        ST_DECODE: begin
          if (check_valid) begin
            iterations <= iterations_next;
            if (stop) begin
              ok        <= check_zero;
              dec_abort <= 1'b1;
              state     <= ST_WAIT_OUT;
            end
          end
        end
        ST_WAIT_OUT: begin
          if (unload_free) begin
            drain_active <= ok;
            drain_beat   <= '0;
            state        <= ST_LOAD;
          end
        end
        default: state <= ST_LOAD;
      endcase
      if (drain_active) begin
        if (drain_beat == LAST_CW_BEAT) begin
          drain_active <= 1'b0;
        end else begin
          drain_beat <= drain_beat + 1'b1;
        end
      end
    end
  end

  // Offset, one copy a lane group
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_offset
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offset[g] <= '0;
      end else if (state == ST_BEGIN || state == ST_SKIP) begin
        offset[g] <= cfg.offset;
      end
    end
  end

  assign dec_start   = (state == ST_BEGIN) && (cfg_iter != '0);

  // The write engine holds the release flop, so it takes the next value
  assign release_next = (state == ST_DECODE) && check_valid && !stop;

  // The next codeword loads behind the read-out of the last one. Beat b is
  // read out one cycle or more before the load can write it.
  assign llr.ready   = load_open && (state == ST_LOAD) && !(drain_active && drain_beat == '0);
  assign llr.idle    = llr.ready && !load_started;
  assign load_accept = llr.valid && llr.ready;

  // ---------------------------------------------------------------------------
  // Channel LLRs to posteriors
  // ---------------------------------------------------------------------------
  // An LLR of -16 is taken as -15, the range of the algorithm.
  always_comb begin
    for (int k = 0; k < Z; k++) begin
      logic signed [LLR_W-1:0] low;
      logic signed [LLR_W-1:0] high;
      low  = llr.llr[k];
      high = llr.llr[HALF+k];
      if (low < LLR_FLOOR) begin
        low = LLR_FLOOR;
      end
      if (high < LLR_FLOOR) begin
        high = LLR_FLOOR;
      end
      load_even[k] = POST_W'(low);
      load_odd[k]  = POST_W'(high);
    end
    for (int l = 0; l < BEAT_W; l++) begin
      load_hard[l] = llr.llr[l][LLR_W-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Posterior banks: even columns in bank 0, odd columns in bank 1
  // ---------------------------------------------------------------------------
  // Every port of a bank is driven from registers of its own, loaded a cycle
  // ahead from the load beat, the read-out, the read issue and the write
  // engine's stage 3, so no decision reaches the 32 macros of a bank in the
  // cycle it is taken. A loaded beat is written one cycle after it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      drain_re   <= 1'b0;
    end else begin
      load_valid <= load_accept;
      drain_re   <= drain_active;
    end
  end

  always_ff @(posedge clk) begin
    load_beat   <= llr.beat;
    load_even_q <= load_even;
    load_odd_q  <= load_odd;
    load_hard_q <= load_hard;
    drain_raddr <= drain_beat;
    read_bank   <= {read_bank[0], rd_post_col[0]};
  end

  for (genvar b = 0; b < 2; b++) begin : g_post_port
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        post_re[b] <= 1'b0;
        post_we[b] <= 1'b0;
      end else begin
        post_re[b] <= drain_active || (rd_post_fetch && (int'(rd_post_col[0]) == b));
        post_we[b] <= load_accept || (wr_tags[2].valid && (int'(wr_tags[2].col[0]) == b));
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      post_raddr[b] <= drain_active ? POST_ADDR_W'(drain_beat) : POST_ADDR_W'(rd_post_col[COL_W-1:1]);
      post_waddr[b] <= load_accept ? POST_ADDR_W'(llr.beat) : POST_ADDR_W'(wr_tags[2].col[COL_W-1:1]);
    end
  end

  assign post_wdata[0] = load_valid ? load_even_q : wr_post_wdata;
  assign post_wdata[1] = load_valid ? load_odd_q : wr_post_wdata;

  // The RAM ports are held off during reset, because before the first reset
  // edge the control state is unknown and could present any address.
  for (genvar b = 0; b < 2; b++) begin : g_post
    eu_ram_1r1w #(
        .DEPTH(CW_BEATS),
        .WIDTH(POST_VEC_W)
    ) u_post (
        .clk  (clk),
        .re   (rst_n && post_re[b]),
        .raddr(post_raddr[b]),
        .rdata(post_rdata[b]),
        .we   (rst_n && post_we[b]),
        .waddr(post_waddr[b]),
        .wdata(post_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Channel decisions for the corrected-bit count
  // ---------------------------------------------------------------------------
  eu_ram_1r1w #(
      .DEPTH(CW_BEATS),
      .WIDTH(BEAT_W)
  ) u_chan (
      .clk  (clk),
      .re   (rst_n && drain_re),
      .raddr(POST_ADDR_W'(drain_raddr)),
      .rdata(chan_rdata),
      .we   (rst_n && load_valid),
      .waddr(POST_ADDR_W'(load_beat)),
      .wdata(load_hard_q)
  );

  // ---------------------------------------------------------------------------
  // Check state and message memories
  // ---------------------------------------------------------------------------
  eu_ram_1r1w #(
      .DEPTH(SCHED_LEN),
      .WIDTH(Z)
  ) u_sign (
      .clk  (clk),
      .re   (rst_n && rd_sign_re),
      .raddr(rd_sign_raddr),
      .rdata(rd_sign_rdata),
      .we   (rst_n && wr_sign_we),
      .waddr(wr_sign_waddr),
      .wdata(wr_sign_wdata)
  );

  // Check state in lane groups, one set of port registers each
  for (genvar g = 0; g < STATE_GROUPS; g++) begin : g_state
    localparam int LOW = g * GROUP_LANES;
    localparam int LANES = (Z - LOW < GROUP_LANES) ? Z - LOW : GROUP_LANES;

    eu_ram_1r1w #(
        .DEPTH(BASE_ROWS),
        .WIDTH(LANES * CHECK_STATE_W)
    ) u_state (
        .clk  (clk),
        .re   (rst_n && rd_state_re[g]),
        .raddr(rd_state_raddr[g]),
        .rdata(rd_state_rdata[LOW+:LANES]),
        .we   (rst_n && rd_state_we[g]),
        .waddr(rd_state_waddr[g]),
        .wdata(rd_state_wdata[LOW+:LANES])
    );
  end

  eu_ram_1r1w #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(MSG_WORD_W)
  ) u_msg (
      .clk  (clk),
      .re   (rst_n && wr_msg_re),
      .raddr(wr_msg_raddr),
      .rdata(wr_msg_rdata),
      .we   (rst_n && rd_msg_we),
      .waddr(rd_msg_waddr),
      .wdata(rd_msg_wdata)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  eu_ms_read u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (dec_start),
      .abort      (dec_abort),
      .limit      (limit),
      .offset     (offset),
      .layer_done (layer_done),
      .write_tags (wr_tags),
      .commit     (wr_post_we),
      .commit_col (wr_post_col),
      .commit_post(wr_post_wdata),
      .post_re    (rd_post_re),
      .post_fetch (rd_post_fetch),
      .post_col   (rd_post_col),
      .post_rdata (post_rdata[read_bank[1]]),
      .sign_re    (rd_sign_re),
      .sign_raddr (rd_sign_raddr),
      .sign_rdata (rd_sign_rdata),
      .state_re   (rd_state_re),
      .state_raddr(rd_state_raddr),
      .state_rdata(rd_state_rdata),
      .state_we   (rd_state_we),
      .state_waddr(rd_state_waddr),
      .state_wdata(rd_state_wdata),
      .msg_we     (rd_msg_we),
      .msg_waddr  (rd_msg_waddr),
      .msg_wdata  (rd_msg_wdata),
      .token_next (token_next),
      .token_state(token_state)
  );

  eu_ms_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (dec_start),
      .abort          (dec_abort),
      .token_next     (token_next),
      .token_state    (token_state),
      .release_next   (release_next),
      .msg_re         (wr_msg_re),
      .msg_raddr      (wr_msg_raddr),
      .msg_rdata      (wr_msg_rdata),
      .sign_we        (wr_sign_we),
      .sign_waddr     (wr_sign_waddr),
      .sign_wdata     (wr_sign_wdata),
      .post_we        (wr_post_we),
      .post_col       (wr_post_col),
      .post_wdata     (wr_post_wdata),
      .write_tags     (wr_tags),
      .layer_done     (layer_done),
      .upd_valid      (upd_valid),
      .upd_row        (upd_row),
      .upd_other_valid(upd_other_valid),
      .upd_other_row  (upd_other_row),
      .upd_other_shift(upd_other_shift),
      .upd_delta      (upd_delta),
      .upd_check      (upd_check)
  );

  eu_ms_syn u_syn (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_accept),
      .load_first     (!load_started),
      .load_beat      (llr.beat),
      .load_hard      (load_hard),
      .upd_valid      (upd_valid),
      .upd_row        (upd_row),
      .upd_other_valid(upd_other_valid),
      .upd_other_row  (upd_other_row),
      .upd_other_shift(upd_other_shift),
      .upd_delta      (upd_delta),
      .upd_check      (upd_check),
      .check_valid    (check_valid),
      .check_zero     (check_zero)
  );

  // ---------------------------------------------------------------------------
  // Drain of the final decisions and output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
    end else begin
      drain_valid <= drain_re;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_re) begin
      drain_beat_q <= drain_raddr;
    end
  end

  always_comb begin
    for (int k = 0; k < Z; k++) begin
      drain_hard[k]      = post_rdata[0][k][POST_W-1];
      drain_hard[HALF+k] = post_rdata[1][k][POST_W-1];
    end
    if (drain_beat_q == LAST_CW_BEAT) begin
      drain_hard[BEAT_W-1:HALF] = '0;
    end
  end

  assign fin_valid = (drain_valid && drain_beat_q == LAST_CW_BEAT) ||
                     (state == ST_WAIT_OUT && unload_free && !ok);
  assign fin_ok = drain_valid;

  eu_ms_unload u_unload (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain_valid   (drain_valid),
      .drain_beat    (drain_beat_q),
      .drain_hard    (drain_hard),
      .drain_chan    (chan_rdata),
      .fin_valid     (fin_valid),
      .fin_job       (dec_job),
      .fin_ok        (fin_ok),
      .fin_iterations(ITER_W'(iterations)),
      .free          (unload_free),
      .res_valid     (res.valid),
      .res_ready     (res.ready),
      .res_hdr       (res.hdr),
      .res_job       (res.job),
      .res_ok        (res.ok),
      .res_iterations(res.iterations),
      .res_corrected (res.corrected),
      .res_data      (res.data),
      .res_last      (res.last)
  );

  assign res.path = PATH_MS;

endmodule
