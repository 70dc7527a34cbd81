// =============================================================================
// eu_ingress_pool.sv : slot pools, frees, pairing and transfer credits
// =============================================================================

module eu_ingress_pool
  import eu_pkg::*;
#(
    parameter  int NORMAL_SLOTS  = 48,
    parameter  int SOFT_SLOTS    = 8,
    parameter  int REBUILD_SLOTS = 8,
    localparam int HARD_SLOTS    = NORMAL_SLOTS + SOFT_SLOTS + REBUILD_SLOTS,
    localparam int LEVEL_W       = 7
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Binding at the first beat of a hard plane
    input  logic                                bind_valid,
    input  pool_e                               bind_pool,
    output logic                                bind_ok,
    output logic  [    SLOT_W-1:0]              bind_slot,
    // Sensing pairs of soft pool slots
    input  logic                                open_valid,
    input  logic  [     JOB_W-1:0]              open_job,
    input  logic  [     JOB_W-1:0]              find_job,
    output logic                                find_hit,
    output logic  [    SLOT_W-1:0]              find_slot,
    input  logic                                close_valid,
    input  logic  [    SLOT_W-1:0]              close_slot,
    // Free requests
    input  logic                                clean_free,
    input  logic  [    SLOT_W-1:0]              clean_free_slot,
    input  logic                                bulk_free,
    input  logic  [    SLOT_W-1:0]              bulk_free_slot,
    input  logic                                seq_free,
    input  logic  [    SLOT_W-1:0]              seq_free_slot,
    input  logic                                out_free,
    input  logic  [    SLOT_W-1:0]              out_free_slot,
    input  logic                                fail_free,
    input  logic  [    SLOT_W-1:0]              fail_free_slot,
    // Results
    output logic  [HARD_SLOTS-1:0]              freed,
    output logic  [ NUM_POOLS-1:0]              slot_credit,
    output logic  [ NUM_POOLS-1:0][LEVEL_W-1:0] free_level
);

  localparam int SOFT_BASE = NORMAL_SLOTS;
  localparam int REBUILD_BASE = NORMAL_SLOTS + SOFT_SLOTS;
  localparam int OWED_W = $clog2(MAX_SLOTS + 1);
  localparam int NORMAL_CNT_W = $clog2(NORMAL_SLOTS + 1);
  localparam int SOFT_CNT_W = $clog2(SOFT_SLOTS + 1);
  localparam int REBUILD_CNT_W = $clog2(REBUILD_SLOTS + 1);

  function automatic logic [HARD_SLOTS-1:0] range_mask(int base, int size);
    logic [HARD_SLOTS-1:0] mask;
    mask = '0;
    for (int s = base; s < base + size; s++) begin
      mask[s] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [HARD_SLOTS-1:0] NORMAL_MASK = range_mask(0, NORMAL_SLOTS);
  localparam logic [HARD_SLOTS-1:0] SOFT_MASK = range_mask(SOFT_BASE, SOFT_SLOTS);
  localparam logic [HARD_SLOTS-1:0] REBUILD_MASK = range_mask(REBUILD_BASE, REBUILD_SLOTS);

  function automatic logic [HARD_SLOTS-1:0] slot_bit(logic valid, logic [SLOT_W-1:0] slot);
    logic [HARD_SLOTS-1:0] hit;
    hit = '0;
    for (int s = 0; s < HARD_SLOTS; s++) begin
      hit[s] = valid && (int'(slot) == s);
    end
    return hit;
  endfunction

  logic [HARD_SLOTS-1:0] free_q;

  // ---------------------------------------------------------------------------
  // Lowest free slot of each pool
  // ---------------------------------------------------------------------------
  // The search runs on the free register for every pool at once, so the pool
  // of the plane, which comes late from the job lookup, only selects a result.
  localparam logic [HARD_SLOTS-1:0] POOL_MASK[NUM_POOLS] = '{NORMAL_MASK, SOFT_MASK, REBUILD_MASK};

  logic [ NUM_POOLS-1:0]                 pool_ok;
  logic [ NUM_POOLS-1:0][    SLOT_W-1:0] pool_slot;
  logic [ NUM_POOLS-1:0][HARD_SLOTS-1:0] pool_pick;
  logic [HARD_SLOTS-1:0]                 bind_hit;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      logic [HARD_SLOTS-1:0] candidates;
      candidates   = free_q & POOL_MASK[p];
      pool_ok[p]   = (candidates != '0);
      pool_pick[p] = candidates & (~candidates + 1'b1);
      pool_slot[p] = '0;
      for (int s = HARD_SLOTS - 1; s >= 0; s--) begin
        if (candidates[s]) begin
          pool_slot[p] = SLOT_W'(unsigned'(s));
        end
      end
    end
  end

  always_comb begin
    bind_ok   = 1'b0;
    bind_slot = '0;
    bind_hit  = '0;
    if (int'(bind_pool) < NUM_POOLS) begin
      bind_ok   = pool_ok[bind_pool];
      bind_slot = pool_slot[bind_pool];
      bind_hit  = (bind_valid && pool_ok[bind_pool]) ? pool_pick[bind_pool] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sensing pairs: owner job and deferred free of each soft pool slot
  // ---------------------------------------------------------------------------
  logic [SOFT_SLOTS-1:0]            pair_open;
  logic [SOFT_SLOTS-1:0]            free_pending;
  logic [SOFT_SLOTS-1:0][JOB_W-1:0] pair_owner;
  logic [SOFT_SLOTS-1:0]            opening;
  logic [SOFT_SLOTS-1:0]            closing;
  logic [SOFT_SLOTS-1:0]            owner_hit;
  logic [HARD_SLOTS-1:0]            close_hit;

  assign close_hit = slot_bit(close_valid, close_slot);

  always_comb begin
    for (int k = 0; k < SOFT_SLOTS; k++) begin
      opening[k]   = open_valid && bind_hit[SOFT_BASE+k];
      closing[k]   = close_hit[SOFT_BASE+k];
      owner_hit[k] = pair_open[k] && (pair_owner[k] == find_job);
    end
  end

  always_comb begin
    find_hit  = (owner_hit != '0);
    find_slot = '0;
    for (int k = SOFT_SLOTS - 1; k >= 0; k--) begin
      if (owner_hit[k]) begin
        find_slot = SLOT_W'(unsigned'(SOFT_BASE + k));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frees, several a cycle
  // ---------------------------------------------------------------------------
  // Frees from the read ports and the other units are registered first,
  // because the read port frees follow the grant, which depends on inputs
  // that arrive late. A slot comes free one cycle later, and its credit with it.
  logic                  clean_free_q;
  logic [    SLOT_W-1:0] clean_free_slot_q;
  logic                  bulk_free_q;
  logic [    SLOT_W-1:0] bulk_free_slot_q;
  logic                  seq_free_q;
  logic [    SLOT_W-1:0] seq_free_slot_q;
  logic                  out_free_q;
  logic [    SLOT_W-1:0] out_free_slot_q;
  logic [HARD_SLOTS-1:0] free_req;
  logic [SOFT_SLOTS-1:0] hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_free_q <= 1'b0;
      bulk_free_q  <= 1'b0;
      seq_free_q   <= 1'b0;
      out_free_q   <= 1'b0;
    end else begin
      clean_free_q <= clean_free;
      bulk_free_q  <= bulk_free;
      seq_free_q   <= seq_free;
      out_free_q   <= out_free;
    end
  end

  always_ff @(posedge clk) begin
    clean_free_slot_q <= clean_free_slot;
    bulk_free_slot_q  <= bulk_free_slot;
    seq_free_slot_q   <= seq_free_slot;
    out_free_slot_q   <= out_free_slot;
  end

  assign free_req = slot_bit(
      clean_free_q, clean_free_slot_q
  ) | slot_bit(
      bulk_free_q, bulk_free_slot_q
  ) | slot_bit(
      seq_free_q, seq_free_slot_q
  ) | slot_bit(
      out_free_q, out_free_slot_q
  ) | slot_bit(
      fail_free, fail_free_slot
  );

  // A soft pool slot is held while its sensing planes are still to come, so
  // its credit is not granted again before they have been written.
  always_comb begin
    freed = free_req;
    for (int k = 0; k < SOFT_SLOTS; k++) begin
      hold[k]            = (pair_open[k] || opening[k]) && !closing[k];
      freed[SOFT_BASE+k] = (free_req[SOFT_BASE+k] && !hold[k]) || (closing[k] && free_pending[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q       <= '1;
      pair_open    <= '0;
      free_pending <= '0;
    end else begin
      free_q <= (free_q & ~bind_hit) | freed;
      for (int k = 0; k < SOFT_SLOTS; k++) begin
        if (opening[k]) begin
          pair_open[k] <= 1'b1;
        end else if (closing[k]) begin
          pair_open[k] <= 1'b0;
        end
        if (closing[k] || (opening[k] && !free_req[SOFT_BASE+k])) begin
          free_pending[k] <= 1'b0;
        end else if (free_req[SOFT_BASE+k] && hold[k]) begin
          free_pending[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SOFT_SLOTS; k++) begin
      if (opening[k]) begin
        pair_owner[k] <= open_job;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits owed to the channel sequencer, one a pool a cycle
  // ---------------------------------------------------------------------------
  logic [ NORMAL_CNT_W-1:0]             normal_freed;
  logic [   SOFT_CNT_W-1:0]             soft_freed;
  logic [REBUILD_CNT_W-1:0]             rebuild_freed;
  logic [    NUM_POOLS-1:0][OWED_W-1:0] freed_count;
  logic [    NUM_POOLS-1:0][OWED_W-1:0] owed;
  logic [    NUM_POOLS-1:0]             grant;

  eu_popcount #(
      .WIDTH(NORMAL_SLOTS),
      .PIPE (1)
  ) u_normal_freed (
      .clk(clk),
      .in (freed[NORMAL_SLOTS-1:0]),
      .out(normal_freed)
  );

  eu_popcount #(
      .WIDTH(SOFT_SLOTS),
      .PIPE (1)
  ) u_soft_freed (
      .clk(clk),
      .in (freed[SOFT_BASE+:SOFT_SLOTS]),
      .out(soft_freed)
  );

  eu_popcount #(
      .WIDTH(REBUILD_SLOTS),
      .PIPE (1)
  ) u_rebuild_freed (
      .clk(clk),
      .in (freed[REBUILD_BASE+:REBUILD_SLOTS]),
      .out(rebuild_freed)
  );

  assign freed_count[POOL_NORMAL]  = OWED_W'(normal_freed);
  assign freed_count[POOL_SOFT]    = OWED_W'(soft_freed);
  assign freed_count[POOL_REBUILD] = OWED_W'(rebuild_freed);

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      grant[p] = (owed[p] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed[POOL_NORMAL]  <= OWED_W'(NORMAL_SLOTS);
      owed[POOL_SOFT]    <= OWED_W'(SOFT_SLOTS);
      owed[POOL_REBUILD] <= OWED_W'(REBUILD_SLOTS);
      slot_credit        <= '0;
    end else begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        owed[p] <= owed[p] + freed_count[p] - OWED_W'(grant[p]);
      end
      slot_credit <= grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Free slot levels
  // ---------------------------------------------------------------------------
  logic [ NORMAL_CNT_W-1:0] normal_level;
  logic [   SOFT_CNT_W-1:0] soft_level;
  logic [REBUILD_CNT_W-1:0] rebuild_level;

  eu_popcount #(
      .WIDTH(NORMAL_SLOTS),
      .PIPE (1)
  ) u_normal_level (
      .clk(clk),
      .in (free_q[NORMAL_SLOTS-1:0]),
      .out(normal_level)
  );

  eu_popcount #(
      .WIDTH(SOFT_SLOTS),
      .PIPE (1)
  ) u_soft_level (
      .clk(clk),
      .in (free_q[SOFT_BASE+:SOFT_SLOTS]),
      .out(soft_level)
  );

  eu_popcount #(
      .WIDTH(REBUILD_SLOTS),
      .PIPE (1)
  ) u_rebuild_level (
      .clk(clk),
      .in (free_q[REBUILD_BASE+:REBUILD_SLOTS]),
      .out(rebuild_level)
  );

  assign free_level[POOL_NORMAL]  = LEVEL_W'(normal_level);
  assign free_level[POOL_SOFT]    = LEVEL_W'(soft_level);
  assign free_level[POOL_REBUILD] = LEVEL_W'(rebuild_level);

endmodule
