// =============================================================================
// eu_enc_chk.sv : eu_enc stream rules and codeword accounting
// =============================================================================

module eu_enc_chk
  import eu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              enc_in_tvalid,
    input logic              enc_in_tready,
    input logic [BEAT_W-1:0] enc_in_tdata,
    input logic [WTAG_W-1:0] enc_in_tid,
    input logic              enc_in_tlast,
    input logic              enc_out_tvalid,
    input logic              enc_out_tready,
    input logic [BEAT_W-1:0] enc_out_tdata,
    input logic [WTAG_W-1:0] enc_out_tid,
    input logic              enc_out_tuser,
    input logic              enc_out_tlast,
    input logic              lambda_done,
    input logic              parity_ready,
    input logic              ready_now
);

  localparam int HALF = BEAT_W / 2;

  logic        in_fire;
  logic        out_fire;
  logic        in_first;
  logic [31:0] in_started;
  logic [31:0] out_done;
  logic [ 6:0] out_beat;

  assign in_fire  = enc_in_tvalid && enc_in_tready;
  assign out_fire = enc_out_tvalid && enc_out_tready;

  // Codewords started at the input and finished at the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_first   <= 1'b1;
      in_started <= '0;
      out_done   <= '0;
      out_beat   <= '0;
    end else begin
      if (in_fire) begin
        in_first <= enc_in_tlast;
        if (in_first) begin
          in_started <= in_started + 1'b1;
        end
      end
      if (out_fire) begin
        out_beat <= enc_out_tlast ? '0 : out_beat + 1'b1;
        if (enc_out_tlast) begin
          out_done <= out_done + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI-Stream rules
  // ---------------------------------------------------------------------------
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_in_tvalid && !enc_in_tready |=> enc_in_tvalid && $stable(
      {enc_in_tdata, enc_in_tid, enc_in_tlast}
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_out_tvalid && !enc_out_tready |=> enc_out_tvalid && $stable(
      {enc_out_tdata, enc_out_tid, enc_out_tuser, enc_out_tlast}
  ));

  // ---------------------------------------------------------------------------
  // Codeword shape
  // ---------------------------------------------------------------------------
  a_last_on_beat_72 :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_out_tvalid |-> enc_out_tlast == (int'(out_beat) == LAST_BEAT));

  a_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_out_tvalid && enc_out_tuser |-> enc_out_tlast);

  a_last_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_out_tvalid && enc_out_tlast |-> enc_out_tdata[BEAT_W-1:HALF] == '0);

  a_no_extra_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && enc_out_tlast |-> out_done < in_started);

  // The registered ready equals the ready formed from the present state
  a_ready_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) enc_in_tready == ready_now);

  // One parity set in flight
  a_parity_free :
  assert property (@(posedge clk) disable iff (!rst_n) lambda_done |-> !parity_ready);

endmodule

bind eu_enc eu_enc_chk u_eu_enc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enc_in_tvalid (enc_in_tvalid),
    .enc_in_tready (enc_in_tready),
    .enc_in_tdata  (enc_in_tdata),
    .enc_in_tid    (enc_in_tid),
    .enc_in_tlast  (enc_in_tlast),
    .enc_out_tvalid(enc_out_tvalid),
    .enc_out_tready(enc_out_tready),
    .enc_out_tdata (enc_out_tdata),
    .enc_out_tid   (enc_out_tid),
    .enc_out_tuser (enc_out_tuser),
    .enc_out_tlast (enc_out_tlast),
    .lambda_done   (lambda_done),
    .parity_ready  (parity_ready),
    .ready_now     (dropping || (!padding && stage_in_ready))
);
