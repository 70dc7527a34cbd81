// =============================================================================
// eu_rec_wait_formal.sv : eu_rec_wait proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_rec_wait_formal
  import eu_pkg::*;
#(
    parameter int WAITERS = 4,
    parameter int MSHRS   = 4,
    parameter int IDX_W   = $clog2(MSHRS),
    parameter int REC_W   = $bits(eu_record_t)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                alloc,
    input logic                alloc_ready,
    input logic                alloc_port,
    input logic    [JOB_W-1:0] alloc_id,
    input rec_op_e             alloc_op,
    input logic    [IDX_W-1:0] alloc_idx,
    input logic    [REC_W-1:0] alloc_mask,
    input logic    [REC_W-1:0] alloc_value,
    input logic                fill,
    input logic    [IDX_W-1:0] fill_idx,
    input logic    [REC_W-1:0] fill_data,
    input logic                fill_err,
    input logic                flush_done,
    input logic                flush_port,
    input logic    [JOB_W-1:0] flush_id,
    input logic                pick
);

  localparam int WAIT_W = $clog2(WAITERS);
  localparam int PASS_W = $clog2(WAITERS + 1) + 1;
  localparam logic [REC_W-1:0] ALL_FIELDS = '1;

  logic       [$clog2(WAITERS+1)-1:0] free_count;
  logic                               any_valid;
  logic       [                  1:0] rsp_valid;
  logic       [                  1:0][JOB_W-1:0] rsp_id;
  rec_op_e    [                  1:0] rsp_op;
  eu_record_t [                  1:0] rsp_record;
  logic       [                  1:0] rsp_err;

  logic       [          WAITERS-1:0] live;
  logic       [          WAITERS-1:0] waiting;
  logic       [                  1:0] flush_on;
  logic       [                  1:0] flush_due;
  logic       [            JOB_W-1:0] flush_due_id;
  logic       [                  1:0] answer_due;
  logic       [                  1:0] ready_on;

  // Tracked waiter
  logic                               tracking;
  logic       [           WAIT_W-1:0] t_slot;
  logic                               t_port;
  logic       [            JOB_W-1:0] t_id;
  rec_op_e                            t_op;
  logic                               t_ready;
  logic       [            IDX_W-1:0] t_idx;
  logic       [            REC_W-1:0] t_mask;
  logic       [            REC_W-1:0] t_value;
  logic                               t_err;
  logic                               t_answered;
  logic                               t_due;
  logic       [           PASS_W-1:0] t_passed;

  `EU_FORMAL_RESET

  eu_rec_wait #(
      .WAITERS(WAITERS),
      .MSHRS  (MSHRS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_ready(alloc_ready),
      .alloc_port (alloc_port),
      .alloc_id   (alloc_id),
      .alloc_op   (alloc_op),
      .alloc_idx  (alloc_idx),
      .alloc_mask (alloc_mask),
      .alloc_value(alloc_value),
      .fill       (fill),
      .fill_idx   (fill_idx),
      .fill_data  (fill_data),
      .fill_err   (fill_err),
      .flush_done (flush_done),
      .flush_port (flush_port),
      .flush_id   (flush_id),
      .free_count (free_count),
      .any_valid  (any_valid),
      .rsp_valid  (rsp_valid),
      .rsp_id     (rsp_id),
      .rsp_op     (rsp_op),
      .rsp_record (rsp_record),
      .rsp_err    (rsp_err)
  );

  always_comb begin
    for (int i = 0; i < WAITERS; i++) begin
      live[i]    = u_dut.valid[i];
      waiting[i] = u_dut.valid[i] && !u_dut.ready[i];
    end
    for (int p = 0; p < 2; p++) begin
      flush_on[p] = flush_done && (flush_port == p[0]);
      ready_on[p] = u_dut.answer_req[p] != '0;
    end
  end

  assign t_answered = tracking && u_dut.answered[t_slot];

  // ---------------------------------------------------------------------------
  // One waiter followed from its allocation to its answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      t_due    <= 1'b0;
      t_passed <= '0;
    end else begin
      t_due <= t_answered;
      if (t_answered) begin
        tracking <= 1'b0;
      end else if (!tracking && alloc && pick) begin
        tracking <= 1'b1;
        t_slot   <= u_dut.free_idx;
        t_port   <= alloc_port;
        t_id     <= alloc_id;
        t_op     <= alloc_op;
        t_ready  <= alloc_ready;
        t_idx    <= alloc_idx;
        t_mask   <= alloc_mask;
        t_value  <= alloc_value;
        t_err    <= 1'b0;
      end else if (tracking && !t_ready && fill && fill_idx == t_idx) begin
        t_ready <= 1'b1;
        t_value <= (fill_data & ~t_mask) | t_value;
        t_err   <= fill_err && (t_mask != ALL_FIELDS);
      end
      // Answers to other waiters of its port once it is ready
      if (!tracking || !t_ready || t_answered) begin
        t_passed <= '0;
      end else if (u_dut.answer_take[t_port]) begin
        t_passed <= t_passed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_due  <= '0;
      answer_due <= '0;
    end else begin
      flush_due  <= flush_on;
      answer_due <= ready_on & ~flush_on;
    end
    flush_due_id <= flush_id;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The pipeline allocates only with a free entry, only for reads, and never
  // in the cycle its miss is filled, because a fill and a lookup are both
  // pipeline operations.
  always_comb begin
    if (alloc) begin
      assume (free_count != '0);
      assume (alloc_op == REC_LOOKUP || alloc_op == REC_FW_READ);
      assume (alloc_ready || !fill || fill_idx != alloc_idx);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_conservation : assert (int'(free_count) + $countones(live) == WAITERS);
      a_any_valid : assert (any_valid == (live != '0));
      a_tracked_live :
      assert (!tracking || (live[t_slot] && u_dut.ready[t_slot] == t_ready &&
                            u_dut.port[t_slot] == t_port && u_dut.id[t_slot] == t_id &&
                            u_dut.op[t_slot] == t_op && u_dut.idx[t_slot] == t_idx &&
                            u_dut.mask[t_slot] == t_mask && u_dut.value[t_slot] == t_value &&
                            u_dut.err[t_slot] == t_err));
      a_answer :
      assert (!t_due || (rsp_valid[t_port] && rsp_id[t_port] == t_id && rsp_op[t_port] == t_op &&
                         rsp_record[t_port] == t_value && rsp_err[t_port] == t_err));
      a_answered_once : assert (!t_due || !live[t_slot]);
      a_fair : assert (int'(t_passed) < WAITERS);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    always_comb begin
      if (started && rst_n) begin
        a_flush_first :
        assert (!flush_due[p] || (rsp_valid[p] && rsp_op[p] == REC_FLUSH &&
                                  rsp_id[p] == flush_due_id && !rsp_err[p]));
        a_no_answer_on_flush : assert (!flush_on[p] || !u_dut.answer_take[p]);
        a_progress : assert (!answer_due[p] || (rsp_valid[p] && rsp_op[p] != REC_FLUSH));
        a_rsp_cause : assert (!rsp_valid[p] || flush_due[p] || answer_due[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_filled_answer : cover (t_due && t_mask != '0 && t_mask != ALL_FIELDS && rsp_err[t_port]);
      c_longest_wait : cover (t_answered && int'(t_passed) == WAITERS - 1);
      c_flush_ahead : cover (tracking && t_ready && flush_on[t_port] && !ready_on[!t_port]);
      c_all_waiting : cover (waiting == '1 && fill);
    end
  end

endmodule
