// =============================================================================
// eu_bf_array_chk.sv : shared bulk port and result link rules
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
    input logic                 bulk_req,
    input logic                 bulk_gnt,
    input logic                 bulk_last,
    input logic                 bulk_rvalid,
    input logic [   NUM_BF-1:0] rd_req,
    input logic [   NUM_BF-1:0] rd_gnt,
    input logic [   NUM_BF-1:0] rd_rvalid,
    input logic                 rdata_valid,
    input logic                 return_valid,
    input logic                 return_ready,
    input logic                 res_valid,
    input logic                 res_ready,
    input logic                 res_last,
    input logic [PAYLOAD_W-1:0] res_payload,
    input logic [   NUM_BF-1:0] res_valid_each,
    input logic [   NUM_BF-1:0] res_ready_each
);

  localparam int OPEN_W = 5;

  logic [NUM_BF-1:0] bulk_owner;
  logic              bulk_locked;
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
  // Bulk port: one owner from its first grant to the grant of its last read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bulk_locked <= 1'b0;
      bulk_owner  <= '0;
    end else if (bulk_req && bulk_gnt) begin
      bulk_locked <= !bulk_last;
      bulk_owner  <= rd_gnt;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_gnt));

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_gnt & ~rd_req) == '0);

  a_gnt_port :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_gnt != '0) == (bulk_req && bulk_gnt));

  a_gnt_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_locked && bulk_gnt && bulk_req |-> rd_gnt == bulk_owner);

  a_req_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bulk_locked |-> bulk_req == ((rd_req & bulk_owner) != '0));

  // Read data comes back in grant order, one beat for each grant
  a_return_room :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_req && bulk_gnt |-> return_ready);

  a_return_match :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_rvalid |-> return_valid);

  for (genvar i = 0; i < NUM_BF; i++) begin : g_order
    logic [OPEN_W-1:0] open_reads;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_reads <= '0;
      end else begin
        open_reads <= open_reads + OPEN_W'(rd_gnt[i]) - OPEN_W'(rd_rvalid[i]);
      end
    end

    a_rvalid_granted :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid[i] |-> open_reads != '0);
  end

  a_rvalid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rd_rvalid
  ) && ((rd_rvalid != '0) == rdata_valid));

  a_rvalid_port :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rdata_valid == $past(bulk_rvalid));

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
    .bulk_req      (bulk_rd.req),
    .bulk_gnt      (bulk_rd.gnt),
    .bulk_last     (bulk_rd.last),
    .bulk_rvalid   (bulk_rd.rvalid),
    .rd_req        (rd_req),
    .rd_gnt        (rd_gnt),
    .rd_rvalid     (rd_rvalid),
    .rdata_valid   (rdata_valid),
    .return_valid  (return_valid),
    .return_ready  (return_ready),
    .res_valid     (res.valid),
    .res_ready     (res.ready),
    .res_last      (res.last),
    .res_payload   ({res.hdr, res.job, res.ok, res.iterations, res.corrected, res.data, res.last}),
    .res_valid_each(res_valid),
    .res_ready_each(res_ready)
);
