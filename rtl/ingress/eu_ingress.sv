// =============================================================================
// eu_ingress.sv : read-stream input, arrival context and slot store
// =============================================================================

module eu_ingress
  import eu_pkg::*;
#(
    parameter int NUM_JOBS      = 256,
    parameter int NORMAL_SLOTS  = 48,
    parameter int SOFT_SLOTS    = 8,
    parameter int REBUILD_SLOTS = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               rd_tvalid,
    output logic                               rd_tready,
    input  logic               [   BEAT_W-1:0] rd_tdata,
    input  eu_rd_user_t                        rd_tuser,
    input  logic                               rd_tlast,
    output logic               [NUM_POOLS-1:0] slot_credit,
           eu_ctx_if.dst                       ctx,
           eu_beat_if.src                      beat,
           eu_arrival_if.src                   arrival,
           eu_slot_rd_if.store                 clean_rd,
           eu_slot_rd_if.store                 bulk_rd,
           eu_slot_rel_if.dst                  seq_rel,
           eu_slot_rel_if.dst                  out_rel,
    output eu_ingress_evt_t                    evt,
    output eu_ingress_stat_t                   stat
);

  localparam int HARD_SLOTS = NORMAL_SLOTS + SOFT_SLOTS + REBUILD_SLOTS;
  localparam int JOB_IDX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int HARD_BANKS = 4;
  localparam int SOFT_BANKS = 2;
  localparam int SOFT_STORES = 2;
  localparam int LEVEL_W = 7;

  typedef enum logic [2:0] {
    ACT_HARD,
    ACT_SOFT,
    ACT_LATE_HARD,
    ACT_LATE_SOFT,
    ACT_NO_SLOT,
    ACT_UNPAIRED,
    ACT_PROTOCOL
  } action_e;

  // ---------------------------------------------------------------------------
  // Arrival context, one entry a job
  // ---------------------------------------------------------------------------
  logic    [  NUM_JOBS-1:0] exp_hard;
  logic    [  NUM_JOBS-1:0] exp_soft;
  logic    [  NUM_JOBS-1:0] ended;
  logic    [  NUM_JOBS-1:0] hi_seen;
  logic    [  NUM_JOBS-1:0] lo_seen;
  logic    [  NUM_JOBS-1:0] pair_bad;
  logic    [  NUM_JOBS-1:0] pair_drained;
  pool_e                    job_pool      [NUM_JOBS];

  // ---------------------------------------------------------------------------
  // Plane in progress
  // ---------------------------------------------------------------------------
  logic                     in_active;
  action_e                  in_act;
  logic    [     JOB_W-1:0] in_job;
  plane_e                   in_plane;
  logic    [    SLOT_W-1:0] in_slot;
  logic                     in_pair;
  logic                     in_closes;
  logic    [BEAT_IDX_W-1:0] in_beat;
  logic                     in_fail;

  // ---------------------------------------------------------------------------
  // First-beat lookup and decision
  // ---------------------------------------------------------------------------
  logic                     accept;
  logic                     first;
  logic                     job_ok;
  logic    [ JOB_IDX_W-1:0] new_index;
  plane_e                   new_plane;
  logic                     is_hard;
  logic                     is_hi;
  logic                     is_lo;
  logic                     look_exp_hard;
  logic                     look_exp_soft;
  logic                     look_ended;
  logic                     look_hi_seen;
  logic                     look_lo_seen;
  pool_e                    look_pool;
  logic                     seen_this;
  logic                     seen_other;
  logic                     expected;
  action_e                  first_act;
  logic                     bind_valid;
  logic                     bind_ok;
  logic    [    SLOT_W-1:0] bind_slot;
  logic                     open_valid;
  logic                     find_hit;
  logic    [    SLOT_W-1:0] find_slot;

  assign accept        = rd_tvalid && rd_tready;
  assign first         = !in_active;
  assign job_ok        = (int'(rd_tuser.job) < NUM_JOBS);
  assign new_index     = rd_tuser.job[JOB_IDX_W-1:0];
  assign new_plane     = rd_tuser.plane;
  assign is_hard       = (new_plane == PLANE_HARD);
  assign is_hi         = (new_plane == PLANE_SOFT_HI);
  assign is_lo         = (new_plane == PLANE_SOFT_LO);

  assign look_exp_hard = job_ok && exp_hard[new_index];
  assign look_exp_soft = job_ok && exp_soft[new_index];
  assign look_ended    = job_ok && ended[new_index];
  assign look_hi_seen  = job_ok && hi_seen[new_index];
  assign look_lo_seen  = job_ok && lo_seen[new_index];
  assign look_pool     = job_pool[new_index];

  assign seen_this     = is_hi ? look_hi_seen : look_lo_seen;
  assign seen_other    = is_hi ? look_lo_seen : look_hi_seen;

  always_comb begin
    if (is_hard) begin
      expected = look_exp_hard && (look_pool inside {POOL_NORMAL, POOL_SOFT, POOL_REBUILD});
    end else if (is_hi || is_lo) begin
      expected = look_exp_soft && !seen_this;
    end else begin
      expected = 1'b0;
    end
  end

  always_comb begin
    if (!expected) begin
      first_act = ACT_PROTOCOL;
    end else if (is_hard) begin
      if (!bind_ok) begin
        first_act = ACT_NO_SLOT;
      end else if (look_ended) begin
        first_act = ACT_LATE_HARD;
      end else begin
        first_act = ACT_HARD;
      end
    end else if (look_ended) begin
      first_act = ACT_LATE_SOFT;
    end else if (find_hit) begin
      first_act = ACT_SOFT;
    end else begin
      first_act = ACT_UNPAIRED;
    end
  end

  assign bind_valid = accept && first && expected && is_hard;
  assign open_valid = accept && first && (first_act == ACT_HARD) && (look_pool == POOL_SOFT) &&
                      look_exp_soft;

  // ---------------------------------------------------------------------------
  // Current beat and plane
  // ---------------------------------------------------------------------------
  action_e                  plane_act;
  logic    [     JOB_W-1:0] plane_job;
  logic    [ JOB_IDX_W-1:0] plane_index;
  plane_e                   plane_kind;
  logic    [    SLOT_W-1:0] plane_slot;
  logic                     plane_pair;
  logic                     plane_closes;
  logic    [BEAT_IDX_W-1:0] beat_index;
  logic                     in_range;
  logic                     at_last_beat;
  logic                     fail_now;
  logic                     logical_last;
  logic                     plane_done;
  logic                     stored_act;

  assign plane_act = first ? first_act : in_act;
  assign plane_job = first ? rd_tuser.job : in_job;
  assign plane_index = plane_job[JOB_IDX_W-1:0];
  assign plane_kind = first ? new_plane : in_plane;
  assign plane_slot = first ? (is_hard ? bind_slot : find_slot) : in_slot;
  assign plane_pair = first ? find_hit : in_pair;
  assign plane_closes = first ? seen_other : in_closes;
  assign beat_index = first ? '0 : in_beat;

  assign in_range = (int'(beat_index) < CW_BEATS);
  assign at_last_beat = (int'(beat_index) == LAST_BEAT);
  assign fail_now     = (!first && in_fail) || (in_range && rd_tuser.read_error) ||
                        (rd_tlast && (int'(beat_index) < LAST_BEAT)) ||
                        (at_last_beat && !rd_tlast);
  assign logical_last = in_range && (rd_tlast || at_last_beat);
  assign plane_done = accept && rd_tlast;
  assign stored_act = (plane_act == ACT_HARD) || (plane_act == ACT_SOFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_active <= 1'b0;
      in_act    <= ACT_PROTOCOL;
      in_job    <= '0;
      in_plane  <= PLANE_HARD;
      in_slot   <= '0;
      in_pair   <= 1'b0;
      in_closes <= 1'b0;
      in_beat   <= '0;
      in_fail   <= 1'b0;
    end else if (accept) begin
      in_active <= !rd_tlast;
      in_fail   <= fail_now;
      in_beat   <= in_range ? beat_index + 1'b1 : beat_index;
      if (first) begin
        in_act    <= first_act;
        in_job    <= rd_tuser.job;
        in_plane  <= new_plane;
        in_slot   <= plane_slot;
        in_pair   <= find_hit;
        in_closes <= seen_other;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plane end: results, frees and pair close
  // ---------------------------------------------------------------------------
  logic     hard_fail_end;
  logic     late_hard_end;
  logic     no_slot_end;
  logic     soft_end;
  logic     soft_bad_now;
  logic     pair_end;
  logic     drained_any;
  logic     bad_any;
  logic     fail_free;
  logic     close_valid;
  logic     result_valid;
  arrival_e result_kind;

  assign hard_fail_end = plane_done && (plane_act == ACT_HARD) && fail_now;
  assign late_hard_end = plane_done && (plane_act == ACT_LATE_HARD);
  assign no_slot_end   = plane_done && (plane_act == ACT_NO_SLOT);
  assign soft_end      = plane_done && (plane_act inside {ACT_SOFT, ACT_LATE_SOFT, ACT_UNPAIRED});
  assign soft_bad_now  = (plane_act == ACT_UNPAIRED) || ((plane_act == ACT_SOFT) && fail_now);
  assign pair_end      = soft_end && plane_closes;
  assign drained_any   = pair_drained[plane_index] || (plane_act == ACT_LATE_SOFT);
  assign bad_any       = pair_bad[plane_index] || soft_bad_now;
  assign fail_free     = hard_fail_end || late_hard_end;
  assign close_valid   = pair_end && plane_pair;

  always_comb begin
    result_valid = 1'b1;
    if (hard_fail_end || no_slot_end) begin
      result_kind = ARRIVAL_READ_FAIL;
    end else if (late_hard_end) begin
      result_kind = ARRIVAL_DRAINED;
    end else if (drained_any) begin
      result_kind  = ARRIVAL_DRAINED;
      result_valid = pair_end;
    end else if (bad_any) begin
      result_kind  = ARRIVAL_SOFT_FAIL;
      result_valid = pair_end;
    end else begin
      result_kind  = ARRIVAL_SOFT_DONE;
      result_valid = pair_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival.valid <= 1'b0;
      arrival.job   <= '0;
      arrival.kind  <= ARRIVAL_READ_FAIL;
      evt           <= '0;
    end else begin
      arrival.valid <= result_valid;
      arrival.job <= plane_job;
      arrival.kind <= result_kind;
      evt.protocol_error <= accept && first && (first_act == ACT_PROTOCOL);
      evt.late_plane <= accept && first && (first_act inside {ACT_LATE_HARD, ACT_LATE_SOFT});
      evt.read_fail      <= hard_fail_end || no_slot_end ||
                            (plane_done && (plane_act == ACT_SOFT) && fail_now);
      evt.plane_stored <= plane_done && stored_act && !fail_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_hard     <= '0;
      exp_soft     <= '0;
      ended        <= '0;
      hi_seen      <= '0;
      lo_seen      <= '0;
      pair_bad     <= '0;
      pair_drained <= '0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        job_pool[j] <= POOL_NORMAL;
      end
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (ctx.valid && !ctx.ended && (int'(ctx.job) == j)) begin
          exp_hard[j]     <= 1'b1;
          exp_soft[j]     <= ctx.info.sensings;
          ended[j]        <= 1'b0;
          hi_seen[j]      <= 1'b0;
          lo_seen[j]      <= 1'b0;
          pair_bad[j]     <= 1'b0;
          pair_drained[j] <= 1'b0;
          job_pool[j]     <= ctx.info.pool;
        end else begin
          if (ctx.valid && ctx.ended && (int'(ctx.job) == j)) begin
            ended[j] <= 1'b1;
          end
          if (accept && first && expected && (int'(new_index) == j)) begin
            if (is_hard) begin
              exp_hard[j] <= 1'b0;
            end
            if (is_hi) begin
              hi_seen[j] <= 1'b1;
            end
            if (is_lo) begin
              lo_seen[j] <= 1'b1;
            end
            if (first_act == ACT_LATE_SOFT) begin
              pair_drained[j] <= 1'b1;
            end
          end
          if (soft_end && soft_bad_now && (int'(plane_index) == j)) begin
            pair_bad[j] <= 1'b1;
          end
          if (pair_end && (int'(plane_index) == j)) begin
            exp_soft[j] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input ready, from the queue the next beat needs
  // ---------------------------------------------------------------------------
  logic [ HARD_BANKS-1:0]                 hard_space;
  logic [SOFT_STORES-1:0][SOFT_BANKS-1:0] soft_space;
  logic                                   next_store;

  assign next_store = (in_plane == PLANE_SOFT_LO);

  always_comb begin
    if (!in_active) begin
      rd_tready = hard_space[0] && soft_space[0][0] && soft_space[1][0];
    end else if ((in_act == ACT_HARD) && (int'(in_beat) < CW_BEATS)) begin
      rd_tready = hard_space[in_beat[1:0]];
    end else if ((in_act == ACT_SOFT) && (int'(in_beat) < CW_BEATS)) begin
      rd_tready = soft_space[next_store][in_beat[0]];
    end else begin
      rd_tready = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: beat to eu_precheck and the store write
  // ---------------------------------------------------------------------------
  logic                s1_store;
  logic                s1_done;
  plane_e              s1_plane;
  logic   [BEAT_W-1:0] s1_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat.valid <= 1'b0;
      beat.job   <= '0;
      beat.slot  <= '0;
      beat.beat  <= '0;
      beat.last  <= 1'b0;
      beat.err   <= 1'b0;
      s1_store   <= 1'b0;
      s1_done    <= 1'b0;
      s1_plane   <= PLANE_HARD;
    end else begin
      beat.valid <= accept && in_range && (plane_act == ACT_HARD);
      s1_store   <= accept && in_range && stored_act;
      s1_done    <= plane_done && stored_act && !fail_now;
      if (accept) begin
        beat.job  <= plane_job;
        beat.slot <= plane_slot;
        beat.beat <= beat_index;
        beat.last <= logical_last;
        beat.err  <= logical_last && fail_now;
        s1_plane  <= plane_kind;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_data <= rd_tdata;
    end
  end

  assign beat.data = s1_data;

  // ---------------------------------------------------------------------------
  // Pools and store
  // ---------------------------------------------------------------------------
  logic [HARD_SLOTS-1:0]              freed;
  logic                               clean_rel;
  logic [    SLOT_W-1:0]              clean_rel_slot;
  logic                               bulk_rel;
  logic [    SLOT_W-1:0]              bulk_rel_slot;
  logic [ NUM_POOLS-1:0][LEVEL_W-1:0] free_level;

  eu_ingress_pool #(
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS)
  ) u_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .bind_valid     (bind_valid),
      .bind_pool      (look_pool),
      .bind_ok        (bind_ok),
      .bind_slot      (bind_slot),
      .open_valid     (open_valid),
      .open_job       (rd_tuser.job),
      .find_job       (rd_tuser.job),
      .find_hit       (find_hit),
      .find_slot      (find_slot),
      .close_valid    (close_valid),
      .close_slot     (plane_slot),
      .clean_free     (clean_rel),
      .clean_free_slot(clean_rel_slot),
      .bulk_free      (bulk_rel),
      .bulk_free_slot (bulk_rel_slot),
      .seq_free       (seq_rel.valid),
      .seq_free_slot  (seq_rel.slot),
      .out_free       (out_rel.valid),
      .out_free_slot  (out_rel.slot),
      .fail_free      (fail_free),
      .fail_free_slot (plane_slot),
      .freed          (freed),
      .slot_credit    (slot_credit),
      .free_level     (free_level)
  );

  eu_ingress_store #(
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (s1_store),
      .wr_plane      (s1_plane),
      .wr_slot       (beat.slot),
      .wr_beat       (beat.beat),
      .wr_data       (s1_data),
      .hard_space    (hard_space),
      .soft_space    (soft_space),
      .done_valid    (s1_done),
      .done_plane    (s1_plane),
      .done_slot     (beat.slot),
      .freed         (freed),
      .clean_rd      (clean_rd),
      .bulk_rd       (bulk_rd),
      .clean_rel     (clean_rel),
      .clean_rel_slot(clean_rel_slot),
      .bulk_rel      (bulk_rel),
      .bulk_rel_slot (bulk_rel_slot)
  );

  assign stat.free_normal  = free_level[POOL_NORMAL];
  assign stat.free_soft    = free_level[POOL_SOFT];
  assign stat.free_rebuild = free_level[POOL_REBUILD];

endmodule
