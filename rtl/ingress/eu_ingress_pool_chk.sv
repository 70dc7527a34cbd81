// =============================================================================
// eu_ingress_pool_chk.sv : credit conservation and single frees
// =============================================================================

module eu_ingress_pool_chk
  import eu_pkg::*;
#(
    parameter int NORMAL_SLOTS  = 48,
    parameter int SOFT_SLOTS    = 8,
    parameter int REBUILD_SLOTS = 8,
    parameter int HARD_SLOTS    = 64,
    parameter int OWED_W        = 7
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               bind_valid,
    input pool_e                              bind_pool,
    input logic                               open_valid,
    input logic                               close_valid,
    input logic  [    SLOT_W-1:0]             close_slot,
    input logic  [SOFT_SLOTS-1:0]             pair_open,
    input logic                               bind_ok,
    input logic  [    SLOT_W-1:0]             bind_slot,
    input logic  [HARD_SLOTS-1:0]             free_q,
    input logic  [SOFT_SLOTS-1:0]             free_pending,
    input logic  [HARD_SLOTS-1:0]             free_req,
    input logic                               clean_free,
    input logic  [    SLOT_W-1:0]             clean_free_slot,
    input logic                               bulk_free,
    input logic  [    SLOT_W-1:0]             bulk_free_slot,
    input logic                               seq_free,
    input logic  [    SLOT_W-1:0]             seq_free_slot,
    input logic                               out_free,
    input logic  [    SLOT_W-1:0]             out_free_slot,
    input logic                               fail_free,
    input logic  [    SLOT_W-1:0]             fail_free_slot,
    input logic  [ NUM_POOLS-1:0][OWED_W-1:0] owed,
    input logic  [ NUM_POOLS-1:0][OWED_W-1:0] freed_count,
    input logic  [ NUM_POOLS-1:0]             slot_credit
);

  localparam int BASE[NUM_POOLS] = '{0, NORMAL_SLOTS, NORMAL_SLOTS + SOFT_SLOTS};
  localparam int SIZE[NUM_POOLS] = '{NORMAL_SLOTS, SOFT_SLOTS, REBUILD_SLOTS};

  function automatic int pool_of(logic [SLOT_W-1:0] slot);
    if (int'(slot) < NORMAL_SLOTS) return 0;
    if (int'(slot) < NORMAL_SLOTS + SOFT_SLOTS) return 1;
    return 2;
  endfunction

  function automatic logic released(logic [HARD_SLOTS-1:0] free_vec, logic [SOFT_SLOTS-1:0] pending,
                                    logic [SLOT_W-1:0] slot);
    int s;
    s = int'(slot);
    if (s >= HARD_SLOTS) return 1'b1;
    if (free_vec[s]) return 1'b1;
    if (s >= NORMAL_SLOTS && s < NORMAL_SLOTS + SOFT_SLOTS) return pending[s-NORMAL_SLOTS];
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits out and not yet spent by a binding
  // ---------------------------------------------------------------------------
  int outstanding[NUM_POOLS];
  int free_count [NUM_POOLS];

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      free_count[p] = 0;
      for (int s = BASE[p]; s < BASE[p] + SIZE[p]; s++) begin
        free_count[p] += int'(free_q[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        outstanding[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        outstanding[p] <= outstanding[p] + int'(slot_credit[p]) -
            int'(bind_valid && bind_ok && pool_of(bind_slot) == p);
      end
    end
  end

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_conservation :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_count[p] == int'(owed[p]) + int'(freed_count[p]) + int'(slot_credit[p]) +
                         outstanding[p]);

    a_spent_within_granted :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[p] >= 0);

    a_granted_within_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[p] + int'(slot_credit[p]) <= free_count[p]);
  end

  // ---------------------------------------------------------------------------
  // Transfers start only with a free slot, and every slot is freed once
  // ---------------------------------------------------------------------------
  int requests;

  always_comb begin
    requests = int'(clean_free) + int'(bulk_free) + int'(seq_free) + int'(out_free) +
               int'(fail_free);
  end

  a_bind_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> bind_ok);

  a_distinct_frees :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(free_req) == requests);

  a_clean_once :
  assert property (@(posedge clk) disable iff (!rst_n) clean_free |-> !released(
      free_q, free_pending, clean_free_slot
  ));

  a_bulk_once :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_free |-> !released(
      free_q, free_pending, bulk_free_slot
  ));

  a_seq_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_free |-> !released(
      free_q, free_pending, seq_free_slot
  ));

  a_out_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_free |-> !released(
      free_q, free_pending, out_free_slot
  ));

  a_fail_once :
  assert property (@(posedge clk) disable iff (!rst_n) fail_free |-> !released(
      free_q, free_pending, fail_free_slot
  ) || (bind_valid && bind_ok && bind_slot == fail_free_slot));

  // ---------------------------------------------------------------------------
  // Each slot is free, held or waiting for its pair to close, never two
  // ---------------------------------------------------------------------------
  localparam int FREES = 5;

  logic [     FREES-1:0]             arrived;
  logic [     FREES-1:0][SLOT_W-1:0] arrived_slot;
  logic [HARD_SLOTS-1:0]             held;
  logic [HARD_SLOTS-1:0]             waiting;
  logic                              bind_was_free;

  assign arrived = {fail_free, out_free, seq_free, bulk_free, clean_free};
  assign arrived_slot = {
    fail_free_slot, out_free_slot, seq_free_slot, bulk_free_slot, clean_free_slot
  };

  always_comb begin
    bind_was_free = 1'b0;
    for (int s = 0; s < HARD_SLOTS; s++) begin
      bind_was_free = bind_was_free || (free_q[s] && int'(bind_slot) == s);
    end
  end

  always_comb begin
    waiting = '0;
    waiting[NORMAL_SLOTS+:SOFT_SLOTS] = free_pending;
  end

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

  // Rules of the ingress pipeline, taken as assumptions by the proof
  logic close_paired;

  always_comb begin
    close_paired = 1'b0;
    for (int k = 0; k < SOFT_SLOTS; k++) begin
      close_paired = close_paired || (pair_open[k] && int'(close_slot) == NORMAL_SLOTS + k);
    end
  end

  a_open_soft_bind :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> bind_valid && bind_pool == POOL_SOFT);

  a_close_paired :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_paired);

  a_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid && bind_ok |-> bind_was_free);

  for (genvar s = 0; s < HARD_SLOTS; s++) begin : g_slot
    a_slot_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(free_q[s]) + int'(held[s]) + int'(waiting[s]) == 1);
  end

