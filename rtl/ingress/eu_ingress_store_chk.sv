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
    input logic                                           clean_issue,
    input logic   [    SLOT_W-1:0]                        clean_issue_slot,
    input logic                                           bulk_req,
    input plane_e                                         bulk_plane,
    input logic   [    SLOT_W-1:0]                        bulk_slot,
    input logic   [BEAT_IDX_W-1:0]                        bulk_beat,
    input logic                                           bulk_last,
    input logic                                           bulk_rel,
    input logic                                           bulk_gnt,
    input logic                                           bulk_rvalid,
    input logic                                           bulk_issue,
    input plane_e                                         bulk_issue_plane,
    input logic   [    SLOT_W-1:0]                        bulk_issue_slot,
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
  assert property (@(posedge clk) disable iff (!rst_n) clean_issue |-> all_in_banks(
      marked, queued, clean_issue_slot
  ));

  a_bulk_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_issue && bulk_issue_plane == PLANE_HARD |-> all_in_banks(
      marked, queued, bulk_issue_slot
  ));

  // ---------------------------------------------------------------------------
  // Request rules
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

  // ---------------------------------------------------------------------------
  // Handshake, order and latency
  // ---------------------------------------------------------------------------
  localparam int OPEN_MAX = SLOT_RD_LAT + 2;
  localparam int OPEN_W = $clog2(OPEN_MAX + 2);

  logic [OPEN_W-1:0] clean_open;
  logic [OPEN_W-1:0] bulk_open;
  logic [OPEN_W-1:0] clean_issued;
  logic [OPEN_W-1:0] bulk_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_open   <= '0;
      bulk_open    <= '0;
      clean_issued <= '0;
      bulk_issued  <= '0;
    end else begin
      clean_open   <= clean_open + OPEN_W'(clean_req && clean_gnt) - OPEN_W'(clean_rvalid);
      bulk_open    <= bulk_open + OPEN_W'(bulk_req && bulk_gnt) - OPEN_W'(bulk_rvalid);
      clean_issued <= clean_issued + OPEN_W'(clean_issue) - OPEN_W'(clean_rvalid);
      bulk_issued  <= bulk_issued + OPEN_W'(bulk_issue) - OPEN_W'(bulk_rvalid);
    end
  end

  // The ready must not wait for the request, so it is checked against the
  // requests taken and not yet issued, which the slice can hold two of
  a_clean_gnt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean_gnt == (int'(clean_open) - int'(clean_issued) < 2));

  a_bulk_gnt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_gnt == (int'(bulk_open) - int'(bulk_issued) < 2));

  a_clean_issue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) clean_issue |-> clean_open > clean_issued);

  a_bulk_issue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_issue |-> bulk_open > bulk_issued);

  a_clean_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(clean_open) <= OPEN_MAX);

  a_bulk_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bulk_open) <= OPEN_MAX);

  a_clean_latency :
  assert property (@(posedge clk) disable iff (!rst_n) clean_issue |-> ##SLOT_RD_LAT clean_rvalid);

  a_bulk_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_issue |-> ##SLOT_RD_LAT bulk_rvalid);

  a_clean_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !clean_issue |-> ##SLOT_RD_LAT !clean_rvalid);

  a_bulk_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !bulk_issue |-> ##SLOT_RD_LAT !bulk_rvalid);

  // Cover points
  c_clean_bulk_compete :
  cover property (@(posedge clk) disable iff (!rst_n) clean_issue && !bulk_issue && bulk_open > bulk_issued);

  c_clean_held :
  cover property (@(posedge clk) disable iff (!rst_n) clean_open > clean_issued && !clean_issue);

  c_bulk_full :
  cover property (@(posedge clk) disable iff (!rst_n) bulk_req && !bulk_gnt);

endmodule

bind eu_ingress_store eu_ingress_store_chk #(
    .HARD_SLOTS(HARD_SLOTS),
    .HARD_BANKS(HARD_BANKS),
    .QUEUE     (QUEUE)
) u_eu_ingress_store_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clean_req       (clean_rd.req),
    .clean_plane     (clean_rd.plane),
    .clean_slot      (clean_rd.slot),
    .clean_beat      (clean_rd.beat),
    .clean_last      (clean_rd.last),
    .clean_rel       (clean_rd.rel),
    .clean_gnt       (clean_rd.gnt),
    .clean_rvalid    (clean_rd.rvalid),
    .clean_issue     (clean_issue),
    .clean_issue_slot(clean_head.slot),
    .bulk_req        (bulk_rd.req),
    .bulk_plane      (bulk_rd.plane),
    .bulk_slot       (bulk_rd.slot),
    .bulk_beat       (bulk_rd.beat),
    .bulk_last       (bulk_rd.last),
    .bulk_rel        (bulk_rd.rel),
    .bulk_gnt        (bulk_rd.gnt),
    .bulk_rvalid     (bulk_rd.rvalid),
    .bulk_issue      (bulk_issue),
    .bulk_issue_plane(bulk_head.plane),
    .bulk_issue_slot (bulk_head.slot),
    .done_valid      (done_valid),
    .done_plane      (done_plane),
    .done_slot       (done_slot),
    .freed           (freed),
    .hard_held       (hard_held),
    .hard_tag        (hard_tag)
);
