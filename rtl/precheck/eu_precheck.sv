// =============================================================================
// eu_precheck.sv : hard-plane syndrome, CRC and zero-count verdict
// =============================================================================

module eu_precheck
  import eu_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input eu_pre_cfg_t      cfg,
          eu_beat_if.dst    beat,
          eu_verdict_if.src verdict
);

  localparam int SYN_LAT = 1;
  localparam int WEIGHT_PIPE = 3;
  localparam int HALF = BEAT_W / 2;
  localparam int BEAT_ZERO_W = $clog2(BEAT_W + 1);
  localparam int SYN_WEIGHT_W = $clog2(SYN_BITS + 1);

  // Rows that the last beat still touches, so every other row is final one
  // cycle earlier and its zero test can take a stage of its own.
  function automatic logic [BASE_ROWS-1:0] last_beat_rows();
    logic [BASE_ROWS-1:0] rows;
    rows = '0;
    for (int e = 0; e < eu_code_pkg::BEAT_SLOTS; e++) begin
      if (eu_code_pkg::BEAT_EDGE_VALID[LAST_BEAT][e]) begin
        rows[eu_code_pkg::BEAT_EDGE_ROW[LAST_BEAT][e]] = 1'b1;
      end
    end
    return rows;
  endfunction

  localparam logic [BASE_ROWS-1:0] LATE_ROWS = last_beat_rows();

  // ---------------------------------------------------------------------------
  // Input beat (cycle 1)
  // ---------------------------------------------------------------------------
  logic first_beat;
  logic plane_end;
  logic meta_beat;

  assign first_beat = (beat.beat == '0);
  assign plane_end  = beat.valid && beat.last && !beat.err;
  assign meta_beat  = (int'(beat.beat) == META_BEAT);

  // ---------------------------------------------------------------------------
  // Registered beat (cycle 2)
  // ---------------------------------------------------------------------------
  // The beat arrives late in cycle 1, so the syndrome and the zero count start
  // from this register. Both keep their cycle because the rotation and the
  // count each take the whole of cycle 2.
  logic                  stage_valid;
  logic                  stage_first;
  logic                  stage_last;
  logic [BEAT_IDX_W-1:0] stage_beat;
  logic [    BEAT_W-1:0] stage_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_first <= first_beat;
    stage_last  <= beat.last;
    stage_beat  <= beat.beat;
    stage_data  <= beat.data;
  end

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  logic [BASE_ROWS-1:0][Z-1:0] syndrome;
  logic                        syn_done;

  eu_syn_acc #(
      .LAT(SYN_LAT)
  ) u_syn (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (stage_valid),
      .first   (stage_first),
      .last    (stage_last),
      .beat    (stage_beat),
      .data    (stage_data),
      .syndrome(syndrome),
      .done    (syn_done)
  );

  // ---------------------------------------------------------------------------
  // Zero count (cycle 2 count, cycle 3 total)
  // ---------------------------------------------------------------------------
  logic [     BEAT_W-1:0] zero_bits;
  logic [BEAT_ZERO_W-1:0] beat_zeros;
  logic                   zero_valid;
  logic                   zero_first;
  logic [   ZCOUNT_W-1:0] zeros_total;
  logic [   ZCOUNT_W-1:0] zeros_next;

  assign zero_bits = (int'(stage_beat) == LAST_BEAT) ? {{HALF{1'b0}}, ~stage_data[HALF-1:0]}
                                                           : ~stage_data;

  eu_popcount #(
      .WIDTH(BEAT_W),
      .PIPE (1)
  ) u_zero_count (
      .clk(clk),
      .in (zero_bits),
      .out(beat_zeros)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_valid <= 1'b0;
      zero_first <= 1'b0;
    end else begin
      zero_valid <= stage_valid;
      zero_first <= stage_first;
    end
  end

  // The last beat's count reaches the verdict through zeros_next, one cycle
  // ahead of the total register.
  assign zeros_next = zero_first ? ZCOUNT_W'(beat_zeros) : zeros_total + ZCOUNT_W'(beat_zeros);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zeros_total <= '0;
    end else if (zero_valid) begin
      zeros_total <= zeros_next;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC-A and CRC-B (final in cycle 2, compared in cycle 3)
  // ---------------------------------------------------------------------------
  logic             crc_final;
  logic [CRC_W-1:0] crc_a;
  logic [CRC_W-1:0] crc_b;
  logic [CRC_W-1:0] crc_a_q;
  logic [CRC_W-1:0] crc_b_q;
  logic [CRC_W-1:0] field_a_q;
  logic [CRC_W-1:0] field_b_q;
  logic             compare_q;
  logic             crc_ok;

  eu_crc16_cw u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (beat.valid),
      .beat       (beat.beat),
      .data       (beat.data),
      .final_valid(crc_final),
      .crc_a      (crc_a),
      .crc_b      (crc_b)
  );

  always_ff @(posedge clk) begin
    if (beat.valid && meta_beat) begin
      field_a_q <= beat.data[CRC_A_LSB+:CRC_W];
      field_b_q <= beat.data[CRC_B_LSB+:CRC_W];
    end
    if (crc_final) begin
      crc_a_q <= crc_a;
      crc_b_q <= crc_b;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_q <= 1'b0;
      crc_ok    <= 1'b0;
    end else begin
      compare_q <= crc_final;
      if (compare_q) begin
        crc_ok <= (crc_a_q == field_a_q) && (crc_b_q == field_b_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Zero syndrome, early rows in cycle 2 and the last beat's rows in cycle 3
  // ---------------------------------------------------------------------------
  logic [BASE_ROWS-1:0] row_any;
  logic                 early_any_q;
  logic                 syn_zero;

  for (genvar r = 0; r < BASE_ROWS; r++) begin : g_row_or
    eu_or_tree #(
        .WIDTH(Z),
        .PIPE (0)
    ) u_row_or (
        .clk(clk),
        .in (syndrome[r]),
        .out(row_any[r])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_any_q <= 1'b0;
    end else begin
      early_any_q <= |(row_any & ~LATE_ROWS);
    end
  end

  assign syn_zero = !early_any_q && !(|(row_any & LATE_ROWS));

  // ---------------------------------------------------------------------------
  // Syndrome weight (input in cycle 3, out in cycle 3 + WEIGHT_PIPE)
  // ---------------------------------------------------------------------------
  logic [    SYN_BITS-1:0] syndrome_bits;
  logic [SYN_WEIGHT_W-1:0] syn_weight;

  always_comb begin
    for (int r = 0; r < BASE_ROWS; r++) begin
      syndrome_bits[r*Z+:Z] = syndrome[r];
    end
  end

  eu_popcount #(
      .WIDTH(SYN_BITS),
      .PIPE (WEIGHT_PIPE)
  ) u_weight (
      .clk(clk),
      .in (syndrome_bits),
      .out(syn_weight)
  );

  // ---------------------------------------------------------------------------
  // Plane tag pipeline to cycle 3
  // ---------------------------------------------------------------------------
  logic [1:0]             end_pipe;
  logic [1:0][ JOB_W-1:0] job_pipe;
  logic [1:0][SLOT_W-1:0] slot_pipe;
  logic                   decide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pipe <= '0;
    end else begin
      end_pipe <= {end_pipe[0], plane_end};
    end
  end

  always_ff @(posedge clk) begin
    job_pipe[0]  <= beat.job;
    slot_pipe[0] <= beat.slot;
    job_pipe[1]  <= job_pipe[0];
    slot_pipe[1] <= slot_pipe[0];
  end

  assign decide = end_pipe[1] && syn_done;

  // ---------------------------------------------------------------------------
  // Verdict, cycle 4 for a zero syndrome and cycle 4 + WEIGHT_PIPE otherwise
  // ---------------------------------------------------------------------------
  logic                   erased;
  logic [WEIGHT_PIPE-1:0] slow_pipe;
  logic [      JOB_W-1:0] slow_job;
  logic [     SLOT_W-1:0] slow_slot;
  logic                   slow_erased;

  assign erased = (zeros_next <= cfg.erased_zeros);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slow_pipe <= '0;
    end else begin
      slow_pipe <= {slow_pipe[WEIGHT_PIPE-2:0], decide && !syn_zero};
    end
  end

  always_ff @(posedge clk) begin
    if (decide && !syn_zero) begin
      slow_job    <= job_pipe[1];
      slow_slot   <= slot_pipe[1];
      slow_erased <= erased;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid   <= 1'b0;
      verdict.job     <= '0;
      verdict.slot    <= '0;
      verdict.verdict <= VERDICT_CLEAN;
      verdict.weight  <= '0;
    end else begin
      verdict.valid <= 1'b0;
      if (decide && syn_zero) begin
        verdict.valid   <= 1'b1;
        verdict.job     <= job_pipe[1];
        verdict.slot    <= slot_pipe[1];
        verdict.verdict <= erased ? VERDICT_ERASED : (crc_ok ? VERDICT_CLEAN : VERDICT_DECODE);
        verdict.weight  <= '0;
      end else if (slow_pipe[WEIGHT_PIPE-1]) begin
        verdict.valid   <= 1'b1;
        verdict.job     <= slow_job;
        verdict.slot    <= slow_slot;
        verdict.verdict <= slow_erased ? VERDICT_ERASED : VERDICT_DECODE;
        verdict.weight  <= syn_weight;
      end
    end
  end

endmodule
