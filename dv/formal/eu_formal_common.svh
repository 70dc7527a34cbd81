// =============================================================================
// eu_formal_common.svh : reset and stall blocks shared by proof harnesses
// =============================================================================

`ifndef EU_FORMAL_COMMON_SVH
`define EU_FORMAL_COMMON_SVH

// Proof reset, started from the first cycle
`define EU_FORMAL_RESET \
  logic started; \
  eu_formal_reset u_reset ( \
      .clk    (clk), \
      .rst_n  (rst_n), \
      .started(started) \
  );

// Handshake held without a transfer, and the payload it held, a cycle late
`define EU_FORMAL_STALL(stalled, stalled_data, valid, ready, data) \
  always_ff @(posedge clk) begin \
    stalled      <= rst_n ? ((valid) & ~(ready)) : '0; \
    stalled_data <= (data); \
  end

`endif
