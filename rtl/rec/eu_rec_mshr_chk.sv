// =============================================================================
// eu_rec_mshr_chk.sv : MSHR and AXI4 rules of the record cache
// =============================================================================

module eu_rec_mshr_chk
  import eu_pkg::*;
#(
    parameter int MSHRS = 16,
    parameter int ROW_W = DIE_W + BLOCK_W,
    parameter int IDX_W = $clog2(MSHRS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [          MSHRS-1:0]            busy,
    input logic [          MSHRS-1:0]            writing,
    input logic [          MSHRS-1:0][ROW_W-1:0] rows,
    input logic [          MSHRS-1:0][      2:0] states,
    input logic [$clog2(MSHRS+1)-1:0]            free_count,
    input logic                                  ar_load,
    input logic [          IDX_W-1:0]            ar_idx,
    input logic                                  alloc,
    input logic                                  alloc_both,
    input logic                                  merge,
    input logic [          IDX_W-1:0]            merge_idx,
    input logic                                  merge_write,
    input logic                                  fill_valid,
    input logic [          IDX_W-1:0]            fill_idx,
    input logic                                  fill_take,
    input logic                                  fill_done,
    input logic [          IDX_W-1:0]            fill_done_idx,
    input logic [       AXI_ID_W-1:0]            m_axi_awid,
    input logic [     AXI_ADDR_W-1:0]            m_axi_awaddr,
    input logic                                  m_axi_awvalid,
    input logic                                  m_axi_awready,
    input logic [     AXI_DATA_W-1:0]            m_axi_wdata,
    input logic [   AXI_DATA_W/8-1:0]            m_axi_wstrb,
    input logic                                  m_axi_wvalid,
    input logic                                  m_axi_wready,
    input logic [       AXI_ID_W-1:0]            m_axi_bid,
    input logic [                1:0]            m_axi_bresp,
    input logic                                  m_axi_bvalid,
    input logic [       AXI_ID_W-1:0]            m_axi_arid,
    input logic [     AXI_ADDR_W-1:0]            m_axi_araddr,
    input logic                                  m_axi_arvalid,
    input logic                                  m_axi_arready,
    input logic [       AXI_ID_W-1:0]            m_axi_rid,
    input logic [                1:0]            m_axi_rresp,
    input logic                                  m_axi_rvalid
);

  localparam logic [2:0] READ_WAIT = 3'd2;
  localparam logic [2:0] WB_WAIT = 3'd6;

  // ---------------------------------------------------------------------------
  // AXI4 handshakes
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arid
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));

  a_wstrb_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> $countones(
      m_axi_wstrb
  ) == 4);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid |-> states[m_axi_rid] == READ_WAIT && !(m_axi_arvalid && m_axi_arid == m_axi_rid));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> states[m_axi_bid] == WB_WAIT && !(m_axi_awvalid && m_axi_awid == m_axi_bid));

  // ---------------------------------------------------------------------------
  // Conservation and ownership
  // ---------------------------------------------------------------------------
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) + $countones(
      busy
  ) == MSHRS);

  a_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_count != '0);

  for (genvar i = 0; i < MSHRS; i++) begin : g_pair
    for (genvar j = i + 1; j < MSHRS; j++) begin : g_other
      a_one_mshr_a_block :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(busy[i] && busy[j] && rows[i] == rows[j]));
    end

    a_no_read_during_write_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_load |-> !(writing[i] && rows[i] == rows[ar_idx]));
  end

  // ---------------------------------------------------------------------------
  // One burst in flight a waiting entry, and a joined write-back read again
  // ---------------------------------------------------------------------------
  localparam logic [2:0] READ_REQ = 3'd1;
  localparam logic [2:0] FILL_REQ = 3'd3;
  localparam logic [2:0] FILL_BUSY = 3'd4;

  logic [MSHRS-1:0] read_out;
  logic [MSHRS-1:0] write_out;
  logic [MSHRS-1:0] rereads;

  eu_rec_mshr_out #(
      .MSHRS(MSHRS)
  ) u_read_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_done (m_axi_arvalid && m_axi_arready),
      .req_id   (m_axi_arid),
      .resp     (m_axi_rvalid),
      .resp_id  (m_axi_rid),
      .in_flight(read_out)
  );

  eu_rec_mshr_out #(
      .MSHRS(MSHRS)
  ) u_write_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_done (m_axi_awvalid && m_axi_awready),
      .req_id   (m_axi_awid),
      .resp     (m_axi_bvalid),
      .resp_id  (m_axi_bid),
      .in_flight(write_out)
  );

  eu_rec_mshr_join #(
      .MSHRS(MSHRS)
  ) u_join (
      .clk      (clk),
      .rst_n    (rst_n),
      .state    (states),
      .merge    (merge),
      .merge_idx(merge_idx),
      .b_valid  (m_axi_bvalid),
      .b_id     (m_axi_bid),
      .rereads  (rereads)
  );

  // Rules of the pipeline, taken as assumptions by the proof
  a_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_both);

  a_merge_busy :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> busy[merge_idx]);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> fill_valid);

  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> states[fill_done_idx] == FILL_BUSY);

  a_ar_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arready |-> int'(m_axi_arid) < MSHRS && !read_out[m_axi_arid]);

  a_aw_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awready |-> int'(m_axi_awid) < MSHRS && !write_out[m_axi_awid]);

  a_fill_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid == (states[fill_idx] == FILL_REQ));

  for (genvar i = 0; i < MSHRS; i++) begin : g_entry
    a_read_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      (states[i] == READ_WAIT) == (read_out[i] || (m_axi_arvalid && int'(m_axi_arid) == i)));

    a_write_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      (states[i] == WB_WAIT) == (write_out[i] || (m_axi_awvalid && int'(m_axi_awid) == i)));

    a_reread :
    assert property (@(posedge clk) disable iff (!rst_n) rereads[i] |=> states[i] == READ_REQ);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  c_rec_wb_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge && !merge_write && states[merge_idx] == WB_WAIT);

  c_rec_wb_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && (m_axi_bresp == AXI_SLVERR || m_axi_bresp == AXI_DECERR));

  c_rec_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && (m_axi_rresp == AXI_SLVERR || m_axi_rresp == AXI_DECERR));

endmodule

bind eu_rec_mshr eu_rec_mshr_chk #(
    .MSHRS(MSHRS),
    .ROW_W(ROW_W)
) u_eu_rec_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy         (busy),
    .writing      (writing),
    .rows         (row),
    .states       (state),
    .free_count   (free_count),
    .ar_load      (ar_load),
    .ar_idx       (ar_idx),
    .alloc        (alloc_read || alloc_wb),
    .alloc_both   (alloc_read && alloc_wb),
    .merge        (merge),
    .merge_idx    (merge_idx),
    .merge_write  (merge_write),
    .fill_valid   (fill_valid),
    .fill_idx     (fill_idx),
    .fill_take    (fill_take),
    .fill_done    (fill_done),
    .fill_done_idx(fill_done_idx),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rvalid (m_axi_rvalid)
);