endmodule

bind eu_ingress_pool eu_ingress_pool_chk #(
    .NORMAL_SLOTS (NORMAL_SLOTS),
    .SOFT_SLOTS   (SOFT_SLOTS),
    .REBUILD_SLOTS(REBUILD_SLOTS),
    .HARD_SLOTS   (HARD_SLOTS),
    .OWED_W       (OWED_W)
) u_eu_ingress_pool_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bind_valid     (bind_valid),
    .bind_pool      (bind_pool),
    .open_valid     (open_valid),
    .close_valid    (close_valid),
    .close_slot     (close_slot),
    .pair_open      (pair_open),
    .bind_ok        (bind_ok),
    .bind_slot      (bind_slot),
    .free_q         (free_q),
    .free_pending   (free_pending),
    .free_req       (free_req),
    .clean_free     (clean_free_q),
    .clean_free_slot(clean_free_slot_q),
    .bulk_free      (bulk_free_q),
    .bulk_free_slot (bulk_free_slot_q),
    .seq_free       (seq_free_q),
    .seq_free_slot  (seq_free_slot_q),
    .out_free       (out_free_q),
    .out_free_slot  (out_free_slot_q),
    .fail_free      (fail_free),
    .fail_free_slot (fail_free_slot),
    .owed           (owed),
    .freed_count    (freed_count),
    .slot_credit    (slot_credit)
);
