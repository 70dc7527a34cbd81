// =============================================================================
// eu_seq_rebuild.sv : pending rebuild parents and request register
// =============================================================================

module eu_seq_rebuild
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 256
) (
    input logic clk,
    input logic rst_n,

    // Host request fields, written at admission
    input logic                      info_we,
    // The small build uses only the low bits of job numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [JOB_W-1:0] info_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input rebuild_info_t             info,

    // Jobs entering the Rebuild rung
    input  logic                          push_valid,
    input  logic [             JOB_W-1:0] push_job,
    output logic                          push_ready,
    output logic [$clog2(NUM_JOBS+1)-1:0] pending,

    // Requests to eu_xor
    output logic                      req_valid,
    input  logic                      req_ready,
    output logic          [JOB_W-1:0] req_job,
    output rebuild_info_t             req_info
);

  localparam int JOB_IDX_W = $clog2(NUM_JOBS);

  logic             head_valid;
  logic [JOB_W-1:0] head_job;
  logic             pop;
  logic             stall;

  // One entry a job, so a job reaching the Rebuild rung never waits
  eu_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_JOBS)
  ) u_pending_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_job),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_job),
      .count    (pending)
  );

  // ---------------------------------------------------------------------------
  // Request fields
  // ---------------------------------------------------------------------------
  // A pending job holds its entry, so the admission write never meets the
  // read of the same job. A macro read output is valid for one cycle only, so
  // a stalled request reads its own entry again every cycle.
  assign pop   = head_valid && (!req_valid || req_ready);
  assign stall = req_valid && !req_ready;

  eu_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(rebuild_info_t))
  ) u_info (
      .clk  (clk),
      .re   (pop || stall),
      .raddr(stall ? req_job[JOB_IDX_W-1:0] : head_job[JOB_IDX_W-1:0]),
      .rdata(req_info),
      .we   (info_we),
      .waddr(info_job[JOB_IDX_W-1:0]),
      .wdata(info)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_job   <= '0;
    end else if (pop) begin
      req_valid <= 1'b1;
      req_job   <= head_job;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

endmodule
