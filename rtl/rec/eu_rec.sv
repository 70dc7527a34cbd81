// =============================================================================
// eu_rec.sv : block-record cache with MSHRs and write-back
// =============================================================================

module eu_rec
  import eu_pkg::*;
  import eu_rec_pkg::*;
#(
    parameter int ENTRIES = 2048,
    parameter int MSHRS   = 16
) (
    input logic            clk,
    input logic            rst_n,
    input eu_rec_cfg_t     cfg,
          eu_rec_if.server seq_port,
          eu_rec_if.server fw_port,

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

    output eu_rec_evt_t  evt,
    output eu_rec_stat_t stat
);

  // ---------------------------------------------------------------------------
  // Geometry and types
  // ---------------------------------------------------------------------------
  localparam int SETS = ENTRIES / WAYS;
  localparam int SET_W = $clog2(SETS);
  localparam int IDX_W = $clog2(MSHRS);
  localparam int WAITERS = 16;
  localparam int SRC_W = 2;
  localparam int MCNT_W = $clog2(MSHRS + 1);
  localparam int WCNT_W = $clog2(WAITERS + 1);

  localparam logic [4:0] MSHRS_USED_MAX = 5'(MSHRS);
  localparam logic [4:0] BLOCK_BITS_MAX = 5'(BLOCK_W);
  localparam logic [SRC_W-1:0] WALK_IDX = 2'd2;

  typedef struct packed {
    kind_e            kind;
    logic             port;
    logic [JOB_W-1:0] id;
    rec_op_e          op;
    logic [ROW_W-1:0] row;
    logic [SET_W-1:0] set;
    logic [REC_W-1:0] mask;
    logic [REC_W-1:0] value;
    logic [IDX_W-1:0] fill_idx;
  } op_t;

  function automatic logic [REC_W-1:0] field_mask(rec_op_e op);
    eu_record_t mask;
    mask = '0;
    case (op)
      REC_SET_OFFSET: mask.best_retry = '1;
      REC_SET_PATROL: begin
        mask.error_pages = '1;
        mask.detected    = 1'b1;
      end
      default:        mask = '1;
    endcase
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                   init_busy;

  logic                                   p1_valid;
  logic                                   p2_valid;
  logic                                   p3_valid;
  op_t                                    p1;
  op_t                                    p2;
  op_t                                    p3;
  look_t                                  p3_look;
  logic       [    PLRU_W-1:0]            p3_plru;
  logic       [     MSHRS-1:0]            p3_cam;

  logic       [     SRC_W-1:0]            src_idx;
  rec_op_e                                chosen_op;
  logic       [     JOB_W-1:0]            chosen_id;
  logic       [     ROW_W-1:0]            chosen_row;
  logic       [     SET_W-1:0]            chosen_set;
  eu_record_t                             chosen_record;
  logic       [     SET_W-1:0]            fill_set;
  logic                                   take_lookup;
  logic                                   fill_go;
  logic                                   accept;
  op_t                                    accept_op;
  logic                                   flush_accept;

  logic                                   walk_busy;
  logic                                   walk_running;
  logic                                   walk_valid;
  logic       [     SET_W-1:0]            walk_set;
  logic                                   walk_step;
  logic                                   walk_port;
  logic       [     JOB_W-1:0]            walk_id;
  logic                                   walk_rewind;
  logic                                   flush_done;

  // MSHR file
  logic       [     MSHRS-1:0]            cam_match;
  logic       [     MSHRS-1:0]            mshr_busy;
  logic       [     IDX_W-1:0]            mshr_free_idx;
  logic       [    MCNT_W-1:0]            mshr_free_count;
  logic       [     MSHRS-1:0][REC_W-1:0] upd_mask;
  logic       [     MSHRS-1:0][REC_W-1:0] upd_value;
  logic       [     MSHRS-1:0][REC_W-1:0] fill_data;
  logic       [     MSHRS-1:0]            fill_err;
  logic                                   fill_valid;
  logic       [     IDX_W-1:0]            fill_idx;
  logic       [     ROW_W-1:0]            fill_row;
  logic                                   flush_pending;
  logic                                   evt_writeback;
  logic                                   evt_error;
  logic                                   error_write;
  logic       [     ROW_W-1:0]            error_row;

  // P3 decisions
  logic       [     IDX_W-1:0]            cam_idx;
  logic                                   alloc_read;
  logic                                   alloc_wb;
  logic       [     ROW_W-1:0]            alloc_row;
  logic       [     REC_W-1:0]            alloc_record;
  logic                                   merge;
  logic                                   merge_write;
  logic       [     REC_W-1:0]            op_mask;
  logic       [     REC_W-1:0]            op_value;
  logic                                   fill_done;
  logic                                   fill_evict;
  logic       [     ROW_W-1:0]            evict_row;
  logic       [     REC_W-1:0]            evict_record;
  logic                                   wait_alloc;
  logic                                   wait_ready;
  logic       [     IDX_W-1:0]            wait_idx;
  logic       [     REC_W-1:0]            wait_mask;
  logic       [     REC_W-1:0]            wait_value;
  logic       [    WCNT_W-1:0]            wait_free_count;
  logic       [    MCNT_W-1:0]            mshr_free_last;
  logic                                   mshr_alloc_last;
  logic       [    WCNT_W-1:0]            wait_free_last;
  logic                                   wait_alloc_last;
  logic                                   wait_any;

  logic                                   tag_we;
  tag_t       [      WAYS-1:0]            tag_wdata;
  logic                                   rec_we;
  eu_record_t [      WAYS-1:0]            rec_wdata;
  logic                                   plru_we;
  logic       [    PLRU_W-1:0]            plru_wdata;

  logic       [           1:0]            rsp_valid;
  logic       [           1:0][JOB_W-1:0] rsp_id;
  rec_op_e    [           1:0]            rsp_op;
  eu_record_t [           1:0]            rsp_record;
  logic       [           1:0]            rsp_err;
  logic       [           1:0]            accept_ready;
  logic       [           1:0]            port_taken;
  logic                                   ports_busy;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The configuration is registered here, with the block width limited and
  // its mask made, so that it starts the request path at a register.
  logic       [           4:0]            block_width;
  logic       [   BLOCK_W-1:0]            block_mask;
  logic       [AXI_ADDR_W-1:0]            table_base;

  always_ff @(posedge clk) begin
    logic [4:0] width;
    width = (cfg.block_bits > BLOCK_BITS_MAX) ? BLOCK_BITS_MAX : cfg.block_bits;
    if (!rst_n) begin
      block_width <= '0;
      block_mask  <= '0;
      table_base  <= '0;
    end else begin
      block_width <= width;
      block_mask  <= ~({BLOCK_W{1'b1}} << width);
      table_base  <= cfg.table_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports and acceptance
  // ---------------------------------------------------------------------------
  eu_rec_accept #(
      .SET_W  (SET_W),
      .ROW_W  (ROW_W),
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS)
  ) u_accept (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_busy      (init_busy),
      .block_width    (block_width),
      .block_mask     (block_mask),
      .req_valid      ({fw_port.req_valid, seq_port.req_valid}),
      .req_ready      (accept_ready),
      .req_op         ({fw_port.req_op, seq_port.req_op}),
      .req_id         ({fw_port.req_id, seq_port.req_id}),
      .req_die        ({fw_port.req_die, seq_port.req_die}),
      .req_block      ({fw_port.req_block, seq_port.req_block}),
      .req_record     ({fw_port.req_record, seq_port.req_record}),
      .ports_busy     (ports_busy),
      .walk_valid     (walk_valid),
      .walk_idle      (!walk_busy),
      .walk_set       (walk_set),
      .fill_valid     (fill_valid),
      .fill_set       (fill_set),
      .p1_valid       (p1_valid),
      .p1_set         (p1.set),
      .p1_fill        (p1.kind == KIND_FILL),
      .p1_lookup      (p1.kind == KIND_LOOKUP),
      .p2_valid       (p2_valid),
      .p2_set         (p2.set),
      .p2_fill        (p2.kind == KIND_FILL),
      .p2_lookup      (p2.kind == KIND_LOOKUP),
      .p3_valid       (p3_valid),
      .p3_fill        (p3.kind == KIND_FILL),
      .p3_lookup      (p3.kind == KIND_LOOKUP),
      .mshr_free_last (mshr_free_last),
      .mshr_alloc_last(mshr_alloc_last),
      .wait_free_last (wait_free_last),
      .wait_alloc_last(wait_alloc_last),
      .fill_go        (fill_go),
      .src_idx        (src_idx),
      .take_lookup    (take_lookup),
      .walk_step      (walk_step),
      .flush_accept   (flush_accept),
      .accept         (accept),
      .chosen_op      (chosen_op),
      .chosen_id      (chosen_id),
      .chosen_row     (chosen_row),
      .chosen_set     (chosen_set),
      .chosen_record  (chosen_record)
  );

  assign seq_port.req_ready  = accept_ready[0];
  assign fw_port.req_ready   = accept_ready[1];

  // Port handshakes, reported a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_taken <= '0;
    end else begin
      port_taken <= {fw_port.req_valid && accept_ready[1], seq_port.req_valid && accept_ready[0]};
    end
  end

  assign seq_port.req_taken  = port_taken[0];
  assign fw_port.req_taken   = port_taken[1];

  assign seq_port.rsp_valid  = rsp_valid[0];
  assign seq_port.rsp_id     = rsp_id[0];
  assign seq_port.rsp_op     = rsp_op[0];
  assign seq_port.rsp_record = rsp_record[0];
  assign seq_port.rsp_err    = rsp_err[0];
  assign fw_port.rsp_valid   = rsp_valid[1];
  assign fw_port.rsp_id      = rsp_id[1];
  assign fw_port.rsp_op      = rsp_op[1];
  assign fw_port.rsp_record  = rsp_record[1];
  assign fw_port.rsp_err     = rsp_err[1];

  always_comb begin
    accept_op = '0;
    if (fill_go) begin
      accept_op.kind     = KIND_FILL;
      accept_op.row      = fill_row;
      accept_op.set      = fill_set;
      accept_op.fill_idx = fill_idx;
    end else if (src_idx == WALK_IDX) begin
      accept_op.kind = KIND_FLUSH;
      accept_op.set  = walk_set;
    end else begin
      accept_op.kind = take_lookup ? KIND_LOOKUP : KIND_WRITE;
      accept_op.port = src_idx[0];
      accept_op.id = chosen_id;
      accept_op.op = chosen_op;
      accept_op.row = chosen_row;
      accept_op.set = chosen_set;
      accept_op.mask = field_mask(chosen_op);
      accept_op.value = (chosen_op == REC_RESET) ?
          '0 : (REC_W'(chosen_record) & field_mask(chosen_op));
    end
  end

  // ---------------------------------------------------------------------------
  // Set arrays and tag compare
  // ---------------------------------------------------------------------------
  eu_rec_lookup #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .p1_valid  (p1_valid),
      .p1_set    (p1.set),
      .p2_valid  (p2_valid),
      .p2_set    (p2.set),
      .p2_row    (p2.row),
      .p2_client ((p2.kind == KIND_LOOKUP) || (p2.kind == KIND_WRITE)),
      .cam_match (cam_match),
      .tag_we    (tag_we),
      .tag_wdata (tag_wdata),
      .rec_we    (rec_we),
      .rec_wdata (rec_wdata),
      .plru_we   (plru_we),
      .plru_wdata(plru_wdata),
      .p3_set    (p3.set),
      .p3_look   (p3_look),
      .p3_plru   (p3_plru),
      .p3_cam    (p3_cam),
      .init_busy (init_busy)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= accept;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1 <= accept_op;
    p2 <= p1;
    p3 <= p2;
  end

  // ---------------------------------------------------------------------------
  // P3: array writes, MSHR and waiter commands
  // ---------------------------------------------------------------------------
  eu_rec_update #(
      .MSHRS(MSHRS)
  ) u_update (
      .p3_valid     (p3_valid),
      .p3_kind      (p3.kind),
      .p3_row       (p3.row),
      .p3_mask      (p3.mask),
      .p3_value     (p3.value),
      .p3_fill_idx  (p3.fill_idx),
      .p3_look      (p3_look),
      .p3_plru      (p3_plru),
      .p3_cam       (p3_cam),
      .mshr_busy    (mshr_busy),
      .mshr_free_idx(mshr_free_idx),
      .upd_mask     (upd_mask),
      .upd_value    (upd_value),
      .fill_data    (fill_data),
      .fill_err     (fill_err),
      .cam_idx      (cam_idx),
      .alloc_read   (alloc_read),
      .alloc_wb     (alloc_wb),
      .alloc_row    (alloc_row),
      .alloc_record (alloc_record),
      .merge        (merge),
      .merge_write  (merge_write),
      .op_mask      (op_mask),
      .op_value     (op_value),
      .fill_done    (fill_done),
      .fill_evict   (fill_evict),
      .evict_row    (evict_row),
      .evict_record (evict_record),
      .walk_rewind  (walk_rewind),
      .wait_alloc   (wait_alloc),
      .wait_ready   (wait_ready),
      .wait_idx     (wait_idx),
      .wait_mask    (wait_mask),
      .wait_value   (wait_value),
      .tag_we       (tag_we),
      .tag_wdata    (tag_wdata),
      .rec_we       (rec_we),
      .rec_wdata    (rec_wdata),
      .plru_we      (plru_we),
      .plru_wdata   (plru_wdata)
  );

  eu_rec_mshr #(
      .MSHRS(MSHRS),
      .ROW_W(ROW_W),
      .SET_W(SET_W)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_base   (table_base),
      .cam_row      (p2.row),
      .cam_match    (cam_match),
      .busy         (mshr_busy),
      .free_idx     (mshr_free_idx),
      .free_count   (mshr_free_count),
      .upd_mask     (upd_mask),
      .upd_value    (upd_value),
      .fill_data    (fill_data),
      .fill_err     (fill_err),
      .alloc_read   (alloc_read),
      .alloc_wb     (alloc_wb),
      .alloc_row    (alloc_row),
      .alloc_set    (p3.set),
      .alloc_record (alloc_record),
      .merge        (merge),
      .merge_idx    (cam_idx),
      .merge_write  (merge_write),
      .op_mask      (op_mask),
      .op_value     (op_value),
      .fill_done    (fill_done),
      .fill_done_idx(p3.fill_idx),
      .fill_evict   (fill_evict),
      .evict_row    (evict_row),
      .evict_record (evict_record),
      .fill_valid   (fill_valid),
      .fill_idx     (fill_idx),
      .fill_row     (fill_row),
      .fill_set     (fill_set),
      .fill_take    (fill_go),
      .flush_start  (flush_accept),
      .flush_walking(walk_running || flush_accept),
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

  eu_rec_wait #(
      .WAITERS(WAITERS),
      .MSHRS  (MSHRS)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (wait_alloc),
      .alloc_ready(wait_ready),
      .alloc_port (p3.port),
      .alloc_id   (p3.id),
      .alloc_op   (p3.op),
      .alloc_idx  (wait_idx),
      .alloc_mask (wait_mask),
      .alloc_value(wait_value),
      .fill       (fill_done),
      .fill_idx   (p3.fill_idx),
      .fill_data  (fill_data[p3.fill_idx]),
      .fill_err   (fill_err[p3.fill_idx]),
      .flush_done (flush_done),
      .flush_port (walk_port),
      .flush_id   (walk_id),
      .free_count (wait_free_count),
      .any_valid  (wait_any),
      .rsp_valid  (rsp_valid),
      .rsp_id     (rsp_id),
      .rsp_op     (rsp_op),
      .rsp_record (rsp_record),
      .rsp_err    (rsp_err)
  );

  // ---------------------------------------------------------------------------
  // Free counts for acceptance
  // ---------------------------------------------------------------------------
  // The counts are registered, because each is a population count of its
  // entry states and would otherwise lie on the path to the port ready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_free_last  <= '0;
      mshr_alloc_last <= 1'b0;
      wait_free_last  <= '0;
      wait_alloc_last <= 1'b0;
    end else begin
      mshr_free_last  <= mshr_free_count;
      mshr_alloc_last <= alloc_read || alloc_wb;
      wait_free_last  <= wait_free_count;
      wait_alloc_last <= wait_alloc;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush walker
  // ---------------------------------------------------------------------------
  eu_rec_walk #(
      .SET_W(SET_W)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (flush_accept),
      .start_port        (src_idx[0]),
      .start_id          (chosen_id),
      .step              (walk_step),
      .rewind            (walk_rewind),
      .rewind_set        (p3.set),
      .p1_walk           (p1_valid && (p1.kind == KIND_FLUSH)),
      .p2_walk           (p2_valid && (p2.kind == KIND_FLUSH)),
      .p3_walk           (p3_valid && (p3.kind == KIND_FLUSH)),
      .writebacks_pending(flush_pending),
      .busy              (walk_busy),
      .walking           (walk_running),
      .walk_valid        (walk_valid),
      .walk_set          (walk_set),
      .done              (flush_done),
      .done_port         (walk_port),
      .done_id           (walk_id)
  );

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------
  // Events are registered, because the AXI response fields reach them
  // through the error row lookup. The error row is split back into die and
  // block with the registered width.
  logic client_op;

  assign client_op = p3_valid && ((p3.kind == KIND_LOOKUP) || (p3.kind == KIND_WRITE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.hit          <= client_op && p3_look.hit;
      evt.miss         <= client_op && !p3_look.hit;
      evt.writeback    <= evt_writeback;
      evt.record_error <= evt_error;
      evt.error_write  <= error_write;
      evt.error_block  <= BLOCK_W'(error_row) & block_mask;
      evt.error_die    <= DIE_W'(error_row >> block_width);
    end
  end

  // Status is registered, because the MSHR count and the OR of the valids
  // would otherwise reach the output through a deep cone. A port handshake
  // and a flush start set their bits on the edge that makes the work visible,
  // so busy and flush_busy never read clear while work is pending. Both clear
  // a cycle after the work ends, and mshrs_used lags the MSHRs by a cycle.
  logic work_pending;
  logic port_take;

  assign work_pending = init_busy || ports_busy || p1_valid || p2_valid || p3_valid ||
      (|mshr_busy) || wait_any || walk_busy;
  assign port_take = (seq_port.req_valid && accept_ready[0]) ||
      (fw_port.req_valid && accept_ready[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat      <= '0;
      stat.busy <= 1'b1;
    end else begin
      stat.busy       <= work_pending || port_take;
      stat.mshrs_used <= MSHRS_USED_MAX - mshr_free_count;
      stat.flush_busy <= walk_busy || flush_accept;
    end
  end

endmodule
