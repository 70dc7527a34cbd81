// =============================================================================
// asap7_dff.v : two-state ASAP7 flop models for netlist runs
// =============================================================================

// UDP tables are not taken by the two-state build, so the flop kinds of the
// netlists are modelled here. Verilator gives their initial state from
// --x-initial. Icarus has no such option, so with EU_GATE_RANDOM every flop
// draws its first value from the seed of eu_gate_seed (plusarg EU_SEED). The
// draw waits for #0 so that the seed is read after it is set.

// -----------------------------------------------------------------------------
// Seed
// -----------------------------------------------------------------------------
`ifdef EU_GATE_RANDOM
module eu_gate_seed;
  integer seed;
  initial if (!$value$plusargs("EU_SEED=%d", seed)) seed = 1;
endmodule
`endif

// -----------------------------------------------------------------------------
// Flops
// -----------------------------------------------------------------------------
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  initial #0 Q = $random(eu_gate_seed.seed);
`endif
  always @(posedge CLK) Q <= D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  initial #0 QN = $random(eu_gate_seed.seed);
`endif
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  initial #0 QN = $random(eu_gate_seed.seed);
`endif
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  initial #0 QN = $random(eu_gate_seed.seed);
`endif
  always @(posedge CLK) QN <= ~D;
endmodule
