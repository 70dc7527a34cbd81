// =============================================================================
// eu_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module eu_rr_arb #(
    parameter int N = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [                              N-1:0] req,
    input  logic                                       take,
    output logic [                              N-1:0] gnt,
    output logic [($clog2(N) > 0 ? $clog2(N) : 1)-1:0] gnt_idx,
    output logic                                       any
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);

  logic [IDX_W-1:0] ptr;
  logic [    N-1:0] high_mask;
  logic [    N-1:0] high_req;
  logic [    N-1:0] pick;

  // Requesters at or above the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      high_mask[i] = (i >= int'(ptr));
    end
  end

  assign high_req = req & high_mask;
  assign pick     = (high_req != '0) ? high_req : req;
  assign gnt      = pick & (~pick + 1'b1);
  assign any      = (req != '0);

  // Grant index
  always_comb begin
    gnt_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | IDX_W'(unsigned'(i));
      end
    end
  end

  // Priority moves past the served requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr <= '0;
    end else if (take && any) begin
      ptr <= (gnt_idx == LAST_IDX) ? '0 : gnt_idx + 1'b1;
    end
  end

endmodule
