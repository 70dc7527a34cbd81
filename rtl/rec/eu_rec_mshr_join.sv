// =============================================================================
// eu_rec_mshr_join.sv : write-backs that must be read again
// =============================================================================

module eu_rec_mshr_join #(
    parameter int MSHRS = 16,
    parameter int IDX_W = $clog2(MSHRS),
    parameter int ID_W  = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [MSHRS-1:0][2:0] state,
    input  logic                  merge,
    input  logic [IDX_W-1:0]      merge_idx,
    input  logic                  b_valid,
    input  logic [ ID_W-1:0]      b_id,
    output logic [MSHRS-1:0]      rereads
);

  localparam logic [2:0] WB_REQ = 3'd5;
  localparam logic [2:0] WB_WAIT = 3'd6;

  logic [MSHRS-1:0] joined;
  logic [MSHRS-1:0] joins;

  // A merge in the cycle of the B response still counts
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      joins[i]   = merge && int'(merge_idx) == i && (state[i] == WB_REQ || state[i] == WB_WAIT);
      rereads[i] = b_valid && int'(b_id) == i && (joined[i] || joins[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      joined <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (state[i] != WB_REQ && state[i] != WB_WAIT) begin
          joined[i] <= 1'b0;
        end else if (joins[i]) begin
          joined[i] <= 1'b1;
        end
      end
    end
  end

endmodule
