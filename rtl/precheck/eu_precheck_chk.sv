// =============================================================================
// eu_precheck_chk.sv : verdict count, order and timing rules
// =============================================================================

module eu_precheck_chk
  import eu_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                beat_valid,
    input logic                beat_last,
    input logic                beat_err,
    input logic [   JOB_W-1:0] beat_job,
    input logic [  SLOT_W-1:0] beat_slot,
    input logic                verdict_valid,
    input logic [   JOB_W-1:0] verdict_job,
    input logic [  SLOT_W-1:0] verdict_slot,
    input logic [WEIGHT_W-1:0] verdict_weight
);

  // Cycles from the last beat at eu_precheck (cycle 1) to the verdict
  localparam int ZERO_BOUND = 3;
  localparam int WEIGHT_BOUND = 7;
  localparam int AGE_W = 4;

  logic              plane_end;
  logic              pending;
  logic [ AGE_W-1:0] age;
  logic [ JOB_W-1:0] pending_job;
  logic [SLOT_W-1:0] pending_slot;

  assign plane_end = beat_valid && beat_last && !beat_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      age          <= '0;
      pending_job  <= '0;
      pending_slot <= '0;
    end else begin
      if (plane_end) begin
        pending      <= 1'b1;
        age          <= AGE_W'(1);
        pending_job  <= beat_job;
        pending_slot <= beat_slot;
      end else if (verdict_valid) begin
        pending <= 1'b0;
      end else if (pending && age != '1) begin
        age <= age + 1'b1;
      end
    end
  end

  // One verdict a plane without err, none otherwise
  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> pending);

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) plane_end |-> !pending || verdict_valid);

  a_verdict_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_job == pending_job && verdict_slot == pending_slot);

  // Cycle bounds
  a_zero_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_weight == '0 |-> int'(age) <= ZERO_BOUND);

  a_weight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> int'(age) <= WEIGHT_BOUND);

endmodule

bind eu_precheck eu_precheck_chk u_eu_precheck_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_valid    (beat.valid),
    .beat_last     (beat.last),
    .beat_err      (beat.err),
    .beat_job      (beat.job),
    .beat_slot     (beat.slot),
    .verdict_valid (verdict.valid),
    .verdict_job   (verdict.job),
    .verdict_slot  (verdict.slot),
    .verdict_weight(verdict.weight)
);
