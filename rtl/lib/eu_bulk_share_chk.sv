// =============================================================================
// eu_bulk_share_chk.sv : eu_bulk_share grants and read data steering
// =============================================================================

module eu_bulk_share_chk
  import eu_pkg::*;
#(
    parameter int N     = 2,
    parameter int IDX_W = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [     N-1:0]                    req,
    input logic [     N-1:0]                    last,
    input logic [     N-1:0][    SLOT_W-1:0]    slot,
    input logic [     N-1:0][BEAT_IDX_W-1:0]    beat,
    input logic [     N-1:0]                    rel,
    input logic [    SLOT_W-1:0]                store_slot,
    input logic [BEAT_IDX_W-1:0]                store_beat,
    input logic                                 store_rel,
    input logic [     N-1:0]                    sel,
    input logic [ IDX_W-1:0]                    sel_idx,
    input logic                                 fire,
    input logic                                 store_req,
    input logic                                 store_gnt,
    input logic                                 store_last,
    input logic                                 store_rvalid,
    input logic [     N-1:0]                    client_gnt,
    input logic [     N-1:0]                    client_rvalid
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic                         in_transfer;
  logic [IDX_W-1:0]             transfer_idx;
  logic [    N-1:0]             open;
  logic [    N-1:0][WAIT_W-1:0] passed_over;

  // Transfer in progress, from the first grant to the read marked last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transfer  <= 1'b0;
      transfer_idx <= '0;
    end else if (fire) begin
      in_transfer  <= !store_last;
      transfer_idx <= sel_idx;
    end
  end

  // Transfers open at the clients, and transfers started while one waited
  eu_open_wait #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .fire  (client_gnt),
      .last  (last),
      .start (fire && !in_transfer),
      .sel   (sel),
      .open  (open),
      .passed(passed_over)
  );

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_gnt));

  a_gnt_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (client_gnt & ~req) == '0);

  a_gnt_is_store_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) (client_gnt != '0) == fire);

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fire == (store_req && store_gnt));

  a_store_req_owner :
  assert property (@(posedge clk) disable iff (!rst_n) store_req == |(req & sel));

  // No other client reads between the first and last read of a transfer
  a_whole_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) in_transfer |-> sel_idx == transfer_idx);

  a_rvalid_steered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> ##SLOT_RD_LAT client_rvalid == (N'(1) << $past(
      sel_idx, SLOT_RD_LAT
  )));

  a_rvalid_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !fire |-> ##SLOT_RD_LAT client_rvalid == '0);

  a_rvalid_from_store :
  assert property (@(posedge clk) disable iff (!rst_n) (client_rvalid != '0) |-> store_rvalid);

  a_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) store_req |-> !$isunknown(
      store_last
  ) && store_last == last[sel_idx]);

  a_open_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (open & ~sel) == '0);

  a_fields_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_req |-> {store_slot, store_beat, store_rel} ==
      {slot[sel_idx], beat[sel_idx], rel[sel_idx]});

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(passed_over[i]) < N);
  end

endmodule

bind eu_bulk_share eu_bulk_share_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_eu_bulk_share_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .last         (last),
    .slot         (slot),
    .beat         (beat),
    .rel          (rel),
    .store_slot   (store.slot),
    .store_beat   (store.beat),
    .store_rel    (store.rel),
    .sel          (sel),
    .sel_idx      (sel_idx),
    .fire         (fire),
    .store_req    (store.req),
    .store_gnt    (store.gnt),
    .store_last   (store.last),
    .store_rvalid (store.rvalid),
    .client_gnt   (client_gnt),
    .client_rvalid(client_rvalid)
);
