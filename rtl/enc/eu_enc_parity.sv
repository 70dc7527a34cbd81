// =============================================================================
// eu_enc_parity.sv : dual-diagonal parity columns from lambda
// =============================================================================

module eu_enc_parity
  import eu_pkg::*;
(
    input  logic [BASE_ROWS-1:0][Z-1:0] lambda,
    output logic [BASE_ROWS-1:0][Z-1:0] parity
);

  localparam int ROWS = BASE_ROWS;
  localparam int MID_ROW = eu_code_pkg::P0_MID_ROW;
  localparam int SHIFT = eu_code_pkg::P0_SHIFT;

  logic [ROWS-1:0][Z-1:0] prefix;
  logic [   Z-1:0]        first_parity;
  logic [   Z-1:0]        first_rotated;

  // Prefix XOR of lambda rows, log depth
  always_comb begin
    prefix = lambda;
    for (int span = 1; span < ROWS; span = span * 2) begin
      for (int row = ROWS - 1; row >= span; row--) begin
        prefix[row] = prefix[row] ^ prefix[row-span];
      end
    end
  end

  // Column 129 is the XOR of every lambda row
  assign first_parity = prefix[ROWS-1];

  always_comb begin
    for (int lane = 0; lane < Z; lane++) begin
      first_rotated[lane] = first_parity[(lane+SHIFT)%Z];
    end
  end

  // Staircase columns 130 to 144
  always_comb begin
    parity[0] = first_parity;
    for (int row = 0; row < ROWS - 1; row++) begin
      parity[row+1] = prefix[row] ^ first_rotated ^ ((row >= MID_ROW) ? first_parity : '0);
    end
  end

endmodule
