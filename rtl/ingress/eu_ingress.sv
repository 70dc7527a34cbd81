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
  pool_e                    job_pool          [NUM_JOBS];

  // ---------------------------------------------------------------------------
  // Plane in progress, from its first beat
  // ---------------------------------------------------------------------------
  action_e                  in_act;
  logic    [    SLOT_W-1:0] in_slot;
  logic                     in_pair;
  logic                     in_closes;

  // ---------------------------------------------------------------------------
  // Input stage: beat count, checks and the beat to eu_precheck
  // ---------------------------------------------------------------------------
  logic                     accept;
  logic                     port_active;
  logic    [     JOB_W-1:0] port_job;
  plane_e                   port_plane;
  logic    [BEAT_IDX_W-1:0] port_beat;
  logic                     port_fail;
  logic                     port_first;
  logic    [     JOB_W-1:0] port_job_now;
  plane_e                   port_plane_now;
  logic    [BEAT_IDX_W-1:0] port_index;
  logic                     port_in_range;
  logic                     port_at_last;
  logic                     port_fail_now;
  logic                     port_logical_last;
  logic                     port_hard;
  logic                     plane_kept;

  assign accept = rd_tvalid && rd_tready;
  assign port_first = !port_active;
  assign port_job_now = port_first ? rd_tuser.job : port_job;
  assign port_plane_now = port_first ? rd_tuser.plane : port_plane;
  assign port_index = port_first ? '0 : port_beat;
  assign port_in_range = (int'(port_index) < CW_BEATS);
  assign port_at_last = (int'(port_index) == LAST_BEAT);
  assign port_fail_now     = (!port_first && port_fail) ||
                             (port_in_range && rd_tuser.read_error) ||
                             (rd_tlast && (int'(port_index) < LAST_BEAT)) ||
                             (port_at_last && !rd_tlast);
  assign port_logical_last = port_in_range && (rd_tlast || port_at_last);
  assign port_hard = (port_plane_now == PLANE_HARD);

  // Only a plane of the full length can end without a failure, so its action
  // has been decided by the time its last beat is taken
  assign plane_kept = (in_act == ACT_HARD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_active <= 1'b0;
      port_job    <= '0;
      port_plane  <= PLANE_HARD;
      port_beat   <= '0;
      port_fail   <= 1'b0;
    end else if (accept) begin
      port_active <= !rd_tlast;
      port_job    <= port_job_now;
      port_plane  <= port_plane_now;
      port_beat   <= port_in_range ? port_index + 1'b1 : port_index;
      port_fail   <= port_fail_now;
    end
  end

  // Every hard plane is folded by eu_precheck, and one that is not stored
  // ends with err, so the verdict keeps its cycle while the slot lookup
  // takes the next one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat.valid <= 1'b0;
      beat.job   <= '0;
      beat.slot  <= '0;
      beat.beat  <= '0;
      beat.last  <= 1'b0;
      beat.err   <= 1'b0;
    end else begin
      beat.valid <= accept && port_in_range && port_hard;
      if (accept) begin
        beat.job  <= port_job_now;
        beat.slot <= in_slot;
        beat.beat <= port_index;
        beat.last <= port_logical_last;
        beat.err  <= port_logical_last && (port_fail_now || !plane_kept);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage, one cycle behind the input
  // ---------------------------------------------------------------------------
  logic                    s0_valid;
  logic                    s0_first;
  logic   [     JOB_W-1:0] s0_job;
  plane_e                  s0_plane;
  logic   [BEAT_IDX_W-1:0] s0_beat;
  logic                    s0_in_range;
  logic                    s0_fail;
  logic                    s0_last;
  logic   [    BEAT_W-1:0] s0_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid    <= 1'b0;
      s0_first    <= 1'b0;
      s0_job      <= '0;
      s0_plane    <= PLANE_HARD;
      s0_beat     <= '0;
      s0_in_range <= 1'b0;
      s0_fail     <= 1'b0;
      s0_last     <= 1'b0;
    end else begin
      s0_valid <= accept;
      if (accept) begin
        s0_first    <= port_first;
        s0_job      <= port_job_now;
        s0_plane    <= port_plane_now;
        s0_beat     <= port_index;
        s0_in_range <= port_in_range;
        s0_fail     <= port_fail_now;
        s0_last     <= rd_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s0_data <= rd_tdata;
    end
  end

  assign beat.data = s0_data;

  // ---------------------------------------------------------------------------
  // First-beat lookup and decision
  // ---------------------------------------------------------------------------
  logic                    first;
  logic                    job_ok;
  logic    [JOB_IDX_W-1:0] new_index;
  plane_e                  new_plane;
  logic                    is_hard;
  logic                    is_hi;
  logic                    is_lo;
  logic                    look_exp_hard;
  logic                    look_exp_soft;
  logic                    look_ended;
  logic                    look_hi_seen;
  logic                    look_lo_seen;
  pool_e                   look_pool;
  logic                    seen_this;
  logic                    seen_other;
  logic                    expected;
  action_e                 first_act;
  logic                    bind_valid;
  logic                    bind_ok;
  logic    [   SLOT_W-1:0] bind_slot;
  logic                    open_valid;
  logic                    find_hit;
  logic    [   SLOT_W-1:0] find_slot;

  assign first         = s0_first;
  assign job_ok        = (int'(s0_job) < NUM_JOBS);
  assign new_index     = s0_job[JOB_IDX_W-1:0];
  assign new_plane     = s0_plane;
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

  assign bind_valid = s0_valid && first && expected && is_hard;
  assign open_valid = s0_valid && first && (first_act == ACT_HARD) && (look_pool == POOL_SOFT) &&
                      look_exp_soft;

  // ---------------------------------------------------------------------------
  // Current beat and plane
  // ---------------------------------------------------------------------------
  action_e                 plane_act;
  logic    [    JOB_W-1:0] plane_job;
  logic    [JOB_IDX_W-1:0] plane_index;
  plane_e                  plane_kind;
  logic    [   SLOT_W-1:0] plane_slot;
  logic                    plane_pair;
  logic                    plane_closes;
  logic                    fail_now;
  logic                    plane_done;
  logic                    stored_act;

  assign plane_act    = first ? first_act : in_act;
  assign plane_job    = s0_job;
  assign plane_index  = plane_job[JOB_IDX_W-1:0];
  assign plane_kind   = s0_plane;
  assign plane_slot   = first ? (is_hard ? bind_slot : find_slot) : in_slot;
  assign plane_pair   = first ? find_hit : in_pair;
  assign plane_closes = first ? seen_other : in_closes;
  assign fail_now     = s0_fail;
  assign plane_done   = s0_valid && s0_last;
  assign stored_act   = (plane_act == ACT_HARD) || (plane_act == ACT_SOFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_act    <= ACT_PROTOCOL;
      in_slot   <= '0;
      in_pair   <= 1'b0;
      in_closes <= 1'b0;
    end else if (s0_valid && first) begin
      in_act    <= first_act;
      in_slot   <= plane_slot;
      in_pair   <= find_hit;
      in_closes <= seen_other;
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
      evt.protocol_error <= s0_valid && first && (first_act == ACT_PROTOCOL);
      evt.late_plane <= s0_valid && first && (first_act inside {ACT_LATE_HARD, ACT_LATE_SOFT});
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
          if (s0_valid && first && expected && (int'(new_index) == j)) begin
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
  logic                                   port_store;
  logic                                   deciding;
  logic                                   wr_valid;
  logic                                   done_valid;

  assign port_store = (port_plane == PLANE_SOFT_LO);

  // The second beat can arrive while the first is still being decided, so it
  // waits for room in the queue of its plane kind whatever the action will be
  assign deciding   = s0_valid && s0_first;

  always_comb begin
    if (!port_active) begin
      rd_tready = hard_space[0] && soft_space[0][0] && soft_space[1][0];
    end else if (int'(port_beat) >= CW_BEATS) begin
      rd_tready = 1'b1;
    end else if (deciding) begin
      rd_tready = (port_plane == PLANE_HARD) ? hard_space[port_beat[1:0]] :
          soft_space[port_store][port_beat[0]];
    end else if (in_act == ACT_HARD) begin
      rd_tready = hard_space[port_beat[1:0]];
    end else if (in_act == ACT_SOFT) begin
      rd_tready = soft_space[port_store][port_beat[0]];
    end else begin
      rd_tready = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Store write and plane completion
  // ---------------------------------------------------------------------------
  assign wr_valid   = s0_valid && s0_in_range && stored_act;
  assign done_valid = plane_done && stored_act && !fail_now;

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
      .open_job       (s0_job),
      .find_job       (s0_job),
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
      .wr_valid      (wr_valid),
      .wr_plane      (plane_kind),
      .wr_slot       (plane_slot),
      .wr_beat       (s0_beat),
      .wr_data       (s0_data),
      .staged_valid  (s0_valid && s0_in_range),
      .staged_plane  (s0_plane),
      .staged_bank   (s0_beat[1:0]),
      .hard_space    (hard_space),
      .soft_space    (soft_space),
      .done_valid    (done_valid),
      .done_plane    (plane_kind),
      .done_slot     (plane_slot),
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
