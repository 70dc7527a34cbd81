// =============================================================================
// eu_enc.sv : write-path CRC and parity encoder
// =============================================================================

module eu_enc
  import eu_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enc_in_tvalid,
    output logic                     enc_in_tready,
    input  logic        [BEAT_W-1:0] enc_in_tdata,
    input  logic        [WTAG_W-1:0] enc_in_tid,
    input  logic                     enc_in_tlast,
    output logic                     enc_out_tvalid,
    input  logic                     enc_out_tready,
    output logic        [BEAT_W-1:0] enc_out_tdata,
    output logic        [WTAG_W-1:0] enc_out_tid,
    output logic                     enc_out_tuser,
    output logic                     enc_out_tlast,
    output eu_enc_evt_t              evt
);

  // Beats held between input and output, at most 64 so that a codeword only
  // reaches its parity stage after the previous one has left.
  localparam int STAGE_DEPTH = 8;
  localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);

  // Cycles from beat 64 at the source to the parity register
  localparam int PARITY_LEAD = 4;

  localparam int SYN_LAT = 2;
  localparam int HALF = BEAT_W / 2;
  localparam int STAGE_W = 1 + WTAG_W + BEAT_W;
  localparam int OUT_W = BEAT_W + WTAG_W + 2;
  localparam int PARITY_BEAT = META_BEAT + 1;
  localparam int PARITY_BEATS = CW_BEATS - PARITY_BEAT;
  localparam int PAIR_W = $clog2(PARITY_BEATS);
  localparam logic [PAIR_W-1:0] PAIR_BASE = PAIR_W'(PARITY_BEAT);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);
  localparam logic [BEAT_IDX_W-1:0] LAST_IDX = BEAT_IDX_W'(LAST_BEAT);

  typedef struct packed {
    logic              bad;
    logic [WTAG_W-1:0] tid;
    logic [BEAT_W-1:0] data;
  } stage_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [WTAG_W-1:0] tid;
    logic              user;
    logic              last;
  } out_t;

  // ---------------------------------------------------------------------------
  // Source: input beats, zero padding and overlong drop
  // ---------------------------------------------------------------------------
  logic [BEAT_IDX_W-1:0] src_beat;
  logic                  padding;
  logic                  dropping;
  logic                  cw_bad;
  logic [    WTAG_W-1:0] cw_tid;
  logic                  in_fire;
  logic                  in_take;
  logic                  src_fire;
  logic                  src_meta;
  logic [    BEAT_W-1:0] src_data;
  logic [    WTAG_W-1:0] src_tid;
  logic                  src_bad;
  logic                  short_end;
  logic                  long_end;
  logic                  padding_next;
  logic                  dropping_next;
  logic                  stage_in_ready;

  assign in_fire       = enc_in_tvalid && enc_in_tready;
  assign in_take       = in_fire && !dropping;
  assign src_fire      = in_take || (padding && stage_in_ready);
  assign src_meta      = (src_beat == META_IDX);
  assign short_end     = in_take && enc_in_tlast && !src_meta;
  assign long_end      = in_take && !enc_in_tlast && src_meta;
  assign src_bad       = cw_bad || long_end;
  assign src_tid       = (src_beat == '0) ? enc_in_tid : cw_tid;

  always_comb begin
    src_data = padding ? '0 : enc_in_tdata;
    if (src_meta) begin
      src_data[BEAT_W-1:META_W] = '0;
    end
  end

  always_comb begin
    padding_next  = padding;
    dropping_next = dropping;
    if (src_fire && src_meta) begin
      padding_next = 1'b0;
    end else if (short_end) begin
      padding_next = 1'b1;
    end
    if (long_end) begin
      dropping_next = 1'b1;
    end else if (in_fire && dropping && enc_in_tlast) begin
      dropping_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_beat <= '0;
      padding  <= 1'b0;
      dropping <= 1'b0;
      cw_bad   <= 1'b0;
      cw_tid   <= '0;
    end else begin
      padding  <= padding_next;
      dropping <= dropping_next;
      if (src_fire) begin
        src_beat <= src_meta ? '0 : src_beat + 1'b1;
        if (src_beat == '0) begin
          cw_tid <= enc_in_tid;
        end
      end
      if (src_fire && src_meta) begin
        cw_bad <= 1'b0;
      end else if (short_end) begin
        cw_bad <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CRCs, then the syndrome of columns 0 to 128 one cycle behind the source
  // ---------------------------------------------------------------------------
  logic                         crc_valid;
  logic [     CRC_W-1:0]        crc_a;
  logic [     CRC_W-1:0]        crc_b;
  logic                         syn_valid;
  logic [BEAT_IDX_W-1:0]        syn_beat;
  logic [    BEAT_W-1:0]        syn_held;
  logic [    BEAT_W-1:0]        syn_data;
  logic [ BASE_ROWS-1:0][Z-1:0] lambda;
  logic                         lambda_done;
  logic [ BASE_ROWS-1:0][Z-1:0] parity;

  eu_crc16_cw u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (src_fire),
      .beat       (src_beat),
      .data       (src_data),
      .final_valid(crc_valid),
      .crc_a      (crc_a),
      .crc_b      (crc_b)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= src_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (src_fire) begin
      syn_beat <= src_beat;
      syn_held <= src_data;
    end
  end

  always_comb begin
    syn_data = syn_held;
    if (crc_valid) begin
      syn_data[CRC_A_LSB+:CRC_W] = crc_a;
      syn_data[CRC_B_LSB+:CRC_W] = crc_b;
    end
  end

  eu_syn_acc #(
      .LAT(SYN_LAT)
  ) u_syn (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (syn_valid),
      .first   (syn_beat == '0),
      .last    (syn_beat == META_IDX),
      .beat    (syn_beat),
      .data    (syn_data),
      .syndrome(lambda),
      .done    (lambda_done)
  );

  eu_enc_parity u_parity (
      .lambda(lambda),
      .parity(parity)
  );

  // ---------------------------------------------------------------------------
  // Parity and CRC hold for the codeword at the output
  // ---------------------------------------------------------------------------
  logic [BASE_ROWS-1:0][Z-1:0] parity_q;
  logic [  2*CRC_W-1:0]        crc_q;
  logic                        parity_ready;
  logic                        parity_ready_next;
  logic                        parity_taken;

  assign parity_ready_next = lambda_done || (parity_ready && !parity_taken);

  always_ff @(posedge clk) begin
    if (lambda_done) begin
      parity_q <= parity;
    end
    if (crc_valid) begin
      crc_q <= {crc_b, crc_a};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_ready <= 1'b0;
    end else begin
      parity_ready <= parity_ready_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat staging
  // ---------------------------------------------------------------------------
  stage_t                   stage_in;
  stage_t                   stage_head;
  logic                     stage_valid;
  logic                     stage_pop;
  logic   [STAGE_CNT_W-1:0] stage_count;
  logic   [            1:0] stage_tails;
  logic                     head_meta;

  assign stage_in = '{bad: src_bad, tid: src_tid, data: src_data};

  eu_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (src_fire),
      .in_ready (stage_in_ready),
      .in_data  (stage_in),
      .out_valid(stage_valid),
      .out_ready(stage_pop),
      .out_data (stage_head),
      .count    (stage_count)
  );

  // Codeword ends (beat 64) held in the staging FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_tails <= '0;
    end else begin
      stage_tails <= stage_tails + 2'(src_fire && src_meta) - 2'(stage_pop && head_meta);
    end
  end

  // ---------------------------------------------------------------------------
  // Output sequencing, 73 beats a codeword
  // ---------------------------------------------------------------------------
  logic [  BEAT_IDX_W-1:0]             out_beat;
  logic [  BEAT_IDX_W-1:0]             out_beat_next;
  logic                                out_bad;
  logic [      WTAG_W-1:0]             out_tid;
  logic                                out_can;
  logic                                out_fire;
  logic                                out_in_ready;
  out_t                                out_next;
  out_t                                out_head;
  logic [      PAIR_W-1:0]             parity_pair;
  logic [PARITY_BEATS-1:0][BEAT_W-1:0] parity_beats;

  assign head_meta   = (out_beat == META_IDX);
  assign parity_pair = out_beat[PAIR_W-1:0] - PAIR_BASE;

  // Beats 65 to 72 carry columns 130 to 144, the upper half of beat 72 is zero
  for (genvar pair = 0; pair < PARITY_BEATS; pair++) begin : g_parity_beat
    assign parity_beats[pair][HALF-1:0] = parity_q[2*pair+1];
    if (pair < PARITY_BEATS - 1) begin : g_pair
      assign parity_beats[pair][BEAT_W-1:HALF] = parity_q[2*pair+2];
    end else begin : g_single
      assign parity_beats[pair][BEAT_W-1:HALF] = '0;
    end
  end

  // A codeword is held back until the parity can follow its beat 64 directly
  always_comb begin
    if (out_beat < META_IDX) begin
      out_can = stage_valid && ((int'(stage_count) >= PARITY_LEAD) || (stage_tails != '0));
    end else if (head_meta) begin
      out_can = stage_valid && parity_ready;
    end else begin
      out_can = parity_ready;
    end
  end

  always_comb begin
    out_next.tid  = stage_head.tid;
    out_next.last = (out_beat == LAST_IDX);
    out_next.user = out_next.last && out_bad;
    if (out_beat < META_IDX) begin
      out_next.data = stage_head.data;
    end else if (head_meta) begin
      out_next.data = {parity_q[0], crc_q, stage_head.data[META_W-1:0]};
    end else begin
      out_next.tid  = out_tid;
      out_next.data = parity_beats[parity_pair];
    end
  end

  assign out_fire      = out_can && out_in_ready;
  assign out_beat_next = !out_fire ? out_beat : (out_next.last ? '0 : out_beat + 1'b1);
  assign stage_pop     = out_fire && (out_beat <= META_IDX);
  assign parity_taken  = out_fire && out_next.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= '0;
      out_bad  <= 1'b0;
      out_tid  <= '0;
    end else if (out_fire) begin
      out_beat <= out_beat_next;
      if (head_meta) begin
        out_bad <= stage_head.bad;
        out_tid <= stage_head.tid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input ready, one cycle ahead
  // ---------------------------------------------------------------------------
  // enc_in_tready is a flop loaded with the next cycle's value of
  // dropping || (!padding && stage_in_ready). The stage ready needs the pop
  // only when the stage is full, and a full stage always has its parity lead,
  // so the pop then depends on the output beat, the parity flag and the room
  // in u_out_skid alone. The skid room follows the eu_skid rule: free after a
  // load, otherwise taken by a push.
  logic [STAGE_CNT_W-1:0] stage_count_next;
  logic                   out_room_next;
  logic                   full_pop_next;
  logic                   in_ready_next;

  assign stage_count_next = stage_count + STAGE_CNT_W'(src_fire) - STAGE_CNT_W'(stage_pop);
  assign out_room_next    = enc_out_tready || !enc_out_tvalid || (out_in_ready && !out_can);
  assign full_pop_next    = out_room_next &&
      ((out_beat_next < META_IDX) || ((out_beat_next == META_IDX) && parity_ready_next));
  assign in_ready_next    = dropping_next || (!padding_next &&
      ((int'(stage_count_next) != STAGE_DEPTH) || full_pop_next));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_in_tready <= 1'b1;
    end else begin
      enc_in_tready <= in_ready_next;
    end
  end

  eu_skid #(
      .WIDTH(OUT_W)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_can),
      .in_ready (out_in_ready),
      .in_data  (out_next),
      .out_valid(enc_out_tvalid),
      .out_ready(enc_out_tready),
      .out_data (out_head)
  );

  assign enc_out_tdata = out_head.data;
  assign enc_out_tid   = out_head.tid;
  assign enc_out_tuser = out_head.user;
  assign enc_out_tlast = out_head.last;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.done         <= enc_out_tvalid && enc_out_tready && enc_out_tlast;
      evt.length_error <= src_fire && src_meta && src_bad;
    end
  end

endmodule
