// =============================================================================
// eu_bf_array_chk.sv : dispatch and result link rules
// =============================================================================

module eu_bf_array_chk #(
    parameter int NUM_BF    = 4,
    parameter int PAYLOAD_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dispatch_valid,
    input logic                 dispatch_ready,
    input logic [   NUM_BF-1:0] job_ready,
    input logic [   NUM_BF-1:0] job_valid,
    input logic                 res_valid,
    input logic                 res_ready,
    input logic                 res_last,
    input logic [PAYLOAD_W-1:0] res_payload,
    input logic [   NUM_BF-1:0] res_valid_each,
    input logic [   NUM_BF-1:0] res_ready_each
);

  logic [NUM_BF-1:0] res_owner;
  logic              res_locked;

  // ---------------------------------------------------------------------------
  // Dispatch goes to the lowest instance that can load
  // ---------------------------------------------------------------------------
  a_dispatch_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid == (dispatch_valid ? (job_ready & (~job_ready + 1'b1)) : '0));

  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_ready == (job_ready != '0));

  // ---------------------------------------------------------------------------
  // Result link: held while stalled, no interleaving between instances
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_locked <= 1'b0;
      res_owner  <= '0;
    end else if (res_valid && res_ready) begin
      if (!res_locked) begin
        res_owner <= res_ready_each;
      end
      res_locked <= !res_last;
    end
  end

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_payload
  ));

  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_ready_each));

  a_ready_from_link :
  assert property (@(posedge clk) disable iff (!rst_n) (res_ready_each != '0) |-> res_ready);

  a_transfer_reaches_instance :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_ready |-> (res_ready_each & res_valid_each) != '0);

  a_res_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_locked && res_valid && res_ready |-> res_ready_each == res_owner);

endmodule

bind eu_bf_array eu_bf_array_chk #(
    .NUM_BF   (NUM_BF),
    .PAYLOAD_W(eu_pkg::BEAT_W + eu_pkg::JOB_W + eu_pkg::ITER_W + eu_pkg::CORR_W + 3)
) u_eu_bf_array_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .job_ready     (job_ready),
    .job_valid     (job_valid),
    .res_valid     (res.valid),
    .res_ready     (res.ready),
    .res_last      (res.last),
    .res_payload   ({res.hdr, res.job, res.ok, res.iterations, res.corrected, res.data, res.last}),
    .res_valid_each(res_valid),
    .res_ready_each(res_ready)
);
