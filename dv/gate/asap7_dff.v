// =============================================================================
// asap7_dff.v : two-state ASAP7 flop models for netlist runs
// =============================================================================

// UDP tables are not taken by the two-state build, so the flop kinds of the
// netlists are modelled here. Verilator gives their initial state from
// --x-initial. Icarus has no such option, so with EU_GATE_RANDOM every flop
// draws its first value from the seed of eu_gate_seed (plusarg EU_SEED). The
// draw waits for #0 so that the seed is read after it is set.
//
// Icarus compares every edge event with the others on the same net, which
// is quadratic or worse in the flop count (40,000 flops on one clock take
// 269 s to compile, 220,000 would take hours). Each flop therefore waits on a
// buffered copy of its clock in the Icarus run. Every flop sees the edge in
// the same delta cycle and updates by a nonblocking assignment, so no race
// is added.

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
  wire clock;

  buf (clock, CLK);
  initial #0 Q = $random(eu_gate_seed.seed);
  always @(posedge clock) Q <= D;
`else
  always @(posedge CLK) Q <= D;
`endif
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  wire clock;

  buf (clock, CLK);
  initial #0 QN = $random(eu_gate_seed.seed);
  always @(posedge clock) QN <= ~D;
`else
  always @(posedge CLK) QN <= ~D;
`endif
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  wire clock;

  buf (clock, CLK);
  initial #0 QN = $random(eu_gate_seed.seed);
  always @(posedge clock) QN <= ~D;
`else
  always @(posedge CLK) QN <= ~D;
`endif
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
`ifdef EU_GATE_RANDOM
  wire clock;

  buf (clock, CLK);
  initial #0 QN = $random(eu_gate_seed.seed);
  always @(posedge clock) QN <= ~D;
`else
  always @(posedge CLK) QN <= ~D;
`endif
endmodule
