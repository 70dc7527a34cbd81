// =============================================================================
// eu_bulk_share_formal.sv : eu_bulk_share proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_bulk_share_formal
  import eu_pkg::*;
#(
    parameter int N = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic   [N-1:0]                  req,
    input logic   [N-1:0][     SLOT_W-1:0] slot,
    input plane_e [N-1:0]                  plane,
    input logic   [N-1:0][ BEAT_IDX_W-1:0] beat,
    input logic   [N-1:0]                  last,
    input logic   [N-1:0]                  rel,
    input logic                            store_gnt,
    input logic   [BEAT_W-1:0]             store_rdata
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;

  logic [            N-1:0]             gnt;
  logic [            N-1:0]             rvalid;
  logic [            N-1:0][BEAT_W-1:0] rdata;
  logic                                 fire;
  logic [SLOT_RD_LAT-1:0]               read_due;
  logic [SLOT_RD_LAT-1:0][     N-1:0]   read_client;
  logic [            N-1:0]             open;
  logic                                 in_transfer;
  logic [        IDX_W-1:0]             transfer_idx;
  logic [            N-1:0]             sel;
  logic [        IDX_W-1:0]             sel_idx;
  logic [            N-1:0][WAIT_W-1:0] passed_over;

  eu_slot_rd_if client[N] ();
  eu_slot_rd_if store ();

  `EU_FORMAL_RESET

  eu_bulk_share #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .client(client),
      .store (store)
  );

  for (genvar i = 0; i < N; i++) begin : g_client
    assign client[i].req   = req[i];
    assign client[i].slot  = slot[i];
    assign client[i].plane = plane[i];
    assign client[i].beat  = beat[i];
    assign client[i].last  = last[i];
    assign client[i].rel   = rel[i];
    assign gnt[i]          = client[i].gnt;
    assign rvalid[i]       = client[i].rvalid;
    assign rdata[i]        = client[i].rdata;
  end

  assign store.gnt   = store_gnt;
  assign store.rdata = store_rdata;
  assign fire        = store.req && store_gnt;
  assign sel         = u_dut.sel;
  assign sel_idx     = u_dut.sel_idx;

  // ---------------------------------------------------------------------------
  // Reads in flight by client, and the transfer in progress
  // ---------------------------------------------------------------------------
  // The store answers every granted read exactly SLOT_RD_LAT cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_due     <= '0;
      read_client  <= '0;
      in_transfer  <= 1'b0;
      transfer_idx <= '0;
    end else begin
      read_due       <= SLOT_RD_LAT'({read_due, fire});
      read_client[0] <= gnt;
      for (int p = 1; p < SLOT_RD_LAT; p++) begin
        read_client[p] <= read_client[p-1];
      end
      if (fire) begin
        in_transfer  <= !store.last;
        transfer_idx <= sel_idx;
      end
    end
  end

  assign store.rvalid = read_due[SLOT_RD_LAT-1];

  // Transfers open at the clients, and transfers started while one waited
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

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_gnt_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      a_gnt_requested : assert ((gnt & ~req) == '0);
      a_gnt_fire : assert ((gnt != '0) == fire);
      a_gnt_owner : assert ((gnt & ~sel) == '0);
      a_req_owner : assert (store.req == req[sel_idx]);
      a_whole_transfer : assert (!in_transfer || (sel_idx == transfer_idx && open[transfer_idx]));
      a_open_owner : assert ((open & ~sel) == '0);
      a_rvalid_steered : assert (rvalid == (read_due[SLOT_RD_LAT-1] ? read_client[SLOT_RD_LAT-1] : '0));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_check
    always_comb begin
      if (started && rst_n) begin
        a_request_fields :
        assert (!(store.req && sel[i]) ||
                (store.slot == slot[i] && store.plane == plane[i] && store.beat == beat[i] &&
                 store.last == last[i] && store.rel == rel[i]));
        a_rdata : assert (rdata[i] == store_rdata);
        a_fair : assert (int'(passed_over[i]) < N);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_longest_wait : cover (fire && !in_transfer && sel[0] && int'(passed_over[0]) == N - 1);
      c_switch_in_flight : cover (fire && !in_transfer && read_due != '0 &&
                                  read_client[0] != gnt && read_client[0] != '0);
      c_idle_owner : cover (in_transfer && !req[transfer_idx] && req != '0);
    end
  end

endmodule
