// =============================================================================
// eu_ingress_store_chk.sv : read port rules of the slot store
// =============================================================================

module eu_ingress_store_chk
  import eu_pkg::*;
#(
    parameter int HARD_SLOTS = 64,
    parameter int HARD_BANKS = 4,
    parameter int QUEUE      = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           clean_req,
    input plane_e                                         clean_plane,
    input logic   [    SLOT_W-1:0]                        clean_slot,
    input logic   [BEAT_IDX_W-1:0]                        clean_beat,
    input logic                                           clean_last,
    input logic                                           clean_rel,
    input logic                                           clean_gnt,
    input logic                                           clean_rvalid,
    input logic                                           bulk_req,
    input plane_e                                         bulk_plane,
    input logic   [    SLOT_W-1:0]                        bulk_slot,
    input logic   [BEAT_IDX_W-1:0]                        bulk_beat,
    input logic                                           bulk_last,
    input logic                                           bulk_rel,
    input logic                                           bulk_gnt,
    input logic                                           bulk_rvalid,
    input logic                                           done_valid,
    input plane_e                                         done_plane,
    input logic   [    SLOT_W-1:0]                        done_slot,
    input logic   [HARD_SLOTS-1:0]                        freed,
    input logic   [HARD_BANKS-1:0][QUEUE-1:0]             hard_held,
    input logic   [HARD_BANKS-1:0][QUEUE-1:0][SLOT_W-1:0] hard_tag
);

  // ---------------------------------------------------------------------------
  // Hard planes complete since their last free, with no beat still queued
  // ---------------------------------------------------------------------------
  logic [MAX_SLOTS-1:0] marked;
  logic [MAX_SLOTS-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
    end else begin
      for (int s = 0; s < HARD_SLOTS; s++) begin
        if (freed[s]) begin
          marked[s] <= 1'b0;
        end else if (done_valid && done_plane == PLANE_HARD && int'(done_slot) == s) begin
          marked[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    queued = '0;
    for (int b = 0; b < HARD_BANKS; b++) begin
      for (int i = 0; i < QUEUE; i++) begin
        if (hard_held[b][i]) begin
          queued[hard_tag[b][i]] = 1'b1;
        end
      end
    end
  end

  function automatic logic all_in_banks(logic [MAX_SLOTS-1:0] done_vec,
                                        logic [MAX_SLOTS-1:0] queue_vec, logic [SLOT_W-1:0] slot);
    if (int'(slot) >= HARD_SLOTS) return 1'b0;
    return done_vec[slot] && !queue_vec[slot];
  endfunction

  a_clean_readable :
  assert property (@(posedge clk) disable iff (!rst_n) clean_gnt |-> all_in_banks(
      marked, queued, clean_slot
  ));

  a_bulk_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_gnt && bulk_plane == PLANE_HARD |-> all_in_banks(
      marked, queued, bulk_slot
  ));

  // ---------------------------------------------------------------------------
  // Request rules and read latency
  // ---------------------------------------------------------------------------
  a_clean_hard_only :
  assert property (@(posedge clk) disable iff (!rst_n) clean_req |-> clean_plane == PLANE_HARD);

  a_clean_beat :
  assert property (@(posedge clk) disable iff (!rst_n) clean_req |-> int'(clean_beat) < CW_BEATS);

  a_bulk_beat :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req |-> int'(bulk_beat) < CW_BEATS);

  a_clean_rel_last :
  assert property (@(posedge clk) disable iff (!rst_n) clean_req && clean_rel |-> clean_last);

  a_bulk_rel_last :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req && bulk_rel |-> bulk_last);

  a_clean_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) clean_gnt |-> clean_req);

  a_bulk_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_gnt |-> bulk_req);

  a_clean_latency :
  assert property (@(posedge clk) disable iff (!rst_n) clean_gnt |-> ##SLOT_RD_LAT clean_rvalid);

  a_bulk_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_gnt |-> ##SLOT_RD_LAT bulk_rvalid);

  a_clean_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !clean_gnt |-> ##SLOT_RD_LAT !clean_rvalid);

  a_bulk_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !bulk_gnt |-> ##SLOT_RD_LAT !bulk_rvalid);

  // Cover points
  c_clean_bulk_compete :
  cover property (@(posedge clk) disable iff (!rst_n) clean_req && bulk_req && !(clean_gnt && bulk_gnt));

endmodule

bind eu_ingress_store eu_ingress_store_chk #(
    .HARD_SLOTS(HARD_SLOTS),
    .HARD_BANKS(HARD_BANKS),
    .QUEUE     (QUEUE)
) u_eu_ingress_store_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clean_req   (clean_rd.req),
    .clean_plane (clean_rd.plane),
    .clean_slot  (clean_rd.slot),
    .clean_beat  (clean_rd.beat),
    .clean_last  (clean_rd.last),
    .clean_rel   (clean_rd.rel),
    .clean_gnt   (clean_rd.gnt),
    .clean_rvalid(clean_rd.rvalid),
    .bulk_req    (bulk_rd.req),
    .bulk_plane  (bulk_rd.plane),
    .bulk_slot   (bulk_rd.slot),
    .bulk_beat   (bulk_rd.beat),
    .bulk_last   (bulk_rd.last),
    .bulk_rel    (bulk_rd.rel),
    .bulk_gnt    (bulk_rd.gnt),
    .bulk_rvalid (bulk_rd.rvalid),
    .done_valid  (done_valid),
    .done_plane  (done_plane),
    .done_slot   (done_slot),
    .freed       (freed),
    .hard_held   (hard_held),
    .hard_tag    (hard_tag)
);
