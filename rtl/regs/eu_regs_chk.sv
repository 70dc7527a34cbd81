// =============================================================================
// eu_regs_chk.sv : APB, interrupt and record port invariants
// =============================================================================

module eu_regs_chk
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [APB_ADDR_W-1:0] paddr,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic       [           2:0] pprot,
    input logic                        pready,
    input logic                        pslverr,
    input logic       [APB_DATA_W-1:0] prdata,
    input logic                        irq,
    input logic       [  NUM_IRQS-1:0] irq_status,
    input logic       [  NUM_IRQS-1:0] irq_enable,
    input logic       [DEADLINE_W-1:0] time_us,
    input logic                        req_valid,
    input logic                        req_ready,
    input rec_op_e                     req_op,
    input logic       [     DIE_W-1:0] req_die,
    input logic       [   BLOCK_W-1:0] req_block,
    input eu_record_t                  req_record,
    input logic                        rsp_valid,
    input logic       [     JOB_W-1:0] rsp_id,
    input rec_op_e                     rsp_op,
    input logic                        patrol_start,
    input logic                        patrol_stop,
    input logic       [  LIST_IDX_W:0] patrol_length,
    input logic       [      PAGE_W:0] patrol_pages,
    input logic       [      PAGE_W:0] pages_written
);

  logic    pending;
  rec_op_e pending_op;
  logic    answered_op;

  assign answered_op = (req_op == REC_FW_READ) || (req_op == REC_FLUSH);

  // Responses owed to the firmware command port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= 1'b0;
      pending_op <= REC_FW_READ;
    end else if (req_valid && req_ready && answered_op) begin
      pending    <= 1'b1;
      pending_op <= req_op;
    end else if (rsp_valid) begin
      pending <= 1'b0;
    end
  end

  // APB
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {paddr, penable, pwrite, pprot}
  ));

  // The response flops rely on every setup phase being followed by its access
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
      {paddr, pwrite}
  ));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready == (psel && penable));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);

  // Patrol pulses last one cycle, and the patrol fields stay in range
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) patrol_start |=> !patrol_start);

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) patrol_stop |=> !patrol_stop);

  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n) patrol_length <= (LIST_IDX_W + 1)'(PATROL_LIST));

  a_pages_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      patrol_pages != '0 && patrol_pages <= (PAGE_W + 1)'(1 << PAGE_W));

  a_pages_zero_as_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      patrol_pages == ((pages_written == '0) ? (PAGE_W + 1)'(1) : pages_written));

  // Interrupt level
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // Microsecond counter moves by at most one
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (time_us == $past(
      time_us
  )) || (time_us == $past(
      time_us
  ) + 1'b1));

  // Record request held until accepted
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_op
  ) && $stable(
      req_die
  ) && $stable(
      req_block
  ) && $stable(
      req_record
  ));

  a_req_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_op inside {REC_FW_READ, REC_FW_WRITE, REC_RESET, REC_FLUSH});

  // One command at a time, and a response only when one is owed
  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !pending);

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> pending && rsp_op == pending_op);

  // A read is answered with the id of the command port
  a_rsp_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_op == REC_FW_READ |-> rsp_id == '0);

endmodule

bind eu_regs eu_regs_chk u_eu_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pprot        (pprot),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq),
    .irq_status   (u_irq.status),
    .irq_enable   (u_irq.enable),
    .time_us      (time_us),
    .req_valid    (fw_rec.req_valid),
    .req_ready    (fw_rec.req_ready),
    .req_op       (fw_rec.req_op),
    .req_die      (fw_rec.req_die),
    .req_block    (fw_rec.req_block),
    .req_record   (fw_rec.req_record),
    .rsp_valid    (fw_rec.rsp_valid),
    .rsp_id       (fw_rec.rsp_id),
    .rsp_op       (fw_rec.rsp_op),
    .patrol_start (patrol_cfg.start),
    .patrol_stop  (patrol_cfg.stop),
    .patrol_length(patrol_cfg.length),
    .patrol_pages (patrol_cfg.pages),
    .pages_written(u_patrol.pages)
);
