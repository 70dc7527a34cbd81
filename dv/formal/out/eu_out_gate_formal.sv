// =============================================================================
// eu_out_gate_formal.sv : eu_out_gate proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_out_gate_formal
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 4,
    parameter int PORTS    = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [PORTS-1:0]            claim_valid,
    input logic [PORTS-1:0][JOB_W-1:0] claim_job,
    input logic                        clr_valid,
    input logic [JOB_W-1:0]            clr_job
);

  localparam int ADDR_W = $clog2(NUM_JOBS);

  logic [   PORTS-1:0]             claim_won;
  logic [NUM_JOBS-1:0]             owned;
  logic [NUM_JOBS-1:0]             owned_next;
  logic [   PORTS-1:0]             claim_free;
  logic [   PORTS-1:0]             second_win;
  logic [NUM_JOBS-1:0][PORTS:0]    wins;
  logic [NUM_JOBS-1:0][PORTS:0]    claims;

  `EU_FORMAL_RESET

  eu_out_gate #(
      .NUM_JOBS(NUM_JOBS),
      .PORTS   (PORTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_valid(claim_valid),
      .claim_job  (claim_job),
      .claim_won  (claim_won),
      .clr_valid  (clr_valid),
      .clr_job    (clr_job)
  );

  // ---------------------------------------------------------------------------
  // Completion owned by each job, from its first claim to its clear
  // ---------------------------------------------------------------------------
  // Port order is the tie order, so a claim is free when neither an earlier
  // cycle nor a lower port of this cycle holds the job.
  always_comb begin
    owned_next = owned;
    if (clr_valid) begin
      owned_next[clr_job[ADDR_W-1:0]] = 1'b0;
    end
    claim_free = '0;
    second_win = '0;
    for (int port = 0; port < PORTS; port++) begin
      claim_free[port] = !owned_next[claim_job[port][ADDR_W-1:0]];
      second_win[port] = claim_won[port] && !claim_free[port];
      if (claim_valid[port]) begin
        owned_next[claim_job[port][ADDR_W-1:0]] = 1'b1;
      end
    end
  end

  // Claims and wins of each job since its last clear, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned  <= '0;
      claims <= '0;
      wins   <= '0;
    end else begin
      owned <= owned_next;
      for (int job = 0; job < NUM_JOBS; job++) begin
        logic [PORTS:0] claim_sum;
        logic [PORTS:0] win_sum;
        claim_sum = (clr_valid && int'(clr_job[ADDR_W-1:0]) == job) ? '0 : claims[job];
        win_sum   = (clr_valid && int'(clr_job[ADDR_W-1:0]) == job) ? '0 : wins[job];
        for (int port = 0; port < PORTS; port++) begin
          if (claim_valid[port] && int'(claim_job[port][ADDR_W-1:0]) == job) begin
            claim_sum = (claim_sum == '1) ? claim_sum : claim_sum + 1'b1;
            win_sum   = win_sum + (PORTS+1)'(claim_won[port]);
          end
        end
        claims[job] <= claim_sum;
        wins[job]   <= (win_sum > (PORTS+1)'(1)) ? (PORTS+1)'(2) : win_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_won_claimed : assert ((claim_won & ~claim_valid) == '0);
      a_first_wins : assert (claim_won == (claim_valid & claim_free));
      a_no_second_win : assert (second_win == '0);
      a_bits_model : assert (u_dut.completed == owned);
    end
  end

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job
    always_comb begin
      if (started && rst_n) begin
        a_one_completion : assert (int'(wins[job]) == int'(claims[job] != '0));
        a_owned_claimed : assert (owned[job] == (claims[job] != '0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_tie : cover (claim_valid == '1 && claim_job[0] == claim_job[PORTS-1] &&
                     claim_won[0] && !claim_won[PORTS-1]);
      c_dropped : cover (claim_valid[1] && !claim_won[1] && !claim_valid[0]);
      c_clear_claim : cover (clr_valid && claim_valid[2] && claim_won[2] &&
                             clr_job[ADDR_W-1:0] == claim_job[2][ADDR_W-1:0] &&
                             owned[clr_job[ADDR_W-1:0]]);
      c_all_owned : cover (owned == '1 && claims[0] > 2);
    end
  end

endmodule
