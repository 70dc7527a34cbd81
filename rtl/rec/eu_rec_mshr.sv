// =============================================================================
// eu_rec_mshr.sv : record miss registers and AXI4 master
// =============================================================================

module eu_rec_mshr
  import eu_pkg::*;
#(
    parameter int MSHRS = 16,
    parameter int ROW_W = DIE_W + BLOCK_W,
    parameter int SET_W = 9,
    parameter int IDX_W = $clog2(MSHRS),
    parameter int REC_W = $bits(eu_record_t)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [AXI_ADDR_W-1:0] table_base,

    // Search and state seen by the pipeline
    input  logic [          ROW_W-1:0]            cam_row,
    output logic [          MSHRS-1:0]            cam_match,
    output logic [          MSHRS-1:0]            busy,
    output logic [          IDX_W-1:0]            free_idx,
    output logic [$clog2(MSHRS+1)-1:0]            free_count,
    output logic [          MSHRS-1:0][REC_W-1:0] upd_mask,
    output logic [          MSHRS-1:0][REC_W-1:0] upd_value,
    output logic [          MSHRS-1:0][REC_W-1:0] fill_data,
    output logic [          MSHRS-1:0]            fill_err,

    // Commands from P3
    input logic             alloc_read,
    input logic             alloc_wb,
    input logic [ROW_W-1:0] alloc_row,
    input logic [SET_W-1:0] alloc_set,
    input logic [REC_W-1:0] alloc_record,
    input logic             merge,
    input logic [IDX_W-1:0] merge_idx,
    input logic             merge_write,
    input logic [REC_W-1:0] op_mask,
    input logic [REC_W-1:0] op_value,
    input logic             fill_done,
    input logic [IDX_W-1:0] fill_done_idx,
    input logic             fill_evict,
    input logic [ROW_W-1:0] evict_row,
    input logic [REC_W-1:0] evict_record,

    // Fills offered to the pipeline
    output logic             fill_valid,
    output logic [IDX_W-1:0] fill_idx,
    output logic [ROW_W-1:0] fill_row,
    output logic [SET_W-1:0] fill_set,
    input  logic             fill_take,

    // Flush bookkeeping
    input  logic flush_start,
    input  logic flush_walking,
    output logic flush_pending,

    // AXI4 master
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    output logic             evt_writeback,
    output logic             evt_error,
    output logic             error_write,
    output logic [ROW_W-1:0] error_row
);

  typedef enum logic [2:0] {
    MSHR_FREE      = 3'd0,
    MSHR_READ_REQ  = 3'd1,
    MSHR_READ_WAIT = 3'd2,
    MSHR_FILL_REQ  = 3'd3,
    MSHR_FILL_BUSY = 3'd4,
    MSHR_WB_REQ    = 3'd5,
    MSHR_WB_WAIT   = 3'd6
  } mshr_state_e;

  localparam int LANES = AXI_DATA_W / REC_W;
  localparam int LANE_W = $clog2(LANES);
  localparam int CNT_W = $clog2(MSHRS + 1);
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  mshr_state_e [     MSHRS-1:0]            state;
  logic        [     MSHRS-1:0][ROW_W-1:0] row;
  logic        [     MSHRS-1:0][SET_W-1:0] row_set;
  logic        [    LANE_W-1:0]            lane     [MSHRS];
  logic                                    reread   [MSHRS];
  logic                                    flagged  [MSHRS];

  logic        [     MSHRS-1:0]            writing;
  logic        [     MSHRS-1:0]            read_req;
  logic        [     MSHRS-1:0]            fill_req;
  logic        [     MSHRS-1:0]            wb_req;
  logic        [     MSHRS-1:0]            flag_vec;

  logic                                    ar_load;
  logic        [     IDX_W-1:0]            ar_idx;
  logic                                    ar_any;
  logic                                    w_load;
  logic        [     IDX_W-1:0]            w_idx;
  logic                                    w_any;

  // Records are four-byte aligned, so the two low address bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [AXI_ADDR_W-1:0]            ar_byte;
  logic        [AXI_ADDR_W-1:0]            w_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    r_error;
  logic                                    b_error;
  logic        [    LANE_W-1:0]            r_lane;

  // ---------------------------------------------------------------------------
  // State views
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      busy[i]      = (state[i] != MSHR_FREE);
      writing[i]   = (state[i] == MSHR_WB_REQ) || (state[i] == MSHR_WB_WAIT);
      read_req[i]  = (state[i] == MSHR_READ_REQ);
      fill_req[i]  = (state[i] == MSHR_FILL_REQ);
      wb_req[i]    = (state[i] == MSHR_WB_REQ);
      cam_match[i] = busy[i] && (row[i] == cam_row);
      flag_vec[i]  = flagged[i];
    end
  end

  assign flush_pending = |flag_vec;

  // Lowest free entry and free count
  always_comb begin
    free_idx   = '0;
    free_count = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        free_idx = IDX_W'(unsigned'(i));
      end
    end
    for (int i = 0; i < MSHRS; i++) begin
      free_count = free_count + CNT_W'(!busy[i]);
    end
  end

  // Lowest-index fill pick, built flat with the set of every entry kept
  // beside its row, because the fill decides the port ready in the same cycle
  logic [MSHRS-1:0] fill_pick;

  always_comb begin
    fill_valid = (fill_req != '0);
    fill_idx   = '0;
    fill_set   = '0;
    for (int i = 0; i < MSHRS; i++) begin
      fill_pick[i] = fill_req[i] && ((fill_req & MSHRS'((1 << i) - 1)) == '0);
      if (fill_pick[i]) begin
        fill_idx = fill_idx | IDX_W'(unsigned'(i));
        fill_set = fill_set | row_set[i];
      end
    end
  end

  // Lowest-index read and write-back picks
  always_comb begin
    ar_any = 1'b0;
    ar_idx = '0;
    w_any  = 1'b0;
    w_idx  = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (read_req[i]) begin
        ar_any = 1'b1;
        ar_idx = IDX_W'(unsigned'(i));
      end
      if (wb_req[i]) begin
        w_any = 1'b1;
        w_idx = IDX_W'(unsigned'(i));
      end
    end
  end

  assign fill_row = row[fill_idx];

  // ---------------------------------------------------------------------------
  // AXI channel loads
  // ---------------------------------------------------------------------------
  assign ar_byte  = table_base + AXI_ADDR_W'({row[ar_idx], 2'b00});
  assign w_byte   = table_base + AXI_ADDR_W'({row[w_idx], 2'b00});
  assign ar_load  = ar_any && (!m_axi_arvalid || m_axi_arready);

  // Address and data of a write-back load together so that W keeps AW order
  assign w_load   = w_any && (!m_axi_awvalid || m_axi_awready) && (!m_axi_wvalid || m_axi_wready);

  // Every burst is one beat, so RLAST carries no information
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rlast  = m_axi_rlast;

  assign r_error       = (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
  assign b_error       = (m_axi_bresp == AXI_SLVERR) || (m_axi_bresp == AXI_DECERR);
  assign r_lane        = lane[m_axi_rid];

  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_bready  = 1'b1;
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_rready  = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
    end else begin
      if (ar_load) begin
        m_axi_arvalid <= 1'b1;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      if (w_load) begin
        m_axi_awvalid <= 1'b1;
        m_axi_wvalid  <= 1'b1;
      end else begin
        if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
        end
        if (m_axi_wready) begin
          m_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= AXI_ID_W'(ar_idx);
      m_axi_araddr <= {ar_byte[AXI_ADDR_W-1:4], 4'b0000};
    end
    if (w_load) begin
      m_axi_awid   <= AXI_ID_W'(w_idx);
      m_axi_awaddr <= {w_byte[AXI_ADDR_W-1:4], 4'b0000};
      m_axi_wdata  <= AXI_DATA_W'(fill_data[w_idx]) << (REC_W * int'(w_byte[3:2]));
      m_axi_wstrb  <= (AXI_DATA_W / 8)'(4'hF) << (4 * int'(w_byte[3:2]));
    end
  end

  assign evt_writeback = m_axi_awvalid && m_axi_awready;
  assign evt_error     = (m_axi_rvalid && r_error) || (m_axi_bvalid && b_error);

  // A write-back error wins over a fetch error of the same cycle, because its
  // update is the one that is lost.
  assign error_write   = m_axi_bvalid && b_error;
  assign error_row     = error_write ? row[IDX_W'(m_axi_bid)] : row[IDX_W'(m_axi_rid)];

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // Every event names its own entry: P3 allocates a free entry, merges into or
  // retires a busy one, and the AXI responses name theirs by ID. A merge that
  // joins a write-back in the cycle of its B response still turns it into a
  // read, because the B logic looks at the merge of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        state[i]   <= MSHR_FREE;
        reread[i]  <= 1'b0;
        flagged[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        logic joins;
        joins = merge && (merge_idx == IDX_W'(unsigned'(i))) && writing[i];

        if (flush_start && writing[i]) begin
          flagged[i] <= 1'b1;
        end
        if (joins) begin
          reread[i] <= 1'b1;
        end

        if ((alloc_read || alloc_wb) && (free_idx == IDX_W'(unsigned'(i)))) begin
          state[i]   <= alloc_wb ? MSHR_WB_REQ : MSHR_READ_REQ;
          reread[i]  <= 1'b0;
          flagged[i] <= alloc_wb;
        end
        if (fill_done && (fill_done_idx == IDX_W'(unsigned'(i)))) begin
          state[i]   <= fill_evict ? MSHR_WB_REQ : MSHR_FREE;
          reread[i]  <= 1'b0;
          flagged[i] <= fill_evict && flush_walking;
        end
        if (fill_take && (fill_idx == IDX_W'(unsigned'(i)))) begin
          state[i] <= MSHR_FILL_BUSY;
        end
        if (ar_load && (ar_idx == IDX_W'(unsigned'(i)))) begin
          state[i] <= MSHR_READ_WAIT;
        end
        if (m_axi_rvalid && (m_axi_rid == AXI_ID_W'(unsigned'(i)))) begin
          state[i] <= MSHR_FILL_REQ;
        end
        if (w_load && (w_idx == IDX_W'(unsigned'(i)))) begin
          state[i] <= MSHR_WB_WAIT;
        end
        if (m_axi_bvalid && (m_axi_bid == AXI_ID_W'(unsigned'(i)))) begin
          state[i]   <= (reread[i] || joins) ? MSHR_READ_REQ : MSHR_FREE;
          reread[i]  <= 1'b0;
          flagged[i] <= 1'b0;
        end
      end
    end
  end

  // Payload: row, lane, composed update, fill or write-back data
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHRS; i++) begin
      if ((alloc_read || alloc_wb) && (free_idx == IDX_W'(unsigned'(i)))) begin
        row[i]       <= alloc_row;
        row_set[i]   <= alloc_set;
        upd_mask[i]  <= alloc_wb ? '0 : op_mask;
        upd_value[i] <= alloc_wb ? '0 : op_value;
        fill_data[i] <= alloc_record;
        fill_err[i]  <= 1'b0;
      end
      if (merge && merge_write && (merge_idx == IDX_W'(unsigned'(i)))) begin
        upd_mask[i]  <= upd_mask[i] | op_mask;
        upd_value[i] <= (upd_value[i] & ~op_mask) | op_value;
      end
      if (fill_done && (fill_done_idx == IDX_W'(unsigned'(i)))) begin
        row[i]       <= evict_row;
        upd_mask[i]  <= '0;
        upd_value[i] <= '0;
        fill_data[i] <= evict_record;
        fill_err[i]  <= 1'b0;
      end
      if (ar_load && (ar_idx == IDX_W'(unsigned'(i)))) begin
        lane[i] <= ar_byte[3:2];
      end
      if (m_axi_rvalid && (m_axi_rid == AXI_ID_W'(unsigned'(i)))) begin
        fill_data[i] <= r_error ? '0 : m_axi_rdata[REC_W*int'(r_lane)+:REC_W];
        fill_err[i]  <= r_error;
      end
    end
  end

endmodule
