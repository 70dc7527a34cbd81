// =============================================================================
// tb_gate_patrol.sv : eu_patrol netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_patrol;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int PASS_CYCLES = 10;
  localparam int RESULT_DELAY = 6;
  localparam int REFUSE_EVERY = 5;
  localparam int LIST_LENGTH = 3;
  localparam int CW_PER_PAGE = 1 << CWI_W;
  localparam int CW_PER_BLOCK = 2 * CW_PER_PAGE;
  localparam int WATCHDOG = 2_000;

  `include "eu_gate_unit.svh"

  // Sized constants, because Icarus drops a cast whose width is an expression
  localparam logic [LIST_IDX_W:0] LIST_LENGTH_C = LIST_LENGTH;
  localparam logic [PAGE_W:0] PASS_PAGES_C = CW_PER_BLOCK / CW_PER_PAGE;

  // Positions of LENGTH and PAGES in the configuration, below START and STOP
  localparam int LENGTH_MSB = $bits(eu_patrol_cfg_t) - 3;
  localparam int PAGES_MSB = LENGTH_MSB - (LIST_IDX_W + 1);

  // Blocks of the second pass, and the codeword of each that reads with
  // errors. Functions stand in for array parameters, which Icarus lacks.
  function automatic logic [DIE_W-1:0] pass_die(input int i);
    return (i == 1) ? DIE_W'(40) : DIE_W'(3);
  endfunction

  function automatic logic [BLOCK_W-1:0] pass_block(input int i);
    case (i)
      0:       return BLOCK_W'(17);
      1:       return BLOCK_W'(2_049);
      default: return BLOCK_W'(900);
    endcase
  endfunction

  function automatic int error_cw(input int i);
    case (i)
      0:       return 5;
      1:       return -1;
      default: return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_patrol_cfg_t                 cfg;
  eu_patrol_evt_t                 evt;
  eu_patrol_stat_t                stat;

  logic                           seq_req_valid;
  logic                           seq_req_ready;
  logic                           seq_req_refused;
  logic            [CURSOR_W-1:0] seq_req_cursor;
  logic            [   DIE_W-1:0] seq_req_die;
  logic            [ BLOCK_W-1:0] seq_req_block;
  logic            [  PAGE_W-1:0] seq_req_page;
  logic            [   CWI_W-1:0] seq_req_cw;
  logic                           seq_rpt_valid;
  logic            [CURSOR_W-1:0] seq_rpt_cursor;
  patrol_result_e                 seq_rpt_result;
  logic            [MAX_DIES-1:0] seq_die_idle;

  logic                           rec_req_valid;
  logic                           rec_req_ready;
  rec_op_e                        rec_req_op;
  logic            [   JOB_W-1:0] rec_req_id;
  logic            [   DIE_W-1:0] rec_req_die;
  logic            [ BLOCK_W-1:0] rec_req_block;
  eu_record_t                     rec_req_record;
  logic                           rec_rsp_valid;
  logic            [   JOB_W-1:0] rec_rsp_id;
  rec_op_e                        rec_rsp_op;
  eu_record_t                     rec_rsp_record;
  logic                           rec_rsp_err;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_patrol u_patrol (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .\seq.req_valid   (seq_req_valid),
      .\seq.req_ready   (seq_req_ready),
      .\seq.req_refused (seq_req_refused),
      .\seq.req_cursor  (seq_req_cursor),
      .\seq.req_die     (seq_req_die),
      .\seq.req_block   (seq_req_block),
      .\seq.req_page    (seq_req_page),
      .\seq.req_cw      (seq_req_cw),
      .\seq.rpt_valid   (seq_rpt_valid),
      .\seq.rpt_cursor  (seq_rpt_cursor),
      .\seq.rpt_result  (seq_rpt_result),
      .\seq.die_idle    (seq_die_idle),
      .\rec.req_valid   (rec_req_valid),
      .\rec.req_ready   (rec_req_ready),
      .\rec.req_op      (rec_req_op),
      .\rec.req_id      (rec_req_id),
      .\rec.req_die     (rec_req_die),
      .\rec.req_block   (rec_req_block),
      .\rec.req_record  (rec_req_record),
      .\rec.rsp_valid   (rec_rsp_valid),
      .\rec.rsp_id      (rec_rsp_id),
      .\rec.rsp_op      (rec_rsp_op),
      .\rec.rsp_record  (rec_rsp_record),
      .\rec.rsp_err     (rec_rsp_err),
      .evt              (evt),
      .stat             (stat)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Every control and status output, and the request fields while valid
  task automatic check_known(input string phase);
    check_x(!$isunknown(seq_req_valid), {phase, ": seq.req_valid unknown"});
    check_x(!$isunknown(rec_req_valid), {phase, ": rec.req_valid unknown"});
    check_x(!$isunknown(evt), $sformatf("%s: evt %b", phase, evt));
    check_x(!$isunknown(stat), $sformatf("%s: stat %b", phase, stat));
    if (seq_req_valid === 1'b1) begin
      check_x(!$isunknown(seq_req_cursor) && !$isunknown(seq_req_die) && !$isunknown(seq_req_block
            ) && !$isunknown(seq_req_page) && !$isunknown(seq_req_cw), {
            phase, ": patrol request fields unknown"});
    end
    if (rec_req_valid === 1'b1) begin
      check_x(!$isunknown(rec_req_op) && !$isunknown(rec_req_id) && !$isunknown(rec_req_die
            ) && !$isunknown(rec_req_block) && !$isunknown(rec_req_record), {
            phase, ": record request fields unknown"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output watch
  // ---------------------------------------------------------------------------
  bit empty_pass;
  int evt_reads;
  int evt_blocks;
  int evt_passes;

  // Outputs are sampled at the falling edge, clear of the flop updates
  always @(negedge clk) begin
    if (watch) begin
      if (empty_pass) begin
        check((seq_req_valid === 1'b0) && (rec_req_valid === 1'b0), "request in an empty pass");
      end
      evt_reads  = evt_reads + int'(evt.read === 1'b1);
      evt_blocks = evt_blocks + int'(evt.block_done === 1'b1);
      evt_passes = evt_passes + int'(evt.pass_done === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and record models
  // ---------------------------------------------------------------------------
  // One read at a time is taken and answered RESULT_DELAY cycles later, and
  // every REFUSE_EVERY-th handshake is a refusal. The
  // model drives at the falling edge, so a take seen there happens at the next
  // rising edge.
  int                            reads;
  int                            refusals;
  int                            handshakes;
  int                            records;
  int                            pending;
  int                            due;
  logic           [CURSOR_W-1:0] pending_cursor;
  patrol_result_e                pending_result;
  int                            cw_seen        [LIST_LENGTH];
  int                            record_count   [LIST_LENGTH];

  function automatic int block_of(input logic [DIE_W-1:0] die, input logic [BLOCK_W-1:0] block);
    for (int i = 0; i < LIST_LENGTH; i++) begin
      if ((pass_die(i) == die) && (pass_block(i) == block)) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    if (!empty_pass && watch) begin
      seq_rpt_valid   = 1'b0;
      seq_req_ready   = (pending == 0);
      seq_req_refused = (handshakes % REFUSE_EVERY) == REFUSE_EVERY - 1;
      if ((seq_req_valid === 1'b1) && (seq_req_ready === 1'b1) && seq_req_refused) begin
        handshakes = handshakes + 1;
        refusals   = refusals + 1;
      end else if ((seq_req_valid === 1'b1) && (seq_req_ready === 1'b1)) begin
        int b;
        int cw;
        b  = block_of(seq_req_die, seq_req_block);
        cw = int'({seq_req_page, seq_req_cw});
        check(b >= 0, $sformatf("read of die %0d block %0d", seq_req_die, seq_req_block));
        if (b >= 0) begin
          check(cw == cw_seen[b], $sformatf(
                "block %0d codeword %0d, expected %0d", b, cw, cw_seen[b]));
          cw_seen[b] = cw_seen[b] + 1;
        end
        reads          = reads + 1;
        pending        = 1;
        due            = cycle + RESULT_DELAY;
        pending_cursor = seq_req_cursor;
        pending_result = ((b >= 0) && (cw == error_cw(b))) ? PATROL_ERRORS : PATROL_CLEAN;
        handshakes     = handshakes + 1;
      end
      if ((pending != 0) && (cycle >= due)) begin
        seq_rpt_valid  = 1'b1;
        seq_rpt_cursor = pending_cursor;
        seq_rpt_result = pending_result;
        pending        = 0;
      end
      if ((rec_req_valid === 1'b1) && (rec_req_ready === 1'b1)) begin
        int b;
        b = block_of(rec_req_die, rec_req_block);
        check(b >= 0, $sformatf("record write of die %0d block %0d", rec_req_die, rec_req_block));
        if (b >= 0) begin
          record_count[b] = int'(rec_req_record.error_pages);
          check(cw_seen[b] == CW_PER_BLOCK, $sformatf(
                "block %0d written after %0d codewords", b, cw_seen[b]));
        end
        records = records + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    cfg             = 'x;
    seq_req_ready   = 1'bx;
    seq_req_refused = 1'bx;
    seq_rpt_valid   = 1'bx;
    seq_rpt_cursor  = 'x;
    seq_rpt_result  = patrol_result_e'('x);
    seq_die_idle    = 'x;
    rec_req_ready   = 1'bx;
    rec_rsp_valid   = 1'bx;
    rec_rsp_id      = 'x;
    rec_rsp_op      = rec_op_e'('x);
    rec_rsp_record  = 'x;
    rec_rsp_err     = 1'bx;
  endtask

  task automatic drive_reset();
    cfg             <= '0;
    seq_req_ready   <= 1'b0;
    seq_req_refused <= 1'b0;
    seq_rpt_valid   <= 1'b0;
    seq_rpt_cursor  <= '0;
    seq_rpt_result  <= PATROL_CLEAN;
    seq_die_idle    <= '0;
    rec_req_ready   <= 1'b0;
    rec_rsp_valid   <= 1'b0;
    rec_rsp_id      <= '0;
    rec_rsp_op      <= REC_LOOKUP;
    rec_rsp_record  <= '0;
    rec_rsp_err     <= 1'b0;
  endtask

  task automatic check_idle();
    check((seq_req_valid === 1'b0) && (rec_req_valid === 1'b0), "request after reset");
    check(evt === '0, $sformatf("event %b after reset", evt));
    check((stat.busy === 1'b0) && (stat.passes === '0), $sformatf("stat %h after reset", stat));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    evt_reads  = 0;
    evt_blocks = 0;
    evt_passes = 0;
    empty_pass = 1'b1;
    reads      = 0;
    refusals   = 0;
    handshakes = 0;
    records    = 0;
    pending    = 0;
    due        = 0;
    for (int i = 0; i < LIST_LENGTH; i++) begin
      cw_seen[i]      = 0;
      record_count[i] = -1;
    end

    reset();
    idle_after_reset();

    // A pass over an empty list ends at once and counts
    watch = 1'b1;
    seq_die_idle  <= '1;
    seq_req_ready <= 1'b1;
    rec_req_ready <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    repeat (PASS_CYCLES) @(posedge clk);
    check(stat.busy === 1'b0, "empty pass still busy");
    check(stat.passes === 16'd1, $sformatf("passes %0d after one pass", stat.passes));
    check(stat.next === '0, $sformatf("next %0d after an empty pass", stat.next));
    check(evt_passes == 1, $sformatf("%0d pass events", evt_passes));
    check((evt_reads == 0) && (evt_blocks == 0), $sformatf(
          "%0d read and %0d block events in an empty pass", evt_reads, evt_blocks));

    // A pass over three blocks of two pages, two of them on one die
    empty_pass = 1'b0;
    // Icarus clears the upper fields on a write into the packed list, so
    // LENGTH and PAGES are written after it, by position. The list takes
    // constant indices only.
    @(negedge clk);
    cfg.list[0] = {pass_die(0), pass_block(0)};
    cfg.list[1] = {pass_die(1), pass_block(1)};
    cfg.list[2] = {pass_die(2), pass_block(2)};
    cfg[LENGTH_MSB-:LIST_IDX_W+1] = LIST_LENGTH_C;
    cfg[PAGES_MSB-:PAGE_W+1] = PASS_PAGES_C;
    @(posedge clk);
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    @(posedge clk);
    while (stat.busy === 1'b1) begin
      @(posedge clk);
    end
    repeat (PASS_CYCLES) @(posedge clk);
    check(stat.busy === 1'b0, "pass still busy");
    check(stat.passes === 16'd2, $sformatf("passes %0d after two passes", stat.passes));
    check(stat.next === LIST_LENGTH_C, $sformatf("next %0d after the pass", stat.next));
    check(reads == LIST_LENGTH * CW_PER_BLOCK, $sformatf("%0d reads", reads));
    check(evt_reads == reads, $sformatf("%0d read events for %0d reads", evt_reads, reads));
    check(refusals > 0, "no request refused");
    check(records == LIST_LENGTH, $sformatf("%0d record writes", records));
    check(evt_blocks == LIST_LENGTH, $sformatf("%0d block events", evt_blocks));
    check(evt_passes == 2, $sformatf("%0d pass events", evt_passes));
    for (int i = 0; i < LIST_LENGTH; i++) begin
      check(record_count[i] == ((error_cw(i) >= 0) ? 1 : 0), $sformatf(
            "block %0d error pages %0d", i, record_count[i]));
    end

    finish_bench();
  end

endmodule
