// =============================================================================
// eu_bulk_core_chk.sv : eu_bulk_core grants and read data steering
// =============================================================================

module eu_bulk_core_chk
  import eu_pkg::*;
#(
    parameter int N        = 2,
    parameter int IDX_W    = 1,
    parameter int OPEN_MAX = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [         N-1:0]                 req,
    input logic [         N-1:0]                 gnt,
    input logic [         N-1:0]                 rvalid,
    input logic [         N-1:0]                 last,
    input logic [         N-1:0][    SLOT_W-1:0] slot,
    input logic [         N-1:0][BEAT_IDX_W-1:0] beat,
    input logic [         N-1:0]                 rel,
    input logic [    SLOT_W-1:0]                 store_slot,
    input logic [BEAT_IDX_W-1:0]                 store_beat,
    input logic                                  store_rel,
    input logic [         N-1:0]                 sel,
    input logic [     IDX_W-1:0]                 sel_idx,
    input logic                                  fire,
    input logic                                  store_req,
    input logic                                  store_gnt,
    input logic                                  store_last,
    input logic                                  store_rvalid,
    input logic                                  return_valid,
    input logic                                  return_ready,
    input logic [     IDX_W-1:0]                 return_idx
);

  localparam int WAIT_W = $clog2(N + 1) + 1;
  localparam int OPEN_W = $clog2(OPEN_MAX + 2) + 1;

  logic                         in_transfer;
  logic [IDX_W-1:0]             transfer_idx;
  logic [    N-1:0]             open;
  logic [    N-1:0][WAIT_W-1:0] passed_over;
  logic [    N-1:0][OPEN_W-1:0] reads_open;

  // ---------------------------------------------------------------------------
  // Transfer in progress, from the first read to the read marked last
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transfer  <= 1'b0;
      transfer_idx <= '0;
    end else if (fire) begin
      in_transfer  <= !store_last;
      transfer_idx <= sel_idx;
    end
  end

  // Transfers open at the requesters, and transfers started while one waited
  eu_open_wait #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .fire  (gnt),
      .last  (last),
      .start (fire && !in_transfer),
      .sel   (sel),
      .open  (open),
      .passed(passed_over)
  );

  // Reads granted to a requester and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        reads_open[i] <= reads_open[i] + OPEN_W'(gnt[i]) - OPEN_W'(rvalid[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store side
  // ---------------------------------------------------------------------------
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_gnt_is_fire :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt != '0) == fire);

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fire == (store_req && store_gnt));

  a_store_req_owner :
  assert property (@(posedge clk) disable iff (!rst_n) store_req == |(req & sel));

  // No other requester reads between the first and last read of a transfer
  a_whole_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) in_transfer |-> sel_idx == transfer_idx);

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

  // ---------------------------------------------------------------------------
  // Read data, one registered stage behind the store, in request order
  // ---------------------------------------------------------------------------
  a_return_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> return_ready);

  a_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) store_rvalid |-> return_valid);

  a_rvalid_steered :
  assert property (@(posedge clk) disable iff (!rst_n) store_rvalid |=> rvalid == (N'(1) << $past(
      return_idx
  )));

  a_rvalid_only_returned :
  assert property (@(posedge clk) disable iff (!rst_n) !store_rvalid |=> rvalid == '0);

  for (genvar i = 0; i < N; i++) begin : g_order
    a_rvalid_granted :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[i] |-> reads_open[i] != '0);
  end

  c_switch_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      fire && !in_transfer && return_valid && return_idx != sel_idx);

endmodule

bind eu_bulk_core eu_bulk_core_chk #(
    .N       (N),
    .IDX_W   (IDX_W),
    .OPEN_MAX(OPEN_MAX)
) u_eu_bulk_core_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .gnt         (gnt),
    .rvalid      (rvalid),
    .last        (last),
    .slot        (slot),
    .beat        (beat),
    .rel         (rel),
    .store_slot  (store.slot),
    .store_beat  (store.beat),
    .store_rel   (store.rel),
    .sel         (sel),
    .sel_idx     (sel_idx),
    .fire        (fire),
    .store_req   (store.req),
    .store_gnt   (store.gnt),
    .store_last  (store.last),
    .store_rvalid(store.rvalid),
    .return_valid(return_valid),
    .return_ready(return_ready),
    .return_idx  (return_idx)
);
