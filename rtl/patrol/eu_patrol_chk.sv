// =============================================================================
// eu_patrol_chk.sv : eu_patrol request, die and record invariants
// =============================================================================

module eu_patrol_chk
  import eu_pkg::*;
#(
    parameter int NUM_CURSORS = 8,
    parameter int NUM_DIES    = 64,
    parameter int SEL_W       = 3
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Patrol port
    input logic                          req_valid,
    input logic                          req_ready,
    input logic                          req_refused,
    input logic           [CURSOR_W-1:0] req_cursor,
    input logic           [   DIE_W-1:0] req_die,
    input logic           [ BLOCK_W-1:0] req_block,
    input logic           [  PAGE_W-1:0] req_page,
    input logic           [   CWI_W-1:0] req_cw,
    input logic                          rpt_valid,
    input logic           [CURSOR_W-1:0] rpt_cursor,
    input patrol_result_e                rpt_result,

    // Record port
    input logic                     rec_valid,
    input logic                     rec_ready,
    input rec_op_e                  rec_op,
    input logic       [  JOB_W-1:0] rec_id,
    input logic       [  DIE_W-1:0] rec_die,
    input logic       [BLOCK_W-1:0] rec_block,
    input eu_record_t               rec_record,
    input logic                     rec_rsp_valid,

    // Cursor events
    input logic                take,
    input logic [   SEL_W-1:0] take_idx,
    input logic [LIST_IDX_W:0] take_next,
    input logic [  PAGE_W-1:0] take_last_page,
    input logic                rec_load,
    input logic [   SEL_W-1:0] writer_idx
);

  localparam int CW_COUNT_W = PAGE_W + CWI_W + 1;

  logic                                   req_fire;
  logic                                   req_take;
  logic                                   rec_fire;

  logic [   MAX_DIES-1:0]                 die_busy;
  logic [MAX_CURSORS-1:0]                 cursor_busy;
  logic [MAX_CURSORS-1:0][     DIE_W-1:0] cursor_die;

  logic [NUM_CURSORS-1:0][CW_COUNT_W-1:0] seen;
  logic [NUM_CURSORS-1:0][CW_COUNT_W-1:0] total;
  logic [NUM_CURSORS-1:0]                 written;

  assign req_fire = req_valid && req_ready;
  assign req_take = req_fire && !req_refused;
  assign rec_fire = rec_valid && rec_ready;

  // ---------------------------------------------------------------------------
  // Jobs in flight
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      die_busy    <= '0;
      cursor_busy <= '0;
      cursor_die  <= '0;
    end else begin
      if (rpt_valid) begin
        die_busy[cursor_die[rpt_cursor]] <= 1'b0;
        cursor_busy[rpt_cursor]          <= 1'b0;
      end
      if (req_take) begin
        die_busy[req_die]       <= 1'b1;
        cursor_busy[req_cursor] <= 1'b1;
        cursor_die[req_cursor]  <= req_die;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Codewords read for each block
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen    <= '0;
      total   <= '0;
      written <= '0;
    end else begin
      for (int c = 0; c < NUM_CURSORS; c++) begin
        if (rpt_valid && (int'(rpt_cursor) == c) &&
            ((rpt_result == PATROL_CLEAN) || (rpt_result == PATROL_ERRORS))) begin
          seen[c] <= seen[c] + 1'b1;
        end
        if (rec_load && (int'(writer_idx) == c)) begin
          written[c] <= 1'b1;
        end
        if (take && (int'(take_idx) == c)) begin
          seen[c]    <= '0;
          total[c]   <= CW_COUNT_W'({take_last_page, CWI_W'(0)}) + CW_COUNT_W'(4);
          written[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Patrol requests
  // ---------------------------------------------------------------------------
  // A request is held, unchanged, until it is taken or refused
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid &&
      $stable(
      {req_cursor, req_die, req_block, req_page, req_cw}
  ));

  a_req_one_per_die :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> !die_busy[req_die]);

  a_req_one_per_cursor :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !cursor_busy[req_cursor]);

  a_req_cursor_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> int'(req_cursor) < NUM_CURSORS);

  a_req_die_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> int'(req_die) < NUM_DIES);

  // A new request is formed only while the pass runs
  a_req_running :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      req_valid
  ) || (req_valid && $past(
      req_fire
  )) |-> $past(
      running
  ));

  a_rpt_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_valid |-> int'(rpt_cursor) < NUM_CURSORS
      && cursor_busy[rpt_cursor]);

  // ---------------------------------------------------------------------------
  // Record writes
  // ---------------------------------------------------------------------------
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid &&
      $stable(
      {rec_op, rec_id, rec_die, rec_block, rec_record}
  ));

  a_rec_op :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> (rec_op == REC_SET_PATROL) &&
      rec_record.detected && (rec_id == '0));

  a_rec_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_rsp_valid);

  a_rec_covered :
  assert property (@(posedge clk) disable iff (!rst_n) rec_load |-> seen[writer_idx] ==
      total[writer_idx]);

  a_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n) rec_load |-> !written[writer_idx]);

  a_rec_fire_held :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> rec_valid);

  // Cover points
  c_patrol_errors :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt_result == PATROL_ERRORS);

  c_patrol_skip :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt_result == PATROL_SKIP);

  c_patrol_long_list :
  cover property (@(posedge clk) disable iff (!rst_n) take && int'(take_next) >= NUM_CURSORS);

endmodule

bind eu_patrol eu_patrol_chk #(
    .NUM_CURSORS(NUM_CURSORS),
    .NUM_DIES   (NUM_DIES),
    .SEL_W      (SEL_W)
) u_eu_patrol_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (running),
    .req_valid     (seq.req_valid),
    .req_ready     (seq.req_ready),
    .req_refused   (seq.req_refused),
    .req_cursor    (seq.req_cursor),
    .req_die       (seq.req_die),
    .req_block     (seq.req_block),
    .req_page      (seq.req_page),
    .req_cw        (seq.req_cw),
    .rpt_valid     (seq.rpt_valid),
    .rpt_cursor    (seq.rpt_cursor),
    .rpt_result    (seq.rpt_result),
    .rec_valid     (rec.req_valid),
    .rec_ready     (rec.req_ready),
    .rec_op        (rec.req_op),
    .rec_id        (rec.req_id),
    .rec_die       (rec.req_die),
    .rec_block     (rec.req_block),
    .rec_record    (rec.req_record),
    .rec_rsp_valid (rec.rsp_valid),
    .take          (take),
    .take_idx      (take_idx),
    .take_next     (next),
    .take_last_page(take_last_page),
    .rec_load      (rec_load),
    .writer_idx    (writer_idx)
);
