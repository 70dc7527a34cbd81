// =============================================================================
// eu_rec_mshr_formal.sv : eu_rec_mshr proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_rec_mshr_formal
  import eu_pkg::*;
#(
    parameter int MSHRS = 4,
    parameter int ROW_W = 2,
    parameter int SET_W = 1,
    parameter int IDX_W = $clog2(MSHRS),
    parameter int REC_W = $bits(eu_record_t)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [AXI_ADDR_W-1:0] table_base,
    input logic [     ROW_W-1:0] cam_row,
    input logic                  alloc_read,
    input logic                  alloc_wb,
    input logic [     ROW_W-1:0] alloc_row,
    input logic [     SET_W-1:0] alloc_set,
    input logic [     REC_W-1:0] alloc_record,
    input logic                  merge,
    input logic [     IDX_W-1:0] merge_idx,
    input logic                  merge_write,
    input logic [     REC_W-1:0] op_mask,
    input logic [     REC_W-1:0] op_value,
    input logic                  fill_done,
    input logic [     IDX_W-1:0] fill_done_idx,
    input logic                  fill_evict,
    input logic [     ROW_W-1:0] evict_row,
    input logic [     REC_W-1:0] evict_record,
    input logic                  fill_take,
    input logic                  flush_start,
    input logic                  flush_walking,
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid
);

  logic [          MSHRS-1:0]            cam_match;
  logic [          MSHRS-1:0]            busy;
  logic [          IDX_W-1:0]            free_idx;
  logic [$clog2(MSHRS+1)-1:0]            free_count;
  logic [          MSHRS-1:0][REC_W-1:0] upd_mask;
  logic [          MSHRS-1:0][REC_W-1:0] upd_value;
  logic [          MSHRS-1:0][REC_W-1:0] fill_data;
  logic [          MSHRS-1:0]            fill_err;
  logic                                  fill_valid;
  logic [          IDX_W-1:0]            fill_idx;
  logic [          ROW_W-1:0]            fill_row;
  logic [          SET_W-1:0]            fill_set;
  logic                                  flush_pending;
  logic [       AXI_ID_W-1:0]            m_axi_awid;
  logic [     AXI_ADDR_W-1:0]            m_axi_awaddr;
  logic [                7:0]            m_axi_awlen;
  logic [                2:0]            m_axi_awsize;
  logic [                1:0]            m_axi_awburst;
  logic                                  m_axi_awvalid;
  logic [     AXI_DATA_W-1:0]            m_axi_wdata;
  logic [   AXI_DATA_W/8-1:0]            m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_bready;
  logic [       AXI_ID_W-1:0]            m_axi_arid;
  logic [     AXI_ADDR_W-1:0]            m_axi_araddr;
  logic [                7:0]            m_axi_arlen;
  logic [                2:0]            m_axi_arsize;
  logic [                1:0]            m_axi_arburst;
  logic                                  m_axi_arvalid;
  logic                                  m_axi_rready;
  logic                                  evt_writeback;
  logic                                  evt_error;
  logic                                  error_write;
  logic [          ROW_W-1:0]            error_row;
  logic [          MSHRS-1:0][      2:0] state;
  logic [          MSHRS-1:0]            read_out;
  logic [          MSHRS-1:0]            write_out;
  logic                                  ar_done;
  logic                                  aw_done;
  logic                                  ar_stalled;
  logic                                  aw_stalled;
  logic [       AXI_ID_W-1:0]            stalled_arid;
  logic [       AXI_ID_W-1:0]            stalled_awid;
  logic [          MSHRS-1:0]            rereads;
  logic [          MSHRS-1:0]            rereads_due;

  `EU_FORMAL_RESET

  eu_rec_mshr #(
      .MSHRS(MSHRS),
      .ROW_W(ROW_W),
      .SET_W(SET_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_base   (table_base),
      .cam_row      (cam_row),
      .cam_match    (cam_match),
      .busy         (busy),
      .free_idx     (free_idx),
      .free_count   (free_count),
      .upd_mask     (upd_mask),
      .upd_value    (upd_value),
      .fill_data    (fill_data),
      .fill_err     (fill_err),
      .alloc_read   (alloc_read),
      .alloc_wb     (alloc_wb),
      .alloc_row    (alloc_row),
      .alloc_set    (alloc_set),
      .alloc_record (alloc_record),
      .merge        (merge),
      .merge_idx    (merge_idx),
      .merge_write  (merge_write),
      .op_mask      (op_mask),
      .op_value     (op_value),
      .fill_done    (fill_done),
      .fill_done_idx(fill_done_idx),
      .fill_evict   (fill_evict),
      .evict_row    (evict_row),
      .evict_record (evict_record),
      .fill_valid   (fill_valid),
      .fill_idx     (fill_idx),
      .fill_row     (fill_row),
      .fill_set     (fill_set),
      .fill_take    (fill_take),
      .flush_start  (flush_start),
      .flush_walking(flush_walking),
      .flush_pending(flush_pending),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .evt_writeback(evt_writeback),
      .evt_error    (evt_error),
      .error_write  (error_write),
      .error_row    (error_row)
  );

  assign state   = u_dut.state;
  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign aw_done = m_axi_awvalid && m_axi_awready;

  // ---------------------------------------------------------------------------
  // Bursts in flight on the AXI4 port, by ID
  // ---------------------------------------------------------------------------
  eu_rec_mshr_out #(
      .MSHRS(MSHRS)
  ) u_read_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_done (ar_done),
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
      .req_done (aw_done),
      .req_id   (m_axi_awid),
      .resp     (m_axi_bvalid),
      .resp_id  (m_axi_bid),
      .in_flight(write_out)
  );

  // Write-backs joined by a merge, which must be read again after their B
  eu_rec_mshr_join #(
      .MSHRS(MSHRS)
  ) u_join (
      .clk      (clk),
      .rst_n    (rst_n),
      .state    (state),
      .merge    (merge),
      .merge_idx(merge_idx),
      .b_valid  (m_axi_bvalid),
      .b_id     (m_axi_bid),
      .rereads  (rereads)
  );

  always_ff @(posedge clk) begin
    rereads_due <= rst_n ? rereads : '0;
  end

  `EU_FORMAL_STALL(ar_stalled, stalled_arid, m_axi_arvalid, m_axi_arready, m_axi_arid)
  `EU_FORMAL_STALL(aw_stalled, stalled_awid, m_axi_awvalid, m_axi_awready, m_axi_awid)

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The pipeline allocates only with a free entry, merges only into a busy
  // one, takes only an offered fill and ends only a fill it took. The memory
  // answers only a burst in flight, one response of each kind a cycle.
  always_comb begin
    if (!rst_n) begin
      assume (!alloc_read && !alloc_wb && !merge && !fill_done && !fill_take);
      assume (!m_axi_rvalid && !m_axi_bvalid);
    end
    assume (!(alloc_read && alloc_wb));
    if (alloc_read || alloc_wb) begin
      assume (free_count != '0);
    end
    if (merge) begin
      assume (busy[merge_idx]);
    end
    if (fill_take) begin
      assume (fill_valid);
    end
    if (fill_done) begin
      assume (state[fill_done_idx] == 3'd4);
      assume (!(fill_take && fill_idx == fill_done_idx));
    end
    if (m_axi_rvalid) begin
      assume (int'(m_axi_rid) < MSHRS && read_out[m_axi_rid]);
    end
    if (m_axi_bvalid) begin
      assume (int'(m_axi_bid) < MSHRS && write_out[m_axi_bid]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_ar_once : assert (!ar_done || (int'(m_axi_arid) < MSHRS && !read_out[m_axi_arid]));
      a_aw_once : assert (!aw_done || (int'(m_axi_awid) < MSHRS && !write_out[m_axi_awid]));
      a_ar_stable : assert (!ar_stalled || (m_axi_arvalid && m_axi_arid == stalled_arid));
      a_aw_stable : assert (!aw_stalled || (m_axi_awvalid && m_axi_awid == stalled_awid));
      a_conservation : assert (int'(free_count) + $countones(busy) == MSHRS);
      a_fill_offered : assert (fill_valid == (state[fill_idx] == 3'd3));
    end
  end

  for (genvar i = 0; i < MSHRS; i++) begin : g_entry
    always_comb begin
      if (started && rst_n) begin
        a_read_wait :
        assert ((state[i] == 3'd2) == (read_out[i] || (m_axi_arvalid && int'(m_axi_arid) == i)));
        a_reread : assert (!rereads_due[i] || state[i] == 3'd1);
        a_write_wait :
        assert ((state[i] == 3'd6) == (write_out[i] || (m_axi_awvalid && int'(m_axi_awid) == i)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_all_reading : cover (read_out == '1);
      c_reread : cover (m_axi_bvalid && u_dut.reread[m_axi_bid]);
      c_read_and_write : cover (ar_done && aw_done && m_axi_rvalid && m_axi_bvalid);
    end
  end

endmodule
