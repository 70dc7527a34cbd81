// =============================================================================
// eu_rec_wait.sv : record lookups waiting for answers
// =============================================================================

module eu_rec_wait
  import eu_pkg::*;
#(
    parameter int WAITERS = 16,
    parameter int MSHRS   = 16,
    parameter int IDX_W   = $clog2(MSHRS),
    parameter int REC_W   = $bits(eu_record_t)
) (
    input logic clk,
    input logic rst_n,

    // Allocation from P3: answered at once, or waiting on a miss
    input logic                alloc,
    input logic                alloc_ready,
    input logic                alloc_port,
    input logic    [JOB_W-1:0] alloc_id,
    input rec_op_e             alloc_op,
    input logic    [IDX_W-1:0] alloc_idx,
    input logic    [REC_W-1:0] alloc_mask,
    input logic    [REC_W-1:0] alloc_value,

    // Fill of a miss, broadcast to its waiters
    input logic             fill,
    input logic [IDX_W-1:0] fill_idx,
    input logic [REC_W-1:0] fill_data,
    input logic             fill_err,

    // Flush answer, ahead of lookups on its port
    input logic             flush_done,
    input logic             flush_port,
    input logic [JOB_W-1:0] flush_id,

    output logic [$clog2(WAITERS+1)-1:0] free_count,
    output logic                         any_valid,

    // Responses, port 0 to the sequencer and port 1 to firmware
    output logic       [1:0]            rsp_valid,
    output logic       [1:0][JOB_W-1:0] rsp_id,
    output rec_op_e    [1:0]            rsp_op,
    output eu_record_t [1:0]            rsp_record,
    output logic       [1:0]            rsp_err
);

  localparam int WAIT_W = $clog2(WAITERS);
  localparam int CNT_W = $clog2(WAITERS + 1);
  localparam logic [REC_W-1:0] ALL_FIELDS = '1;

  logic                               valid       [WAITERS];
  logic                               ready       [WAITERS];
  logic                               port        [WAITERS];
  logic    [  JOB_W-1:0]              id          [WAITERS];
  rec_op_e                            op          [WAITERS];
  logic                               err         [WAITERS];
  logic    [  IDX_W-1:0]              idx         [WAITERS];
  logic    [  REC_W-1:0]              mask        [WAITERS];
  logic    [  REC_W-1:0]              value       [WAITERS];

  logic                               free_any;
  logic    [ WAIT_W-1:0]              free_idx;

  logic    [        1:0][WAITERS-1:0] answer_req;
  logic    [        1:0][WAITERS-1:0] answer_gnt;
  logic    [        1:0][ WAIT_W-1:0] answer_idx;
  logic    [        1:0]              answer_any;
  logic    [        1:0]              answer_take;
  logic    [WAITERS-1:0]              answered;

  // ---------------------------------------------------------------------------
  // Free entries
  // ---------------------------------------------------------------------------
  always_comb begin
    free_any   = 1'b0;
    free_idx   = '0;
    free_count = '0;
    any_valid  = 1'b0;
    for (int i = WAITERS - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_any = 1'b1;
        free_idx = WAIT_W'(unsigned'(i));
      end
    end
    for (int i = 0; i < WAITERS; i++) begin
      free_count = free_count + CNT_W'(!valid[i]);
      any_valid  = any_valid || valid[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Answer arbitration, one a port a cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < WAITERS; i++) begin
        answer_req[p][i] = valid[i] && ready[i] && (port[i] == p[0]);
      end
      answer_take[p] = answer_any[p] && !(flush_done && (flush_port == p[0]));
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    eu_rr_arb #(
        .N(WAITERS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (answer_req[p]),
        .take   (answer_take[p]),
        .gnt    (answer_gnt[p]),
        .gnt_idx(answer_idx[p]),
        .any    (answer_any[p])
    );
  end

  always_comb begin
    for (int i = 0; i < WAITERS; i++) begin
      answered[i] = (answer_take[0] && answer_gnt[0][i]) || (answer_take[1] && answer_gnt[1][i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WAITERS; i++) begin
        valid[i] <= 1'b0;
        ready[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < WAITERS; i++) begin
        if (answered[i]) begin
          valid[i] <= 1'b0;
          ready[i] <= 1'b0;
        end
        if (fill && valid[i] && !ready[i] && (idx[i] == fill_idx)) begin
          ready[i] <= 1'b1;
        end
        if (alloc && free_any && (free_idx == WAIT_W'(unsigned'(i)))) begin
          valid[i] <= 1'b1;
          ready[i] <= alloc_ready;
        end
      end
    end
  end

  // A waiter keeps the update composed before it arrived and applies it to
  // the fill data, so it never sees a later operation on its block
  always_ff @(posedge clk) begin
    for (int i = 0; i < WAITERS; i++) begin
      if (fill && valid[i] && !ready[i] && (idx[i] == fill_idx)) begin
        value[i] <= (fill_data & ~mask[i]) | value[i];
        err[i]   <= fill_err && (mask[i] != ALL_FIELDS);
      end
      if (alloc && free_any && (free_idx == WAIT_W'(unsigned'(i)))) begin
        port[i]  <= alloc_port;
        id[i]    <= alloc_id;
        op[i]    <= alloc_op;
        idx[i]   <= alloc_idx;
        mask[i]  <= alloc_mask;
        value[i] <= alloc_value;
        err[i]   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        rsp_valid[p] <= answer_take[p] || (flush_done && (flush_port == p[0]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (flush_done && (flush_port == p[0])) begin
        rsp_id[p]     <= flush_id;
        rsp_op[p]     <= REC_FLUSH;
        rsp_record[p] <= '0;
        rsp_err[p]    <= 1'b0;
      end else if (answer_take[p]) begin
        rsp_id[p]     <= id[answer_idx[p]];
        rsp_op[p]     <= op[answer_idx[p]];
        rsp_record[p] <= value[answer_idx[p]];
        rsp_err[p]    <= err[answer_idx[p]];
      end
    end
  end

endmodule
