// =============================================================================
// eu_syn_fold.sv : XOR of rotated edge vectors into syndrome rows
// =============================================================================

module eu_syn_fold (
    input  logic [eu_code_pkg::BEAT_SLOTS-1:0][        eu_pkg::Z-1:0] rotated,
    input  logic [eu_code_pkg::BEAT_SLOTS-1:0][eu_pkg::BASE_ROWS-1:0] row_sel,
    output logic [      eu_pkg::BASE_ROWS-1:0][        eu_pkg::Z-1:0] delta
);

  always_comb begin
    for (int r = 0; r < eu_pkg::BASE_ROWS; r++) begin
      delta[r] = '0;
      for (int e = 0; e < eu_code_pkg::BEAT_SLOTS; e++) begin
        if (eu_edge_pkg::SLOT_ROWS[e][r]) begin
          delta[r] = delta[r] ^ (row_sel[e][r] ? rotated[e] : '0);
        end
      end
    end
  end

endmodule
