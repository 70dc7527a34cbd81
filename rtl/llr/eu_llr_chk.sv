// =============================================================================
// eu_llr_chk.sv : eu_llr stream, read and buffer invariants
// =============================================================================

module eu_llr_chk
  import eu_pkg::*;
#(
    parameter int NUM_MS     = 2,
    parameter int MS_IDX_W   = 1,
    parameter int BEATS_HELD = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic                             active,
    input logic                             reading,
    input logic [    NUM_MS-1:0]            idle,
    input logic [    NUM_MS-1:0]            target_pick,
    input logic [  MS_IDX_W-1:0]            target,
    input logic [ LLR_CODES-1:0][LLR_W-1:0] table_q,
    input logic                             dispatch_push,
    input logic                             dispatch_in_ready,
    input logic                             code_valid,
    input logic                             code_in_ready,
    input logic                             out_valid,
    input logic                             out_ready,
    input logic [BEAT_IDX_W-1:0]            out_beat,
    input logic                             out_last,
    input logic [    BEAT_W-1:0][LLR_W-1:0] out_llr,
    input logic                             bulk_req,
    input logic                             bulk_gnt,
    input logic                             bulk_last,
    input logic                             bulk_rel,
    input logic                             bulk_rvalid
);

  localparam int OUT_W = $clog2(4 * BEATS_HELD + 1);
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};

  logic                  out_fire;
  logic [     OUT_W-1:0] reads_out;
  logic [BEAT_IDX_W-1:0] expect_beat;

  logic                  table_has_min;
  logic                  beat_is_last;

  assign out_fire     = out_valid && out_ready;
  assign beat_is_last = (int'(out_beat) == LAST_BEAT);

  always_comb begin
    table_has_min = 1'b0;
    for (int code = 0; code < LLR_CODES; code++) begin
      table_has_min |= (table_q[code] == LLR_MIN);
    end
  end

  // Reads granted and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + OUT_W'(bulk_req && bulk_gnt) - OUT_W'(bulk_rvalid);
    end
  end

  // Beat expected next on the decoder link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_beat <= '0;
    end else if (out_fire) begin
      expect_beat <= out_last ? '0 : expect_beat + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Start and stream
  // ---------------------------------------------------------------------------
  a_start_idle_target :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (target_pick & idle) != '0);

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $onehot(target_pick));

  a_start_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active && !reading && !out_valid);

  a_target_held :
  assert property (@(posedge clk) disable iff (!rst_n) active && !start |=> $stable(target));

  a_table_no_min :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !table_has_min);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_beat == expect_beat);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_last == beat_is_last);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid &&
      $stable(
      out_beat
  ) && $stable(
      out_llr
  ));

  a_out_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> active);

  // ---------------------------------------------------------------------------
  // Reads and buffer
  // ---------------------------------------------------------------------------
  a_code_space :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> code_in_ready);

  a_rvalid_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_rvalid |-> reads_out != '0);

  a_req_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req |-> reading);

  a_rel_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req |-> bulk_rel == bulk_last);

  // Dispatches are taken only with room, so the FIFO never refuses one
  a_dispatch_room :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_push |-> dispatch_in_ready);

endmodule

bind eu_llr eu_llr_chk #(
    .NUM_MS    (NUM_MS),
    .MS_IDX_W  (MS_IDX_W),
    .BEATS_HELD(BEATS_HELD)
) u_eu_llr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .active           (active),
    .reading          (reading),
    .idle             (idle),
    .target_pick      (target_pick),
    .target           (target),
    .table_q          (table_q),
    .dispatch_push    (dispatch_push),
    .dispatch_in_ready(dispatch_in_ready),
    .code_valid       (code_valid),
    .code_in_ready    (code_in_ready),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_beat         (out_beat),
    .out_last         (out_last),
    .out_llr          (out_llr),
    .bulk_req         (bulk_rd.req),
    .bulk_gnt         (bulk_rd.gnt),
    .bulk_last        (bulk_rd.last),
    .bulk_rel         (bulk_rd.rel),
    .bulk_rvalid      (bulk_rd.rvalid)
);
