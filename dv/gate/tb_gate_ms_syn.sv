// =============================================================================
// tb_gate_ms_syn.sv : eu_ms_syn netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_ms_syn;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int SETTLE_CYCLES = 12;
  localparam int WATCHDOG = 4_000;

  `include "eu_gate_unit.svh"

  `include "eu_gate_ms.svh"

  // Update stream, replayed to cancel itself
  localparam int STREAM_LEN = 6;

  // Channel bit set in the single-error codeword
  localparam int ERROR_BEAT = 5;
  localparam int ERROR_LANE = 3;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  // The other rows are flat, because Icarus mishandles a variable index into
  // a multi-dimensional packed array
  logic                            load_valid;
  logic                            load_first;
  logic   [        BEAT_IDX_W-1:0] load_beat;
  logic   [            BEAT_W-1:0] load_hard;
  logic                            upd_valid;
  logic   [           LAYER_W-1:0] upd_row;
  logic   [        OTHER_ROWS-1:0] upd_other_valid;
  logic   [OTHER_ROWS*LAYER_W-1:0] upd_other_row;
  logic   [OTHER_ROWS*SHIFT_W-1:0] upd_other_shift;
  logic   [                 Z-1:0] upd_delta;
  logic                            upd_check;
  logic                            check_valid;
  logic                            check_zero;

  // ---------------------------------------------------------------------------
  // Synthesis netlist
  // ---------------------------------------------------------------------------
  eu_ms_syn u_syn (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid),
      .load_first     (load_first),
      .load_beat      (load_beat),
      .load_hard      (load_hard),
      .upd_valid      (upd_valid),
      .upd_row        (upd_row),
      .upd_other_valid(upd_other_valid),
      .upd_other_row  (upd_other_row),
      .upd_other_shift(upd_other_shift),
      .upd_delta      (upd_delta),
      .upd_check      (upd_check),
      .check_valid    (check_valid),
      .check_zero     (check_zero)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check_known(input string phase);
    check_x(!$isunknown(check_valid), $sformatf("%s: check_valid %b", phase, check_valid));
    if (check_valid === 1'b1) begin
      check_x(!$isunknown(check_zero), $sformatf("%s: check_zero %b", phase, check_zero));
    end
  endtask

  // Decision changes of update u of the stream
  function automatic logic [Z-1:0] stream_delta(input int u);
    logic [Z-1:0] data;
    for (int w = 0; w < Z; w += 32) begin
      data[w+:32] = mix({8'(u), 8'(w / 32), 16'h5A3C});
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Zero test watch
  // ---------------------------------------------------------------------------
  localparam int MAX_RESULTS = 16;

  int   results;
  logic zero_of [MAX_RESULTS];

  always @(negedge clk) begin
    if (watch) begin
      if (check_valid === 1'b1) begin
        if (results < MAX_RESULTS) begin
          zero_of[results] = check_zero;
        end
        results = results + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Channel decisions of a codeword, all zero or with one bit set, one beat a
  // cycle as eu_ms takes them from the LLR link
  task automatic load(input bit with_error);
    for (int b = 0; b < CW_BEATS; b++) begin
      @(negedge clk);
      load_valid = 1'b1;
      load_first = (b == 0);
      load_beat  = BEAT_IDX_W'(b);
      load_hard  = '0;
      if (with_error && (b == ERROR_BEAT)) begin
        load_hard[ERROR_LANE] = 1'b1;
      end
    end
    @(negedge clk);
    load_valid = 1'b0;
    load_first = 1'b0;
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  task automatic idle_update();
    upd_valid       = 1'b0;
    upd_row         = '0;
    upd_other_valid = '0;
    upd_other_row   = '0;
    upd_other_shift = '0;
    upd_delta       = '0;
    upd_check       = 1'b0;
  endtask

  // A zero test alone, as the last write of an iteration with no change
  task automatic zero_test();
    @(negedge clk);
    idle_update();
    upd_valid = 1'b1;
    upd_check = 1'b1;
    @(negedge clk);
    idle_update();
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // Writes on consecutive cycles over several rows, with the zero test on the
  // last. The check flag is also raised on a cycle without a write, as the
  // write engine leaves it while it waits for a token, and must be ignored.
  task automatic update_stream();
    for (int u = 0; u < STREAM_LEN; u++) begin
      @(negedge clk);
      upd_valid = 1'b1;
      upd_row   = LAYER_W'((5 * u + 3) % BASE_ROWS);
      upd_delta = stream_delta(u);
      upd_check = (u == STREAM_LEN - 1);
      for (int o = 0; o < OTHER_ROWS; o++) begin
        upd_other_valid[o] = ((u + o) % 3) != 2;
        upd_other_row[o*LAYER_W+:LAYER_W] = LAYER_W'((5 * u + 7 * o + 9) % BASE_ROWS);
        upd_other_shift[o*SHIFT_W+:SHIFT_W] = SHIFT_W'(11 * u + 17 * o + 1);
      end
    end
    @(negedge clk);
    idle_update();
    upd_check = 1'b1;
    @(negedge clk);
    idle_update();
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    load_valid      = 1'bx;
    load_first      = 1'bx;
    load_beat       = 'x;
    load_hard       = 'x;
    upd_valid       = 1'bx;
    upd_row         = 'x;
    upd_other_valid = 'x;
    upd_other_row   = 'x;
    upd_other_shift = 'x;
    upd_delta       = 'x;
    upd_check       = 1'bx;
  endtask

  task automatic drive_reset();
    load_valid      <= 1'b0;
    load_first      <= 1'b0;
    load_beat       <= '0;
    load_hard       <= '0;
    upd_valid       <= 1'b0;
    upd_row         <= '0;
    upd_other_valid <= '0;
    upd_other_row   <= '0;
    upd_other_shift <= '0;
    upd_delta       <= '0;
    upd_check       <= 1'b0;
  endtask

  task automatic check_idle();
    check(check_valid === 1'b0, "zero test after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    results         = 0;

    reset();
    idle_after_reset();

    // The zero codeword satisfies every check
    watch = 1'b1;
    load(1'b0);
    zero_test();

    // A stream of changes, then the same stream again, which cancels it
    update_stream();
    update_stream();

    // A single channel error fails, and a new load clears the syndrome
    load(1'b1);
    zero_test();
    load(1'b0);
    zero_test();

    repeat (IDLE_CYCLES) @(posedge clk);
    check(results == 5, $sformatf("%0d zero tests, expected 5", results));
    if (results == 5) begin
      check(zero_of[0] === 1'b1, "zero codeword fails its checks");
      check(zero_of[1] === 1'b0, "update stream left the syndrome zero");
      check(zero_of[2] === 1'b1, "repeated update stream did not cancel");
      check(zero_of[3] === 1'b0, "single channel error passes its checks");
      check(zero_of[4] === 1'b1, "load did not clear the syndrome");
    end

    finish_bench();
  end

endmodule
