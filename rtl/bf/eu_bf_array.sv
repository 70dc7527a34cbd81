// =============================================================================
// eu_bf_array.sv : bit-flipping decoders with shared bulk and result links
// =============================================================================

module eu_bf_array
  import eu_pkg::*;
#(
    parameter int NUM_BF = 4
) (
    input logic                clk,
    input logic                rst_n,
    input eu_bf_cfg_t          cfg,
          eu_dispatch_if.dst   dispatch,
          eu_slot_rd_if.reader bulk_rd,
          eu_dec_res_if.src    res
);

  localparam int IDX_W = ($clog2(NUM_BF) > 0) ? $clog2(NUM_BF) : 1;
  // Reads open between a grant here and its data: two in the slice of the
  // bulk sharer, SLOT_RD_LAT + 2 at the store and one in the return register
  localparam int OPEN_MAX = SLOT_RD_LAT + 5;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic         [NUM_BF-1:0]                 job_ready;
  logic         [NUM_BF-1:0]                 job_pick;
  logic         [NUM_BF-1:0]                 job_valid;

  logic         [NUM_BF-1:0]                 rd_req;
  logic         [NUM_BF-1:0][    SLOT_W-1:0] rd_slot;
  plane_e       [NUM_BF-1:0]                 rd_plane;
  logic         [NUM_BF-1:0][BEAT_IDX_W-1:0] rd_beat;
  logic         [NUM_BF-1:0]                 rd_last;
  logic         [NUM_BF-1:0]                 rd_rel;
  eu_slot_req_t [NUM_BF-1:0]                 rd_request;
  logic         [NUM_BF-1:0]                 rd_gnt;
  logic         [NUM_BF-1:0]                 rd_rvalid;
  logic         [BEAT_W-1:0]                 rdata_q;

  logic         [NUM_BF-1:0]                 res_valid;
  logic         [NUM_BF-1:0]                 res_ready;
  logic         [NUM_BF-1:0]                 res_hdr;
  logic         [NUM_BF-1:0][     JOB_W-1:0] res_job;
  logic         [NUM_BF-1:0]                 res_ok;
  logic         [NUM_BF-1:0][    ITER_W-1:0] res_iterations;
  logic         [NUM_BF-1:0][    CORR_W-1:0] res_corrected;
  logic         [NUM_BF-1:0][    BEAT_W-1:0] res_data;
  logic         [NUM_BF-1:0]                 res_last;
  logic         [NUM_BF-1:0]                 res_sel;
  logic         [ IDX_W-1:0]                 res_idx;
  logic                                      res_any;

  // ---------------------------------------------------------------------------
  // Dispatch to the lowest instance that can take a load
  // ---------------------------------------------------------------------------
  assign job_pick       = job_ready & (~job_ready + 1'b1);
  assign job_valid      = dispatch.valid ? job_pick : '0;
  assign dispatch.ready = (job_ready != '0);

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_BF; i++) begin : g_bf
    eu_bf u_bf (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg),
        .job_valid     (job_valid[i]),
        .job_ready     (job_ready[i]),
        .job_id        (dispatch.job),
        .job_slot      (dispatch.slot),
        .job_keep      (dispatch.keep),
        .rd_req        (rd_req[i]),
        .rd_slot       (rd_slot[i]),
        .rd_plane      (rd_plane[i]),
        .rd_beat       (rd_beat[i]),
        .rd_last       (rd_last[i]),
        .rd_rel        (rd_rel[i]),
        .rd_gnt        (rd_gnt[i]),
        .rd_rvalid     (rd_rvalid[i]),
        .rd_rdata      (rdata_q),
        .res_valid     (res_valid[i]),
        .res_ready     (res_ready[i]),
        .res_hdr       (res_hdr[i]),
        .res_job       (res_job[i]),
        .res_ok        (res_ok[i]),
        .res_iterations(res_iterations[i]),
        .res_corrected (res_corrected[i]),
        .res_data      (res_data[i]),
        .res_last      (res_last[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Bulk port, owned for a whole plane
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_BF; i++) begin : g_request
    assign rd_request[i] = '{
            slot: rd_slot[i],
            plane: rd_plane[i],
            beat: rd_beat[i],
            last: rd_last[i],
            rel: rd_rel[i]
        };
  end

  // Read data returns in grant order, registered once in the core
  eu_bulk_core #(
      .N       (NUM_BF),
      .OPEN_MAX(OPEN_MAX)
  ) u_bulk (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_req),
      .request(rd_request),
      .gnt    (rd_gnt),
      .rvalid (rd_rvalid),
      .rdata  (rdata_q),
      .store  (bulk_rd)
  );

  // ---------------------------------------------------------------------------
  // Result link, owned for a whole result
  // ---------------------------------------------------------------------------
  eu_owner_lock #(
      .N(NUM_BF)
  ) u_res_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (res_valid),
      .release_now(res.valid && res.ready && res.last),
      .sel        (res_sel),
      .sel_idx    (res_idx),
      .any        (res_any)
  );

  assign res.valid      = res_any;
  assign res.hdr        = res_hdr[res_idx];
  assign res.job        = res_job[res_idx];
  assign res.ok         = res_ok[res_idx];
  assign res.path       = PATH_BF;
  assign res.iterations = res_iterations[res_idx];
  assign res.corrected  = res_corrected[res_idx];
  assign res.data       = res_data[res_idx];
  assign res.last       = res_last[res_idx];
  assign res_ready      = res.ready ? res_sel : '0;

endmodule
