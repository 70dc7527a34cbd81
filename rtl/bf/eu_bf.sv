// =============================================================================
// eu_bf.sv : bit-flipping decoder with two codeword buffers
// =============================================================================

module eu_bf
  import eu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  eu_bf_cfg_t                  cfg,
    input  logic                        job_valid,
    output logic                        job_ready,
    input  logic       [     JOB_W-1:0] job_id,
    input  logic       [    SLOT_W-1:0] job_slot,
    input  logic                        job_keep,
    output logic                        rd_req,
    output logic       [    SLOT_W-1:0] rd_slot,
    output plane_e                      rd_plane,
    output logic       [BEAT_IDX_W-1:0] rd_beat,
    output logic                        rd_last,
    output logic                        rd_rel,
    input  logic                        rd_gnt,
    input  logic                        rd_rvalid,
    input  logic       [    BEAT_W-1:0] rd_rdata,
    output logic                        res_valid,
    input  logic                        res_ready,
    output logic                        res_hdr,
    output logic       [     JOB_W-1:0] res_job,
    output logic                        res_ok,
    output logic       [    ITER_W-1:0] res_iterations,
    output logic       [    CORR_W-1:0] res_corrected,
    output logic       [    BEAT_W-1:0] res_data,
    output logic                        res_last
);

  localparam int BUFFERS = 2;
  localparam int WORD_W = 2 * BEAT_W;
  localparam logic [BEAT_IDX_W-1:0] LAST_CW_BEAT = BEAT_IDX_W'(LAST_BEAT);
  localparam logic [BEAT_IDX_W-1:0] TURN_READS = BEAT_IDX_W'(4);

  typedef enum logic [2:0] {
    BUF_IDLE,
    BUF_LOADING,
    BUF_LOADED,
    BUF_DECODING,
    BUF_DONE,
    BUF_UNLOADING,
    BUF_TURNING
  } buf_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  buf_state_e                                  buf_state         [BUFFERS];
  logic       [     JOB_W-1:0]                 buf_job           [BUFFERS];
  logic                                        buf_ok            [BUFFERS];
  logic       [    ITER_W-1:0]                 buf_iterations    [BUFFERS];
  logic       [    CORR_W-1:0]                 buf_corrected     [BUFFERS];

  logic       [   BUFFERS-1:0]                 ram_re;
  logic       [   BUFFERS-1:0][BEAT_IDX_W-1:0] ram_raddr;
  logic       [   BUFFERS-1:0][    WORD_W-1:0] ram_rdata;
  logic       [   BUFFERS-1:0]                 ram_we;
  logic       [   BUFFERS-1:0][BEAT_IDX_W-1:0] ram_waddr;
  logic       [   BUFFERS-1:0][    WORD_W-1:0] ram_wdata;

  logic                                        idle_any;
  logic                                        idle_buf;
  logic                                        loaded_any;
  logic                                        loaded_buf;
  logic                                        done_any;
  logic                                        done_buf;
  logic                                        turn_any;
  logic       [   BUFFERS-1:0]                 buf_loading;
  logic       [   BUFFERS-1:0]                 buf_unloading;

  logic                                        job_take;
  logic                                        take_buf;
  logic                                        take_turn;
  logic                                        turn_next;
  logic                                        issue_open;
  logic                                        issue_step;
  logic                                        read_ahead;
  logic                                        read_ahead_two;
  logic                                        load_active;
  logic                                        load_buf;
  logic       [    SLOT_W-1:0]                 load_slot;
  logic                                        load_keep;
  logic       [BEAT_IDX_W-1:0]                 load_issue;
  logic                                        load_issue_done;
  logic       [BEAT_IDX_W-1:0]                 load_recv;
  logic                                        load_write;
  logic       [ BASE_ROWS-1:0][         Z-1:0] load_syndrome;
  logic                                        load_done;

  logic                                        core_start;
  logic                                        core_busy;
  logic                                        dec_buf;
  logic                                        core_re;
  logic       [BEAT_IDX_W-1:0]                 core_raddr;
  logic                                        core_we;
  logic       [BEAT_IDX_W-1:0]                 core_waddr;
  logic       [    WORD_W-1:0]                 core_wdata;
  logic                                        core_done;
  logic                                        core_ok;
  logic       [    ITER_W-1:0]                 core_iterations;
  logic       [    CORR_W-1:0]                 core_corrected;

  logic                                        unload_start;
  logic                                        unload_active;
  logic                                        unload_buf;
  logic       [BEAT_IDX_W-1:0]                 unload_beat;
  logic       [     JOB_W-1:0]                 unload_job;
  logic                                        unload_ok;
  logic       [    ITER_W-1:0]                 unload_iterations;
  logic       [    CORR_W-1:0]                 unload_corrected;
  logic                                        unload_read;
  logic                                        unload_done;
  logic                                        inflight_buf;
  logic                                        inflight_last;
  logic       [    BEAT_W-1:0]                 unload_data;

  // ---------------------------------------------------------------------------
  // Buffer roles
  // ---------------------------------------------------------------------------
  always_comb begin
    idle_any   = 1'b0;
    idle_buf   = 1'b0;
    loaded_any = 1'b0;
    loaded_buf = 1'b0;
    done_any   = 1'b0;
    done_buf   = 1'b0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == BUF_IDLE) begin
        idle_any = 1'b1;
        idle_buf = 1'(unsigned'(b));
      end
      if (buf_state[b] == BUF_LOADED) begin
        loaded_any = 1'b1;
        loaded_buf = 1'(unsigned'(b));
      end
      if (buf_state[b] == BUF_DONE) begin
        done_any = 1'b1;
        done_buf = 1'(unsigned'(b));
      end
    end
  end

  // A buffer being unloaded takes its next job once TURN_READS beats have
  // been read. The header and first beat have then left the output FIFO, so
  // the result link is streaming and the load seldom waits for it while it
  // holds the bulk port.
  assign turn_any = unload_active && buf_state[unload_buf] == BUF_UNLOADING &&
      unload_beat >= TURN_READS;

  // A new load waits while the accumulator still holds the syndrome of a
  // loaded buffer that has not started decoding.
  assign job_ready = !load_active && !loaded_any && (idle_any || turn_any);
  assign job_take = job_valid && job_ready;
  assign take_turn = !idle_any;
  assign take_buf = idle_any ? idle_buf : unload_buf;
  assign core_start = !core_busy && loaded_any;
  assign unload_start = !unload_active && done_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        buf_state[b] <= BUF_IDLE;
      end
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        case (buf_state[b])
          BUF_IDLE: begin
            if (job_take && int'(take_buf) == b) begin
              buf_state[b] <= BUF_LOADING;
            end
          end
          BUF_LOADING: begin
            if (load_done && int'(load_buf) == b) begin
              buf_state[b] <= BUF_LOADED;
            end
          end
          BUF_LOADED: begin
            if (core_start && int'(loaded_buf) == b) begin
              buf_state[b] <= BUF_DECODING;
            end
          end
          BUF_DECODING: begin
            if (core_done && int'(dec_buf) == b) begin
              buf_state[b] <= BUF_DONE;
            end
          end
          BUF_DONE: begin
            if (unload_start && int'(done_buf) == b) begin
              buf_state[b] <= BUF_UNLOADING;
            end
          end
          BUF_UNLOADING: begin
            if (job_take && int'(take_buf) == b) begin
              buf_state[b] <= unload_done ? BUF_LOADING : BUF_TURNING;
            end else if (unload_done && int'(unload_buf) == b) begin
              buf_state[b] <= BUF_IDLE;
            end
          end
          BUF_TURNING: begin
            if (unload_done && int'(unload_buf) == b) begin
              buf_state[b] <= BUF_LOADING;
            end
          end
          default: begin
            buf_state[b] <= BUF_IDLE;
          end
        endcase
      end
    end
  end

  // Per-buffer job and result
  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (job_take && int'(take_buf) == b) begin
        buf_job[b] <= job_id;
      end
      if (core_done && int'(dec_buf) == b) begin
        buf_ok[b]         <= core_ok;
        buf_iterations[b] <= core_iterations;
        buf_corrected[b]  <= core_corrected;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffers: decision bits in the low half of a word, changed bits above
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buf_loading[b]   = buf_state[b] == BUF_LOADING || buf_state[b] == BUF_TURNING;
      buf_unloading[b] = buf_state[b] == BUF_UNLOADING || buf_state[b] == BUF_TURNING;
      if (buf_state[b] == BUF_DECODING) begin
        ram_re[b]    = core_re;
        ram_raddr[b] = core_raddr;
        ram_we[b]    = core_we;
        ram_waddr[b] = core_waddr;
        ram_wdata[b] = core_wdata;
      end else begin
        ram_re[b]    = unload_read && buf_unloading[b];
        ram_raddr[b] = unload_beat;
        ram_we[b]    = load_write && buf_loading[b];
        ram_waddr[b] = load_recv;
        ram_wdata[b] = {{BEAT_W{1'b0}}, rd_rdata};
      end
    end
  end

  // The ports are held off during reset, because before the first reset edge
  // the buffer states are unknown and would present addresses never written.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    eu_ram_1r1w #(
        .DEPTH(CW_BEATS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .re   (rst_n && ram_re[b]),
        .raddr(ram_raddr[b]),
        .rdata(ram_rdata[b]),
        .we   (rst_n && ram_we[b]),
        .waddr(ram_waddr[b]),
        .wdata(ram_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Load: hard plane through the bulk port, syndrome on the way in
  // ---------------------------------------------------------------------------
  assign rd_req     = load_active && !load_issue_done && issue_open;
  assign rd_slot    = load_slot;
  assign rd_plane   = PLANE_HARD;
  assign rd_beat    = load_issue;
  assign rd_last    = (load_issue == LAST_CW_BEAT);
  assign rd_rel     = rd_last && !load_keep;
  assign load_write = load_active && rd_rvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_active     <= 1'b0;
      load_buf        <= 1'b0;
      load_slot       <= '0;
      load_keep       <= 1'b0;
      load_issue      <= '0;
      load_issue_done <= 1'b0;
      load_recv       <= '0;
    end else if (job_take) begin
      load_active     <= 1'b1;
      load_buf        <= take_buf;
      load_slot       <= job_slot;
      load_keep       <= job_keep;
      load_issue      <= '0;
      load_issue_done <= 1'b0;
      load_recv       <= '0;
    end else begin
      if (rd_req && rd_gnt) begin
        if (rd_last) begin
          load_issue_done <= 1'b1;
        end else begin
          load_issue <= load_issue + 1'b1;
        end
      end
      if (load_write) begin
        load_recv <= load_recv + 1'b1;
      end
      if (load_done) begin
        load_active <= 1'b0;
      end
    end
  end

  // A turning buffer requests word w only once the unload has read it. The
  // gate is a register so that rd_req leaves from flops, and the two compares
  // cover a grant in this cycle or none.
  assign issue_step     = rd_req && rd_gnt && !rd_last;
  assign read_ahead     = unload_beat > load_issue;
  assign read_ahead_two = int'(unload_beat) > int'(load_issue) + 1;
  assign turn_next      = buf_state[load_buf] == BUF_TURNING && !unload_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_open <= 1'b0;
    end else if (job_take) begin
      issue_open <= !take_turn || unload_beat != '0;
    end else begin
      issue_open <= !turn_next || (issue_step ? read_ahead_two : read_ahead);
    end
  end

  eu_syn_acc #(
      .LAT(2)
  ) u_acc (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (load_write),
      .first   (load_recv == '0),
      .last    (load_recv == LAST_CW_BEAT),
      .beat    (load_recv),
      .data    (rd_rdata),
      .syndrome(load_syndrome),
      .done    (load_done)
  );

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_buf <= 1'b0;
    end else if (core_start) begin
      dec_buf <= loaded_buf;
    end
  end

  eu_bf_core u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .start          (core_start),
      .syn_load       (load_syndrome),
      .busy           (core_busy),
      .mem_re         (core_re),
      .mem_raddr      (core_raddr),
      .mem_rdata      (ram_rdata[dec_buf]),
      .mem_we         (core_we),
      .mem_waddr      (core_waddr),
      .mem_wdata      (core_wdata),
      .done           (core_done),
      .done_ok        (core_ok),
      .done_iterations(core_iterations),
      .done_corrected (core_corrected)
  );

  // ---------------------------------------------------------------------------
  // Unload: header, then the 65 systematic beats of a successful decode
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unload_buf        <= 1'b0;
      unload_job        <= '0;
      unload_ok         <= 1'b0;
      unload_iterations <= '0;
      unload_corrected  <= '0;
      inflight_buf      <= 1'b0;
    end else begin
      if (unload_read) begin
        inflight_buf <= unload_buf;
      end
      if (unload_start) begin
        unload_buf        <= done_buf;
        unload_job        <= buf_job[done_buf];
        unload_ok         <= buf_ok[done_buf];
        unload_iterations <= buf_iterations[done_buf];
        unload_corrected  <= buf_corrected[done_buf];
      end
    end
  end

  // Beat 64 carries column 128 only
  always_comb begin
    unload_data = ram_rdata[inflight_buf][BEAT_W-1:0];
    if (inflight_last) begin
      unload_data[BEAT_W-1:Z] = '0;
    end
  end

  eu_res_out u_res_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (unload_start),
      .hdr_job       (unload_job),
      .hdr_ok        (unload_ok),
      .hdr_iterations(unload_iterations),
      .hdr_corrected (unload_corrected),
      .active        (unload_active),
      .read          (unload_read),
      .beat          (unload_beat),
      .done          (unload_done),
      .rdata_last    (inflight_last),
      .rdata         (unload_data),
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
