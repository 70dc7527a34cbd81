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
  logic [NUM_JOBS-1:0] seen;
  logic [NUM_JOBS-1:0] claimed;

  // A clear takes effect ahead of claims in the same cycle
  always_comb begin
    seen = completed;
    if (clr_valid) begin
      seen[clr_job[ADDR_W-1:0]] = 1'b0;
    end
  end

  // Lower ports win a same-cycle tie on one job
  always_comb begin
    claimed = '0;
    for (int port = 0; port < PORTS; port++) begin
      claim_won[port] = claim_valid[port] && !seen[claim_job[port][ADDR_W-1:0]] &&
          !claimed[claim_job[port][ADDR_W-1:0]];
      if (claim_won[port]) begin
        claimed[claim_job[port][ADDR_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completed <= '0;
    end else begin
      completed <= seen | claimed;
    end
  end

endmodule
