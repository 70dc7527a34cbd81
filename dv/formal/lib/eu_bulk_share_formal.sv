// =============================================================================
// eu_bulk_share_formal.sv : eu_bulk_share proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_bulk_share_formal
  import eu_pkg::*;
#(
    parameter int N = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic   [             N-1:0]                 req,
    input logic   [             N-1:0][    SLOT_W-1:0] slot,
    input plane_e [             N-1:0]                 plane,
    input logic   [             N-1:0][BEAT_IDX_W-1:0] beat,
    input logic   [             N-1:0]                 last,
    input logic   [             N-1:0]                 rel,
    input logic                                        store_ready,
    input logic                                        store_answer,
    input logic   [        BEAT_W-1:0]                 store_rdata,
    input logic   [$clog2(BEAT_W)-1:0]                 lane
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1) + 1;
  localparam int OPEN_MAX = SLOT_RD_LAT + 2;
  localparam int OPEN_W = $clog2(OPEN_MAX + 1);
  localparam int HELD_W = 2;

  logic [             N-1:0]             gnt;
  logic [             N-1:0]             rvalid;
  logic [             N-1:0][BEAT_W-1:0] rdata;
  logic [             N-1:0]             head_valid;
  logic [             N-1:0]             take;
  logic                                  fire;
  logic [             N-1:0]             open;
  logic                                  in_transfer;
  logic [         IDX_W-1:0]             transfer_idx;
  logic [             N-1:0]             sel;
  logic [         IDX_W-1:0]             sel_idx;
  logic [             N-1:0][WAIT_W-1:0] passed_over;
  logic [             N-1:0][HELD_W-1:0] held;
  logic [        OPEN_W-1:0]             store_open;
  logic [      OPEN_MAX-1:0][ IDX_W-1:0] return_order;
  logic                                  answered;
  logic [         IDX_W-1:0]             answered_idx;
  logic                                  answered_bit;
  logic [$clog2(BEAT_W)-1:0]             lane_q;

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

  assign head_valid   = u_dut.req;
  assign take         = u_dut.take;
  assign sel          = u_dut.u_core.sel;
  assign sel_idx      = u_dut.u_core.sel_idx;

  // ---------------------------------------------------------------------------
  // Store: any ready, at most OPEN_MAX reads open, answers in request order
  // ---------------------------------------------------------------------------
  assign store.gnt    = store_ready && ((int'(store_open) < OPEN_MAX) || store.rvalid);
  assign store.rvalid = store_answer && (store_open != '0);
  assign store.rdata  = store_rdata;
  assign fire         = store.req && store.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_open   <= '0;
      return_order <= '0;
    end else begin
      store_open <= store_open + OPEN_W'(fire) - OPEN_W'(store.rvalid);
      for (int k = 0; k < OPEN_MAX; k++) begin
        if (store.rvalid) begin
          if (fire && k == int'(store_open) - 1) begin
            return_order[k] <= sel_idx;
          end else if (k < OPEN_MAX - 1) begin
            return_order[k] <= return_order[k+1];
          end
        end else if (fire && k == int'(store_open)) begin
          return_order[k] <= sel_idx;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered     <= 1'b0;
      answered_idx <= '0;
    end else begin
      answered     <= store.rvalid;
      answered_idx <= return_order[0];
    end
    answered_bit <= store_rdata[lane];
    lane_q       <= lane;
  end

  // ---------------------------------------------------------------------------
  // Requests held in each slice, and the transfer in progress
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      in_transfer  <= 1'b0;
      transfer_idx <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        held[i] <= held[i] + HELD_W'(req[i] && gnt[i]) - HELD_W'(take[i]);
      end
      if (fire) begin
        in_transfer  <= !store.last;
        transfer_idx <= sel_idx;
      end
    end
  end

  // Transfers open at the slice heads, and transfers started while one waited
  eu_open_wait #(
      .N     (N),
      .WAIT_W(WAIT_W)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (head_valid),
      .fire  (take),
      .last  (u_dut.u_core.last),
      .start (fire && !in_transfer),
      .sel   (sel),
      .open  (open),
      .passed(passed_over)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The lane of read data checked is free but held, so the proof covers every
  // lane without a copy of the beat
  always_comb begin
    if (started) begin
      assume (lane == lane_q);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_take_onehot : assert ((take & (take - 1'b1)) == '0);
      a_take_held : assert ((take & ~head_valid) == '0);
      a_take_fire : assert ((take != '0) == fire);
      a_take_owner : assert ((take & ~sel) == '0);
      a_req_owner : assert (store.req == head_valid[sel_idx]);
      a_whole_transfer : assert (!in_transfer || (sel_idx == transfer_idx && open[transfer_idx]));
      a_open_owner : assert ((open & ~sel) == '0);
      a_rvalid_steered : assert (rvalid == (answered ? (N'(1) << answered_idx) : '0));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_check
    always_comb begin
      if (started && rst_n) begin
        a_gnt_room : assert (gnt[i] == (held[i] < HELD_W'(2)));
        a_head_held : assert (head_valid[i] == (held[i] != '0));
        a_request_fields :
        assert (!(store.req && sel[i]) ||
                (store.slot == u_dut.head[i].slot && store.plane == u_dut.head[i].plane &&
                 store.beat == u_dut.head[i].beat && store.last == u_dut.head[i].last &&
                 store.rel == u_dut.head[i].rel));
        a_rdata : assert (!rvalid[i] || rdata[i][lane_q] == answered_bit);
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
      c_switch_in_flight :
      cover (fire && !in_transfer && store_open != '0 && return_order[0] != sel_idx);
      c_idle_owner : cover (in_transfer && !head_valid[transfer_idx] && head_valid != '0);
      c_slice_full : cover (req[1] && !gnt[1]);
      c_open_limit : cover (int'(store_open) == OPEN_MAX && store_ready && store.req);
    end
  end

endmodule
