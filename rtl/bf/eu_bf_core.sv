// =============================================================================
// eu_bf_core.sv : bit-flipping step pipeline and stop rules
// =============================================================================

module eu_bf_core
  import eu_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  eu_bf_cfg_t                         cfg,
    input  logic                               start,
    input  logic       [ BASE_ROWS-1:0][Z-1:0] syn_load,
    output logic                               busy,
    output logic                               mem_re,
    output logic       [BEAT_IDX_W-1:0]        mem_raddr,
    input  logic       [  2*BEAT_W-1:0]        mem_rdata,
    output logic                               mem_we,
    output logic       [BEAT_IDX_W-1:0]        mem_waddr,
    output logic       [  2*BEAT_W-1:0]        mem_wdata,
    output logic                               done,
    output logic                               done_ok,
    output logic       [    ITER_W-1:0]        done_iterations,
    output logic       [    CORR_W-1:0]        done_corrected
);

  // ---------------------------------------------------------------------------
  // Geometry and pipeline depths
  // ---------------------------------------------------------------------------
  localparam int SLOTS = eu_code_pkg::BEAT_SLOTS;
  localparam int HALF_SLOTS = SLOTS / 2;
  localparam int ROWS = BASE_ROWS;
  localparam int CLASS_W = 2;
  localparam int UNSAT_W = 3;
  localparam int CMP_W = (UNSAT_W > THRESH_W) ? UNSAT_W : THRESH_W;
  localparam int COUNT_W = $clog2(BEAT_W + 1);
  localparam int CHG_LSB = BEAT_W;

  localparam int ZERO_PIPE = 2;
  localparam int FLIP_PIPE = ZERO_PIPE - 1;
  localparam int EVAL_DELAY = ZERO_PIPE + 1;
  localparam int WEIGHT_PIPE = 4;
  localparam int CORR_PIPE = 2;
  localparam int SETTLE = BF_LAG - 1;

  localparam logic [BEAT_IDX_W-1:0] LAST_STEP = BEAT_IDX_W'(CW_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] WEIGHT_BEAT = BEAT_IDX_W'(1);
  localparam logic [BEAT_IDX_W-1:0] STALL_BEAT = BEAT_IDX_W'(BF_STALL_DELAY);
  localparam logic [BEAT_IDX_W-1:0] SETTLE_BEAT = BEAT_IDX_W'(SETTLE);
  localparam logic [ITER_W-1:0] ITER_CAP = ITER_W'(BF_MAX_ITER);
  localparam logic [ITER_W-1:0] RUN_MAX = '1;

  // The read, count, rotate and fold stages give exactly BF_LAG, and the
  // weight of an iteration must be known before its stall step is judged.
  if (BF_LAG != 4) begin : g_bad_lag
    $error("eu_bf_core: the step pipeline is built for BF_LAG = 4");
  end
  if (int'(WEIGHT_BEAT) + WEIGHT_PIPE + 1 > BF_STALL_DELAY) begin : g_bad_weight
    $error("eu_bf_core: weight pipeline too deep for BF_STALL_DELAY");
  end

  typedef logic [SLOTS-1:0][ROWS-1:0] rowsel_t;
  typedef logic [SLOTS-1:0][SHIFT_W-1:0] shifts_t;
  typedef logic [1:0][CLASS_W-1:0] classes_t;
  typedef logic [BF_DEGREES-1:0][THRESH_W-1:0] thresh_t;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_PREP,
    PH_RUN,
    PH_FINISH
  } phase_e;

  typedef struct packed {
    logic iteration;
    logic load;
  } weight_tag_t;

  // ---------------------------------------------------------------------------
  // Edge tables of a beat
  // ---------------------------------------------------------------------------
  function automatic rowsel_t edge_rows(logic [BEAT_IDX_W-1:0] beat);
    rowsel_t rows;
    rows = '0;
    for (int e = 0; e < SLOTS; e++) begin
      if (eu_edge_pkg::EDGE_VALID[beat][e]) begin
        rows[e][eu_edge_pkg::EDGE_ROW[beat][e]] = 1'b1;
      end
    end
    return rows;
  endfunction

  function automatic shifts_t edge_shifts(logic [BEAT_IDX_W-1:0] beat);
    shifts_t shifts;
    for (int e = 0; e < SLOTS; e++) begin
      shifts[e] = eu_edge_pkg::EDGE_SHIFT[beat][e];
    end
    return shifts;
  endfunction

  // Inverse shift aligns check (k - s) with bit k
  function automatic shifts_t edge_back_shifts(logic [BEAT_IDX_W-1:0] beat);
    shifts_t shifts;
    for (int e = 0; e < SLOTS; e++) begin
      shifts[e] = '0 - eu_edge_pkg::EDGE_SHIFT[beat][e];
    end
    return shifts;
  endfunction

  function automatic classes_t beat_classes(logic [BEAT_IDX_W-1:0] beat);
    classes_t classes;
    classes[0] = eu_code_pkg::COL_CLASS[2*int'(beat)];
    classes[1] = '0;
    if (2 * int'(beat) + 1 < BASE_COLS) begin
      classes[1] = eu_code_pkg::COL_CLASS[2*int'(beat)+1];
    end
    return classes;
  endfunction

  function automatic thresh_t level_thresholds(
      logic [WEIGHT_W-1:0] level_weight, logic [BF_LEVELS-2:0][WEIGHT_W-1:0] level_bounds,
      logic [BF_LEVELS-1:0][BF_DEGREES-1:0][THRESH_W-1:0] table_thresh);
    thresh_t thresholds;
    int      level;
    level = 0;
    for (int bound = 0; bound < BF_LEVELS - 1; bound++) begin
      if (level_weight >= level_bounds[bound]) begin
        level++;
      end
    end
    for (int d = 0; d < BF_DEGREES; d++) begin
      thresholds[d] = table_thresh[level][d];
      if (thresholds[d] == '0) begin
        thresholds[d] = THRESH_W'(1);
      end
    end
    return thresholds;
  endfunction

  // Per-bit count of unsatisfied checks against one threshold, computed on bit
  // planes so that every bit position of the column is handled at once. The
  // count wraps at UNSAT_W bits. The planes are an unpacked array, because the
  // same loop on a packed array is miscomputed by Verilator 5.052.
  function automatic logic [Z-1:0] at_threshold(logic [HALF_SLOTS-1:0][Z-1:0] checks,
                                                logic [THRESH_W-1:0] threshold);
    logic [    Z-1:0] planes     [CMP_W];
    logic [CMP_W-1:0] limit;
    logic [    Z-1:0] carry;
    logic [    Z-1:0] carry_next;
    logic [    Z-1:0] greater;
    logic [    Z-1:0] equal;
    for (int p = 0; p < CMP_W; p++) begin
      planes[p] = '0;
    end
    for (int e = 0; e < HALF_SLOTS; e++) begin
      carry = checks[e];
      for (int p = 0; p < UNSAT_W; p++) begin
        carry_next = planes[p] & carry;
        planes[p]  = planes[p] ^ carry;
        carry      = carry_next;
      end
    end

    limit   = CMP_W'(threshold);
    greater = '0;
    equal   = '1;
    for (int p = CMP_W - 1; p >= 0; p--) begin
      if (limit[p]) begin
        equal = equal & planes[p];
      end else begin
        greater = greater | (equal & planes[p]);
        equal   = equal & ~planes[p];
      end
    end
    return greater | equal;
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  phase_e                                                              phase;
  logic        [             ITER_W-1:0]                               stall_limit;
  logic        [          BF_LEVELS-2:0][  WEIGHT_W-1:0]               bounds;
  logic        [          BF_LEVELS-1:0][BF_DEGREES-1:0][THRESH_W-1:0] thresh_table;
  logic        [             ITER_W-1:0]                               iter_limit;
  logic        [               ROWS-1:0][         Z-1:0]               syn;
  thresh_t                                                             thr_cur;

  logic                                                                issue_active;
  logic                                                                issue_go;
  logic        [         BEAT_IDX_W-1:0]                               issue_beat;
  logic        [             ITER_W-1:0]                               issue_iter;

  logic                                                                live_r;
  logic                                                                live_c;
  logic                                                                live_w;
  logic                                                                live_x;
  logic        [         BEAT_IDX_W-1:0]                               beat_r;
  logic        [         BEAT_IDX_W-1:0]                               beat_c;
  logic        [         BEAT_IDX_W-1:0]                               beat_w;
  rowsel_t                                                             rows_r;
  rowsel_t                                                             rows_c;
  rowsel_t                                                             rows_w;
  rowsel_t                                                             rows_x;
  shifts_t                                                             shift_r;
  shifts_t                                                             shift_c;
  shifts_t                                                             shift_w;
  shifts_t                                                             back_r;
  classes_t                                                            class_r;
  logic        [           THRESH_W-1:0]                               thr_low_c;
  logic        [           THRESH_W-1:0]                               thr_high_c;

  logic        [              SLOTS-1:0][         Z-1:0]               row_read;
  logic        [              SLOTS-1:0][         Z-1:0]               row_aligned;
  logic        [             BEAT_W-1:0]                               flip_c;
  logic        [           2*BEAT_W-1:0]                               word_c;
  logic        [             BEAT_W-1:0]                               flip_w;
  logic        [           2*BEAT_W-1:0]                               word_w;
  logic        [              SLOTS-1:0][         Z-1:0]               flip_aligned;
  logic        [               ROWS-1:0][         Z-1:0]               syn_delta;
  logic                                                                commit_w;

  logic                                                                syn_nonzero;
  logic                                                                flip_any;
  logic                                                                flip_hist1;
  logic                                                                flip_hist2;
  logic        [           WEIGHT_W-1:0]                               weight;
  weight_tag_t                                                         weight_tag_in;
  weight_tag_t [        WEIGHT_PIPE-1:0]                               weight_tag;
  logic        [           WEIGHT_W-1:0]                               w_last;
  logic        [           WEIGHT_W-1:0]                               min_weight;
  logic        [             ITER_W-1:0]                               no_progress_run;
  logic        [             ITER_W-1:0]                               run_next;
  logic                                                                stall_hit;
  logic                                                                prep_sample;

  logic        [            COUNT_W-1:0]                               gain;
  logic        [            COUNT_W-1:0]                               loss;
  logic        [          CORR_PIPE-1:0]                               corr_tag;
  logic        [             CORR_W-1:0]                               corrected;

  logic        [         EVAL_DELAY-1:0]                               lead;
  logic                                                                eval_active;
  logic                                                                limit_wait;
  logic        [         BEAT_IDX_W-1:0]                               eval_beat;
  logic        [             ITER_W-1:0]                               eval_iter;
  logic                                                                converged;
  logic                                                                at_limit;
  logic                                                                at_stall;
  logic                                                                stop_now;
  logic                                                                finish_now;
  logic                                                                finish_ok;
  logic        [             ITER_W-1:0]                               finish_iter;
  logic                                                                result_ok;
  logic        [             ITER_W-1:0]                               result_iter;
  logic        [$clog2(CORR_PIPE+1)-1:0]                               finish_count;

  assign busy = (phase != PH_IDLE);

  // ---------------------------------------------------------------------------
  // Stop rules
  // ---------------------------------------------------------------------------
  // Step t is judged three cycles after its issue, while it is in the write
  // stage. The zero tree then shows the syndrome that step t read and the flip
  // tree the flips of step t - 1. A limit stop waits BF_LAG - 1 more cycles so
  // that the zero tree shows the syndrome after every step.
  assign converged = !syn_nonzero && !flip_any && !flip_hist1 && !flip_hist2;
  assign at_limit = (eval_iter == iter_limit) && (eval_beat == '0);
  assign at_stall = (eval_iter != '0) && (eval_beat == STALL_BEAT) && stall_hit;
  assign stop_now = (phase == PH_RUN) && eval_active && !limit_wait &&
      (converged || at_limit || at_stall);

  always_comb begin
    finish_now  = 1'b0;
    finish_ok   = 1'b0;
    finish_iter = eval_iter;
    if (phase == PH_RUN && eval_active) begin
      if (limit_wait) begin
        finish_now  = (eval_beat == SETTLE_BEAT);
        finish_ok   = !syn_nonzero;
        finish_iter = iter_limit;
      end else if (converged) begin
        finish_now  = 1'b1;
        finish_ok   = 1'b1;
        finish_iter = eval_iter + ITER_W'(eval_beat != '0);
      end else if (at_stall) begin
        finish_now = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase and result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= PH_IDLE;
      result_ok    <= 1'b0;
      result_iter  <= '0;
      finish_count <= '0;
      prep_sample  <= 1'b0;
    end else begin
      prep_sample <= 1'b0;
      case (phase)
        PH_IDLE: begin
          if (start) begin
            phase       <= PH_PREP;
            prep_sample <= 1'b1;
          end
        end
        PH_PREP: begin
          if (weight_tag[WEIGHT_PIPE-1].load) begin
            phase <= PH_RUN;
          end
        end
        PH_RUN: begin
          if (finish_now) begin
            phase        <= PH_FINISH;
            result_ok    <= finish_ok;
            result_iter  <= finish_iter;
            finish_count <= '0;
          end
        end
        PH_FINISH: begin
          finish_count <= finish_count + 1'b1;
          if (done) begin
            phase <= PH_IDLE;
          end
        end
        default: begin
          phase <= PH_IDLE;
        end
      endcase
    end
  end

  // The last counted step leaves the correction popcount CORR_PIPE cycles
  // after its write stage, which is the cycle before the stop at the latest.
  assign done            = (phase == PH_FINISH) && (int'(finish_count) == CORR_PIPE - 1);
  assign done_ok         = result_ok;
  assign done_iterations = result_iter;
  assign done_corrected  = corrected;

  // Configuration sampled at decode start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_limit  <= '0;
      bounds       <= '0;
      thresh_table <= '0;
      iter_limit   <= '0;
    end else if (start && phase == PH_IDLE) begin
      stall_limit  <= cfg.stall_limit;
      bounds       <= cfg.weight_bound;
      thresh_table <= cfg.thresh;
      iter_limit   <= (cfg.max_iter > ITER_CAP) ? ITER_CAP : cfg.max_iter;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue, one step a cycle
  // ---------------------------------------------------------------------------
  assign issue_go = (phase == PH_RUN) && issue_active && !stop_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_beat   <= '0;
      issue_iter   <= '0;
      thr_cur      <= '0;
    end else if (phase == PH_PREP) begin
      issue_active <= weight_tag[WEIGHT_PIPE-1].load && (iter_limit != '0);
      issue_beat   <= '0;
      issue_iter   <= '0;
    end else if (stop_now) begin
      issue_active <= 1'b0;
    end else if (issue_go) begin
      if (issue_beat == '0) begin
        thr_cur <= level_thresholds(w_last, bounds, thresh_table);
      end
      if (issue_beat == LAST_STEP) begin
        issue_beat <= '0;
        issue_iter <= issue_iter + 1'b1;
        if (issue_iter + 1'b1 == iter_limit) begin
          issue_active <= 1'b0;
        end
      end else begin
        issue_beat <= issue_beat + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage valid bits, a stop kills every step from the one being judged on
  // ---------------------------------------------------------------------------
  assign commit_w = live_w && !stop_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_r <= 1'b0;
      live_c <= 1'b0;
      live_w <= 1'b0;
      live_x <= 1'b0;
    end else begin
      live_r <= issue_go;
      live_c <= live_r && !stop_now;
      live_w <= live_c && !stop_now;
      live_x <= commit_w;
    end
  end

  // Step tables and thresholds
  always_ff @(posedge clk) begin
    beat_r     <= issue_beat;
    rows_r     <= edge_rows(issue_beat);
    shift_r    <= edge_shifts(issue_beat);
    back_r     <= edge_back_shifts(issue_beat);
    class_r    <= beat_classes(issue_beat);

    beat_c     <= beat_r;
    rows_c     <= rows_r;
    shift_c    <= shift_r;
    thr_low_c  <= thr_cur[class_r[0]];
    thr_high_c <= thr_cur[class_r[1]];

    beat_w     <= beat_c;
    rows_w     <= rows_c;
    shift_w    <= shift_c;

    rows_x     <= rows_w;
  end

  // ---------------------------------------------------------------------------
  // Read stage: syndrome rows of the step's edges, aligned to the bits
  // ---------------------------------------------------------------------------
  // Rows that never reach a slot are left out of its select
  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      row_read[e] = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (eu_edge_pkg::SLOT_ROWS[e][r]) begin
          row_read[e] = row_read[e] | (rows_r[e][r] ? syn[r] : '0);
        end
      end
    end
  end

  for (genvar e = 0; e < SLOTS; e++) begin : g_read_rot
    eu_rotator #(
        .WIDTH(Z),
        .PIPE (1)
    ) u_rot (
        .clk  (clk),
        .in   (row_read[e]),
        .shift(back_r[e]),
        .out  (row_aligned[e])
    );
  end

  assign mem_re    = live_r;
  assign mem_raddr = beat_r;

  // ---------------------------------------------------------------------------
  // Count stage: unsatisfied checks against the class threshold
  // ---------------------------------------------------------------------------
  assign flip_c[Z-1:0] = {Z{live_c}} & at_threshold(row_aligned[HALF_SLOTS-1:0], thr_low_c);
  assign flip_c[BEAT_W-1:Z] = {Z{live_c}} &
      at_threshold(row_aligned[SLOTS-1:HALF_SLOTS], thr_high_c);

  assign word_c = mem_rdata ^ {flip_c, flip_c};

  always_ff @(posedge clk) begin
    flip_w <= flip_c;
    word_w <= word_c;
  end

  // ---------------------------------------------------------------------------
  // Write stage: buffer write-back and flips rotated onto the checks
  // ---------------------------------------------------------------------------
  assign mem_we    = commit_w;
  assign mem_waddr = beat_w;
  assign mem_wdata = word_w;

  for (genvar e = 0; e < SLOTS; e++) begin : g_write_rot
    eu_rotator #(
        .WIDTH(Z),
        .PIPE (1)
    ) u_rot (
        .clk  (clk),
        .in   (flip_w[(e/HALF_SLOTS)*Z+:Z]),
        .shift(shift_w[e]),
        .out  (flip_aligned[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Fold stage: syndrome update
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      syn_delta[r] = '0;
      for (int e = 0; e < SLOTS; e++) begin
        if (eu_edge_pkg::SLOT_ROWS[e][r]) begin
          syn_delta[r] = syn_delta[r] ^ (rows_x[e][r] ? flip_aligned[e] : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && phase == PH_IDLE) begin
      syn <= syn_load;
    end else if (live_x) begin
      syn <= syn ^ syn_delta;
    end
  end

  // ---------------------------------------------------------------------------
  // Zero syndrome and flip detection
  // ---------------------------------------------------------------------------
  eu_or_tree #(
      .WIDTH(SYN_BITS),
      .PIPE (ZERO_PIPE)
  ) u_syn_any (
      .clk(clk),
      .in (SYN_BITS'(syn)),
      .out(syn_nonzero)
  );

  eu_or_tree #(
      .WIDTH(BEAT_W),
      .PIPE (FLIP_PIPE)
  ) u_flip_any (
      .clk(clk),
      .in (flip_w),
      .out(flip_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_hist1 <= 1'b0;
      flip_hist2 <= 1'b0;
    end else begin
      flip_hist1 <= flip_any;
      flip_hist2 <= flip_hist1;
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluation counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead        <= '0;
      eval_active <= 1'b0;
      limit_wait  <= 1'b0;
      eval_beat   <= '0;
      eval_iter   <= '0;
    end else if (phase != PH_RUN) begin
      lead        <= EVAL_DELAY'(phase == PH_PREP && weight_tag[WEIGHT_PIPE-1].load);
      eval_active <= 1'b0;
      limit_wait  <= 1'b0;
      eval_beat   <= '0;
      eval_iter   <= '0;
    end else begin
      lead <= EVAL_DELAY'({lead, 1'b0});
      if (lead[EVAL_DELAY-1]) begin
        eval_active <= 1'b1;
      end
      if (finish_now) begin
        eval_active <= 1'b0;
      end else if (eval_active) begin
        if (!limit_wait && at_limit && !converged) begin
          limit_wait <= 1'b1;
        end
        if (eval_beat == LAST_STEP) begin
          eval_beat <= '0;
          eval_iter <= eval_iter + 1'b1;
        end else begin
          eval_beat <= eval_beat + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome weight, threshold level source and stall run
  // ---------------------------------------------------------------------------
  eu_popcount #(
      .WIDTH(SYN_BITS),
      .PIPE (WEIGHT_PIPE)
  ) u_weight (
      .clk(clk),
      .in (SYN_BITS'(syn)),
      .out(weight)
  );

  // The syndrome after every step of iteration i is in the register while
  // step 73 (i + 1) + 1 is judged.
  assign weight_tag_in = '{
          iteration: eval_active && !limit_wait && (eval_iter != '0) && (eval_beat == WEIGHT_BEAT),
          load: prep_sample
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_tag <= '0;
    end else begin
      weight_tag[0] <= weight_tag_in;
      for (int p = 1; p < WEIGHT_PIPE; p++) begin
        weight_tag[p] <= weight_tag[p-1];
      end
    end
  end

  assign run_next = (weight < min_weight) ? '0 :
      (no_progress_run == RUN_MAX) ? RUN_MAX : no_progress_run + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_last          <= '0;
      min_weight      <= '0;
      no_progress_run <= '0;
      stall_hit       <= 1'b0;
    end else if (weight_tag[WEIGHT_PIPE-1].load) begin
      w_last          <= weight;
      min_weight      <= weight;
      no_progress_run <= '0;
      stall_hit       <= 1'b0;
    end else if (weight_tag[WEIGHT_PIPE-1].iteration) begin
      w_last          <= weight;
      min_weight      <= (weight < min_weight) ? weight : min_weight;
      no_progress_run <= run_next;
      stall_hit       <= (stall_limit != '0) && (run_next >= stall_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected bits: a flip of an unchanged bit adds one, of a changed bit
  // takes one away
  // ---------------------------------------------------------------------------
  eu_popcount #(
      .WIDTH(BEAT_W),
      .PIPE (CORR_PIPE)
  ) u_gain (
      .clk(clk),
      .in (flip_w & word_w[CHG_LSB+:BEAT_W]),
      .out(gain)
  );

  eu_popcount #(
      .WIDTH(BEAT_W),
      .PIPE (CORR_PIPE)
  ) u_loss (
      .clk(clk),
      .in (flip_w & ~word_w[CHG_LSB+:BEAT_W]),
      .out(loss)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_tag <= '0;
    end else begin
      corr_tag <= CORR_PIPE'({corr_tag, commit_w});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= '0;
    end else if (start && phase == PH_IDLE) begin
      corrected <= '0;
    end else if (corr_tag[CORR_PIPE-1]) begin
      corrected <= corrected + CORR_W'(gain) - CORR_W'(loss);
    end
  end

endmodule
