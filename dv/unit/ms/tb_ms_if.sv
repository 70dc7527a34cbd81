// =============================================================================
// tb_ms_if.sv : clock, reset and configuration of the eu_ms bench
// =============================================================================

// The bench class drives these signals through a virtual interface, which lint cannot see
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface tb_ms_clk_if (
    input logic clk
);
  import eu_pkg::*;

  logic                      rst_n;
  eu_ms_cfg_t                cfg;
  logic       [MAX_JOBS-1:0] ended;
  longint                    cycle;

  // Schedule figures of the decodes, from the bench monitor
  int                        stats_checked;
  int                        stats_failed;
  int                        two_pending;
  int                        forwarded;
  int                        ends_zero;
  int                        ends_limit;
  int                        ends_ended;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
