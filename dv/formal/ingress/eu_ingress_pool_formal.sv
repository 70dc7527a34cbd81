// =============================================================================
// eu_ingress_pool_formal.sv : eu_ingress_pool proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_ingress_pool_formal
  import eu_pkg::*;
#(
    parameter int NORMAL_SLOTS  = 2,
    parameter int SOFT_SLOTS    = 2,
    parameter int REBUILD_SLOTS = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               bind_valid,
    input pool_e              bind_pool,
    input logic               open_valid,
    input logic  [ JOB_W-1:0] open_job,
    input logic  [ JOB_W-1:0] find_job,
    input logic               close_valid,
    input logic  [SLOT_W-1:0] close_slot,
    input logic               clean_free,
    input logic  [SLOT_W-1:0] clean_free_slot,
    input logic               bulk_free,
    input logic  [SLOT_W-1:0] bulk_free_slot,
    input logic               seq_free,
    input logic  [SLOT_W-1:0] seq_free_slot,
    input logic               out_free,
    input logic  [SLOT_W-1:0] out_free_slot,
    input logic               fail_free,
    input logic  [SLOT_W-1:0] fail_free_slot
);

  localparam int HARD_SLOTS = NORMAL_SLOTS + SOFT_SLOTS + REBUILD_SLOTS;
  localparam int SOFT_BASE = NORMAL_SLOTS;
  localparam int LEVEL_W = 7;
  localparam int FREES = 5;
  localparam int CREDIT_W = 4;
  localparam int BASE[NUM_POOLS] = '{0, NORMAL_SLOTS, NORMAL_SLOTS + SOFT_SLOTS};
  localparam int SIZE[NUM_POOLS] = '{NORMAL_SLOTS, SOFT_SLOTS, REBUILD_SLOTS};

  logic                                            bind_ok;
  logic [    SLOT_W-1:0]                           bind_slot;
  logic                                            find_hit;
  logic [    SLOT_W-1:0]                           find_slot;
  logic [HARD_SLOTS-1:0]                           freed;
  logic [ NUM_POOLS-1:0]                           slot_credit;
  logic [ NUM_POOLS-1:0][             LEVEL_W-1:0] free_level;
  logic [     FREES-1:0]                           request;
  logic [     FREES-1:0][              SLOT_W-1:0] request_slot;
  logic [     FREES-1:0]                           arrived;
  logic [     FREES-1:0][              SLOT_W-1:0] arrived_slot;
  logic [HARD_SLOTS-1:0]                           owned;
  logic [HARD_SLOTS-1:0]                           held;
  logic [HARD_SLOTS-1:0]                           pending;
  logic [SOFT_SLOTS-1:0]                           paired;
  logic [ NUM_POOLS-1:0][            CREDIT_W-1:0] credits;
  logic [ NUM_POOLS-1:0][$clog2(HARD_SLOTS+1)-1:0] free_count;
  logic                                            bound;

  `EU_FORMAL_RESET

  eu_ingress_pool #(
      .NORMAL_SLOTS (NORMAL_SLOTS),
      .SOFT_SLOTS   (SOFT_SLOTS),
      .REBUILD_SLOTS(REBUILD_SLOTS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bind_valid     (bind_valid),
      .bind_pool      (bind_pool),
      .bind_ok        (bind_ok),
      .bind_slot      (bind_slot),
      .open_valid     (open_valid),
      .open_job       (open_job),
      .find_job       (find_job),
      .find_hit       (find_hit),
      .find_slot      (find_slot),
      .close_valid    (close_valid),
      .close_slot     (close_slot),
      .clean_free     (clean_free),
      .clean_free_slot(clean_free_slot),
      .bulk_free      (bulk_free),
      .bulk_free_slot (bulk_free_slot),
      .seq_free       (seq_free),
      .seq_free_slot  (seq_free_slot),
      .out_free       (out_free),
      .out_free_slot  (out_free_slot),
      .fail_free      (fail_free),
      .fail_free_slot (fail_free_slot),
      .freed          (freed),
      .slot_credit    (slot_credit),
      .free_level     (free_level)
  );

  assign bound = bind_valid && bind_ok;

  // ---------------------------------------------------------------------------
  // Slots the environment holds, freed at the inputs
  // ---------------------------------------------------------------------------
  assign request = {fail_free, out_free, seq_free, bulk_free, clean_free};
  assign request_slot = {
    fail_free_slot, out_free_slot, seq_free_slot, bulk_free_slot, clean_free_slot
  };

  eu_ingress_held #(
      .HARD_SLOTS(HARD_SLOTS),
      .FREES     (FREES)
  ) u_owned (
      .clk       (clk),
      .rst_n     (rst_n),
      .bind_valid(bind_valid),
      .bind_ok   (bind_ok),
      .bind_slot (bind_slot),
      .free      (request),
      .free_slot (request_slot),
      .held      (owned)
  );

  // ---------------------------------------------------------------------------
  // Slots held as the pool sees them, freed where the frees arrive
  // ---------------------------------------------------------------------------
  assign arrived = {
    fail_free, u_dut.out_free_q, u_dut.seq_free_q, u_dut.bulk_free_q, u_dut.clean_free_q
  };
  assign arrived_slot = {
    fail_free_slot,
    u_dut.out_free_slot_q,
    u_dut.seq_free_slot_q,
    u_dut.bulk_free_slot_q,
    u_dut.clean_free_slot_q
  };

  eu_ingress_held #(
      .HARD_SLOTS(HARD_SLOTS),
      .FREES     (FREES)
  ) u_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .bind_valid(bind_valid),
      .bind_ok   (bind_ok),
      .bind_slot (bind_slot),
      .free      (arrived),
      .free_slot (arrived_slot),
      .held      (held)
  );

  always_comb begin
    pending = '0;
    pending[SOFT_BASE+:SOFT_SLOTS] = u_dut.free_pending;
  end

  // ---------------------------------------------------------------------------
  // Credits and sensing pairs of the environment
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
      paired  <= '0;
    end else begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        credits[p] <= credits[p] + CREDIT_W'(slot_credit[p]) -
            CREDIT_W'(bound && int'(bind_pool) == p);
      end
      for (int k = 0; k < SOFT_SLOTS; k++) begin
        if (open_valid && int'(bind_slot) == SOFT_BASE + k) begin
          paired[k] <= 1'b1;
        end else if (close_valid && int'(close_slot) == SOFT_BASE + k) begin
          paired[k] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      free_count[p] = '0;
      for (int s = BASE[p]; s < BASE[p] + SIZE[p]; s++) begin
        free_count[p] = free_count[p] + u_dut.free_q[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A plane binds only with a credit of its pool in hand, a pair opens only
  // with a soft pool binding, and a pair closes only while it is open. Every
  // free names a slot the environment holds, at most once a cycle, except
  // that a failed first beat frees the slot it binds.
  always_comb begin
    if (!rst_n) begin
      assume (!bind_valid && !open_valid && !close_valid && request == '0);
    end
    if (bind_valid) begin
      assume (int'(bind_pool) < NUM_POOLS && credits[bind_pool] != '0);
    end
    if (open_valid) begin
      assume (bind_valid && bind_pool == POOL_SOFT);
    end
    if (close_valid) begin
      assume (int'(close_slot) >= SOFT_BASE && int'(close_slot) < SOFT_BASE + SOFT_SLOTS);
      assume (paired[close_slot-SOFT_BASE]);
    end
    for (int f = 0; f < FREES; f++) begin
      if (request[f]) begin
        assume (int'(request_slot[f]) < HARD_SLOTS);
        assume (owned[request_slot[f]] || (f == FREES - 1 && bound && bind_slot == request_slot[f]));
        for (int g = 0; g < f; g++) begin
          assume (!request[g] || request_slot[g] != request_slot[f]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_bind_has_slot : assert (!bind_valid || bind_ok);
      a_bind_free : assert (!bound || u_dut.free_q[bind_slot]);
      a_pair_model : assert (paired == u_dut.pair_open);
      a_distinct_frees : assert ($countones(u_dut.free_req) == $countones(arrived));
    end
  end

  for (genvar s = 0; s < HARD_SLOTS; s++) begin : g_slot
    always_comb begin
      if (started && rst_n) begin
        a_slot_once : assert (int'(u_dut.free_q[s]) + int'(held[s]) + int'(pending[s]) == 1);
      end
    end
  end

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    always_comb begin
      if (started && rst_n) begin
        a_conservation :
        assert (int'(free_count[p]) == int'(u_dut.owed[p]) + int'(u_dut.freed_count[p]) +
                int'(slot_credit[p]) + int'(credits[p]));
        a_granted_within_free :
        assert (int'(credits[p]) + int'(slot_credit[p]) <= int'(free_count[p]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_deferred_free : cover (close_valid && u_dut.free_pending != '0);
      c_normal_empty : cover (free_count[POOL_NORMAL] == '0 && credits[POOL_NORMAL] == '0);
      c_fail_on_bind : cover (fail_free && bound && bind_slot == fail_free_slot);
      c_three_frees : cover ($countones(arrived) >= 3);
      c_rebound : cover (bound && int'(bind_slot) == SOFT_BASE && u_dut.freed[SOFT_BASE]);
    end
  end

endmodule
