// =============================================================================
// eu_out_gate.sv : completion gate, one completed bit a job
// =============================================================================

module eu_out_gate
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int PORTS    = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [PORTS-1:0]            claim_valid,
    input  logic [PORTS-1:0][JOB_W-1:0] claim_job,
    output logic [PORTS-1:0]            claim_won,
    input  logic                        clr_valid,
    // The small build uses only the low bits of job numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [JOB_W-1:0]            clr_job
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ADDR_W = $clog2(NUM_JOBS);

  logic [NUM_JOBS-1:0] completed;
  logic [NUM_JOBS-1:0] cleared;
  logic [NUM_JOBS-1:0] claimed;
  logic [   PORTS-1:0] job_free;
  logic [   PORTS-1:0] lower_same;

  // A clear takes effect ahead of claims in the same cycle
  always_comb begin
    cleared = '0;
    if (clr_valid) begin
      cleared[clr_job[ADDR_W-1:0]] = 1'b1;
    end
  end

  // The clear job arrives late, so it meets each claim in a compare next to
  // the win term instead of going through the completed-bit lookup.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      job_free[port] = !completed[claim_job[port][ADDR_W-1:0]] ||
          (clr_valid && (clr_job[ADDR_W-1:0] == claim_job[port][ADDR_W-1:0]));
    end
  end

  // Lower ports win a same-cycle tie on one job
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      lower_same[port] = 1'b0;
      for (int lower = 0; lower < port; lower++) begin
        if (claim_valid[lower] &&
            (claim_job[lower][ADDR_W-1:0] == claim_job[port][ADDR_W-1:0])) begin
          lower_same[port] = 1'b1;
        end
      end
    end
  end

  assign claim_won = claim_valid & job_free & ~lower_same;

  always_comb begin
    claimed = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (claim_won[port]) begin
        claimed[claim_job[port][ADDR_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completed <= '0;
    end else begin
      completed <= (completed & ~cleared) | claimed;
    end
  end

endmodule
