// =============================================================================
// eu_seq_sweep_formal.sv : eu_seq deadline sweep interval harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_seq_sweep_formal
  import eu_pkg::*;
  import eu_seq_pkg::*;
#(
    parameter int NUM_JOBS = 4,
    parameter int NUM_DIES = 2,
    parameter int NUM_ACC  = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input eu_seq_cfg_t                  cfg,
    input logic        [DEADLINE_W-1:0] time_us,
    input logic                         req_valid,
    input eu_req_t                      req,
    input logic                         desc_ready,
    input logic                         die_credit_valid,
    input logic        [     DIE_W-1:0] die_credit_die,
    input logic                         llr_release
);

  logic         req_ready;
  logic         desc_valid;
  eu_desc_t     desc;
  eu_seq_evt_t  evt;
  eu_seq_stat_t stat;
  logic [JOB_W-1:0] last_ptr;
  logic [      2:0] sweep_gap;

  eu_ctx_if ctx ();
  eu_verdict_if verdict ();
  eu_arrival_if arrival ();
  eu_slot_rel_if rel ();
  eu_dispatch_if bf_dispatch ();
  eu_ms_dispatch_if ms_dispatch ();
  eu_note_if note ();
  eu_status_req_if status_req ();
  eu_gate_clr_if gate_clr ();
  eu_rec_if rec ();
  eu_rebuild_if rebuild ();
  eu_member_if member ();
  eu_patrol_if patrol ();

  `EU_FORMAL_RESET

  // Unit links are left undriven, so every one of them is a free input
  eu_seq #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_ACC (NUM_ACC)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .time_us         (time_us),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc            (desc),
      .die_credit_valid(die_credit_valid),
      .die_credit_die  (die_credit_die),
      .ctx             (ctx),
      .verdict         (verdict),
      .arrival         (arrival),
      .rel             (rel),
      .bf_dispatch     (bf_dispatch),
      .ms_dispatch     (ms_dispatch),
      .llr_release     (llr_release),
      .note            (note),
      .status_req      (status_req),
      .gate_clr        (gate_clr),
      .rec             (rec),
      .rebuild         (rebuild),
      .member          (member),
      .patrol          (patrol),
      .evt             (evt),
      .stat            (stat)
  );

  // ---------------------------------------------------------------------------
  // Cycles since the sweep pointer last moved, while the end queue had room
  // ---------------------------------------------------------------------------
  // Reset counts as a move, so the first four cycles are held to the bound
  // as well, because the free sweep flags may ask for job 0 at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_ptr  <= '1;
      sweep_gap <= '0;
    end else begin
      last_ptr <= u_dut.sweep_ptr;
      if (u_dut.sweep_ptr != last_ptr || !u_dut.end_space) begin
        sweep_gap <= '0;
      end else if (sweep_gap != '1) begin
        sweep_gap <= sweep_gap + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_sweep_share : assert (sweep_gap < 3'd4);
      a_hold_bound : assert (int'(u_dut.u_arb.sweep_hold) <= SWEEP_HOLD);
      a_forced :
      assert (!(int'(u_dut.u_arb.sweep_hold) == SWEEP_HOLD && u_dut.u_arb.sweep_want && u_dut.end_space) ||
              u_dut.take_sweep);
      a_ptr_range : assert (int'(u_dut.sweep_ptr) < NUM_JOBS);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_longest_gap : cover (sweep_gap == 3'd3 && u_dut.end_space);
      c_forced_ahead : cover (u_dut.u_arb.sweep_force && u_dut.u_arb.head_busy);
      c_wrap : cover (u_dut.sweep_ptr == '0 && last_ptr == JOB_W'(NUM_JOBS - 1) && sweep_gap == 3'd2);
    end
  end

endmodule
