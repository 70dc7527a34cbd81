// =============================================================================
// eu_ingress_held.sv : slots bound and not yet freed
// =============================================================================

module eu_ingress_held
  import eu_pkg::*;
#(
    parameter int HARD_SLOTS = 64,
    parameter int FREES      = 5
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              bind_valid,
    input  logic                              bind_ok,
    input  logic [    SLOT_W-1:0]             bind_slot,
    input  logic [     FREES-1:0]             free,
    input  logic [     FREES-1:0][SLOT_W-1:0] free_slot,
    output logic [HARD_SLOTS-1:0]             held
);

  logic [HARD_SLOTS-1:0] bound;
  logic [HARD_SLOTS-1:0] released;

  always_comb begin
    bound    = '0;
    released = '0;
    for (int s = 0; s < HARD_SLOTS; s++) begin
      bound[s] = bind_valid && bind_ok && (int'(bind_slot) == s);
      for (int f = 0; f < FREES; f++) begin
        released[s] = released[s] || (free[f] && (int'(free_slot[f]) == s));
      end
    end
  end

  // A plane that fails in its first beat is bound and freed in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= (held | bound) & ~released;
    end
  end

endmodule
