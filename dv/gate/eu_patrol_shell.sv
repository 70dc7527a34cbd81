// =============================================================================
// eu_patrol_shell.sv : interface ports around the eu_patrol netlist
// =============================================================================

module eu_patrol
  import eu_pkg::*;
#(
    parameter int NUM_CURSORS = 8,
    parameter int NUM_DIES    = 64
) (
    input  logic               clk,
    input  logic               rst_n,
    input  eu_patrol_cfg_t     cfg,
           eu_patrol_if.patrol seq,
           eu_rec_if.client    rec,
    output eu_patrol_evt_t     evt,
    output eu_patrol_stat_t    stat
);

  // The netlist is laid out with the default parameters only
  if ((NUM_CURSORS != 8) || (NUM_DIES != 64)) begin : g_params
    $error("eu_patrol netlist has 8 cursors and 64 dies");
  end

  eu_patrol_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .\seq.req_valid   (seq.req_valid),
      .\seq.req_ready   (seq.req_ready),
      .\seq.req_refused (seq.req_refused),
      .\seq.req_cursor  (seq.req_cursor),
      .\seq.req_die     (seq.req_die),
      .\seq.req_block   (seq.req_block),
      .\seq.req_page    (seq.req_page),
      .\seq.req_cw      (seq.req_cw),
      .\seq.rpt_valid   (seq.rpt_valid),
      .\seq.rpt_cursor  (seq.rpt_cursor),
      .\seq.rpt_result  (seq.rpt_result),
      .\seq.die_idle    (seq.die_idle),
      .\rec.req_valid   (rec.req_valid),
      .\rec.req_ready   (rec.req_ready),
      .\rec.req_op      (rec.req_op),
      .\rec.req_id      (rec.req_id),
      .\rec.req_die     (rec.req_die),
      .\rec.req_block   (rec.req_block),
      .\rec.req_record  (rec.req_record),
      .\rec.rsp_valid   (rec.rsp_valid),
      .\rec.rsp_id      (rec.rsp_id),
      .\rec.rsp_op      (rec.rsp_op),
      .\rec.rsp_record  (rec.rsp_record),
      .\rec.rsp_err     (rec.rsp_err),
      .evt              (evt),
      .stat             (stat)
  );

endmodule
