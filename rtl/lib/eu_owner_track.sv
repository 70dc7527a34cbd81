// =============================================================================
// eu_owner_track.sv : owner of a link from selection to release
// =============================================================================

module eu_owner_track #(
    parameter int IDX_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             any,
    input  logic             release_now,
    input  logic [IDX_W-1:0] sel_idx,
    output logic             owning,
    output logic [IDX_W-1:0] owner
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owning <= 1'b0;
      owner  <= '0;
    end else if (owning) begin
      if (release_now) begin
        owning <= 1'b0;
      end
    end else if (any && !release_now) begin
      owning <= 1'b1;
      owner  <= sel_idx;
    end
  end

endmodule
