// =============================================================================
// tb_gate_ms_write.sv : eu_ms_write netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_ms_write;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int TOKEN_GAP = 4;
  localparam int RELEASE_DELAY = 12;
  localparam int ABORT_DELAY = 8;
  localparam int DECODE_WAIT = 3_000;
  localparam int WATCHDOG = 8_000;

  `include "eu_gate_unit.svh"

  `include "eu_gate_ms.svh"

  // Decodes of two iterations and one, each ended by an abort
  localparam int FIRST_ITERATIONS = 2;
  localparam int SECOND_ITERATIONS = 1;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  // Write tags and the other rows are flat, because Icarus mishandles a
  // variable index into a multi-dimensional packed array
  logic                                        start;
  logic                                        abort;
  logic                                        token_next;
  logic   [                 Z-1:0][HOLD_W-1:0] token_state;
  logic                                        release_next;
  logic                                        msg_re;
  logic   [        MSG_ADDR_W-1:0]             msg_raddr;
  logic   [                 Z-1:0]             msg_rdata_hard;
  logic   [                 Z-1:0][POST_W-1:0] msg_rdata_ext;
  logic                                        sign_we;
  logic   [            SIDX_W-1:0]             sign_waddr;
  logic   [                 Z-1:0]             sign_wdata;
  logic                                        post_we;
  logic   [             COL_W-1:0]             post_col;
  logic   [                 Z-1:0][POST_W-1:0] post_wdata;
  logic   [  WRITE_TAGS*TAG_W-1:0]             write_tags;
  logic                                        layer_done;
  logic                                        upd_valid;
  logic   [           LAYER_W-1:0]             upd_row;
  logic   [        OTHER_ROWS-1:0]             upd_other_valid;
  logic   [OTHER_ROWS*LAYER_W-1:0]             upd_other_row;
  logic   [OTHER_ROWS*SHIFT_W-1:0]             upd_other_shift;
  logic   [                 Z-1:0]             upd_delta;
  logic                                        upd_check;

  // ---------------------------------------------------------------------------
  // Synthesis netlist
  // ---------------------------------------------------------------------------
  eu_ms_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .abort          (abort),
      .token_next     (token_next),
      .token_state    (token_state),
      .release_next   (release_next),
      .msg_re         (msg_re),
      .msg_raddr      (msg_raddr),
      .msg_rdata      ({msg_rdata_hard, msg_rdata_ext}),
      .sign_we        (sign_we),
      .sign_waddr     (sign_waddr),
      .sign_wdata     (sign_wdata),
      .post_we        (post_we),
      .post_col       (post_col),
      .post_wdata     (post_wdata),
      .write_tags     (write_tags),
      .layer_done     (layer_done),
      .upd_valid      (upd_valid),
      .upd_row        (upd_row),
      .upd_other_valid(upd_other_valid),
      .upd_other_row  (upd_other_row),
      .upd_other_shift(upd_other_shift),
      .upd_delta      (upd_delta),
      .upd_check      (upd_check)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check_known(input string phase);
    check_x(!$isunknown(msg_re) && !$isunknown(sign_we) && !$isunknown(post_we) && !$isunknown(
          layer_done) && !$isunknown(upd_valid) && !$isunknown(upd_check), $sformatf(
          "%s: msg_re %b, sign_we %b, post_we %b, layer_done %b, upd_valid %b, upd_check %b",
          phase,
          msg_re,
          sign_we,
          post_we,
          layer_done,
          upd_valid,
          upd_check
          ));
    for (int w = 0; w < WRITE_TAGS; w++) begin
      logic [TAG_W-1:0] tag;
      tag = write_tags[w*TAG_W+:TAG_W];
      check_x(!$isunknown(tag[TAG_W-1]), $sformatf("%s: write tag %0d %b", phase, w, tag));
      if (tag[TAG_W-1] === 1'b1) begin
        check_x(!$isunknown(tag), $sformatf("%s: write tag %0d %b", phase, w, tag));
      end
    end
    if (msg_re === 1'b1) begin
      check_x(!$isunknown(msg_raddr), $sformatf("%s: msg_raddr %h", phase, msg_raddr));
    end
    if (sign_we === 1'b1) begin
      check_x(!$isunknown(sign_waddr), $sformatf("%s: sign_waddr %h", phase, sign_waddr));
    end
    if (post_we === 1'b1) begin
      check_x(!$isunknown(post_col), $sformatf("%s: post_col %h", phase, post_col));
    end
    if (upd_valid === 1'b1) begin
      check_x(!$isunknown(upd_row) && !$isunknown(upd_other_valid), $sformatf(
            "%s: upd_row %h, upd_other_valid %b", phase, upd_row, upd_other_valid));
      for (int o = 0; o < OTHER_ROWS; o++) begin
        logic [LAYER_W-1:0] row;
        logic [SHIFT_W-1:0] shift;
        row   = upd_other_row[o*LAYER_W+:LAYER_W];
        shift = upd_other_shift[o*SHIFT_W+:SHIFT_W];
        if (upd_other_valid[o] === 1'b1) begin
          check_x(!$isunknown(row) && !$isunknown(shift), $sformatf(
                "%s: other row %0d %h shift %h", phase, o, row, shift));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read engine and message buffer model
  // ---------------------------------------------------------------------------
  // The model hands over a layer whenever fewer than two wait in the engine,
  // as the read engine does, and the message buffer returns a new known word
  // every cycle. The engine registers the hand-over and the release, which
  // take effect a cycle after they are driven, and the outputs are sampled
  // 1 ns after the inputs change.
  bit running;
  int tokens_due;
  int tokens_given;
  int last_token;
  int layers_done;
  int release_at;
  int releases;
  int msg_reads;
  int sign_writes;
  int post_writes;
  int updates;
  int zero_tests;
  int early_reads;
  int range_errors;
  int sign_written [SCHED_LEN];
  bit waiting;

  always begin
    @(negedge clk);
    if (watch) begin
      token_next   = 1'b0;
      release_next = 1'b0;
      if (running && (tokens_given < tokens_due) && (tokens_given - layers_done < 2) && (
          cycle - last_token >= TOKEN_GAP)) begin
        token_next = 1'b1;
        for (int m = 0; m < Z; m++) begin
          token_state[m] = HOLD_W'(mix({8'(tokens_given), 8'(m), 16'h2C71}));
        end
        tokens_given = tokens_given + 1;
        last_token   = cycle;
      end
      if (waiting && (cycle == release_at)) begin
        release_next = 1'b1;
        waiting      = 1'b0;
        releases     = releases + 1;
      end
      for (int m = 0; m < Z; m++) begin
        msg_rdata_ext[m] = POST_W'(mix({8'(cycle), 8'(m), 16'h7A15}));
      end
      msg_rdata_hard = {(Z / 8) {8'(mix({16'(cycle), 16'h0B3D}))}};

      #1;
      if (msg_re === 1'b1) begin
        msg_reads    = msg_reads + 1;
        early_reads  = early_reads + int'(waiting);
        range_errors = range_errors + int'(msg_raddr >= MSG_ADDR_W'(MSG_DEPTH));
      end
      if (sign_we === 1'b1) begin
        sign_writes = sign_writes + 1;
        if (sign_waddr < SIDX_W'(SCHED_LEN)) begin
          sign_written[sign_waddr] = sign_written[sign_waddr] + 1;
        end else begin
          range_errors = range_errors + 1;
        end
      end
      if (post_we === 1'b1) begin
        post_writes  = post_writes + 1;
        range_errors = range_errors + int'(post_col >= COL_W'(BASE_COLS));
      end
      if (upd_valid === 1'b1) begin
        updates    = updates + 1;
        zero_tests = zero_tests + int'(upd_check === 1'b1);
      end
      if (layer_done === 1'b1) begin
        layers_done = layers_done + 1;
        // The zero test of eu_ms releases the next iteration
        if ((layers_done % BASE_ROWS == 0) && (layers_done < tokens_due)) begin
          waiting    = 1'b1;
          release_at = cycle + RELEASE_DELAY;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // One decode from start to the abort that eu_ms sends after its last zero
  // test, with every write of each iteration counted
  task automatic decode(input int iterations);
    int waited;
    int layers;
    int writes;

    tokens_due = tokens_given + iterations * BASE_ROWS;
    layers     = layers_done + iterations * BASE_ROWS;
    writes     = msg_reads + iterations * SCHED_LEN;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start   = 1'b0;
    running = 1'b1;

    waited  = 0;
    while (((layers_done < layers) || (sign_writes < writes) || (post_writes < writes)) && (
           waited < DECODE_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    running = 1'b0;
    repeat (ABORT_DELAY) @(posedge clk);
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;

    check(layers_done == layers, $sformatf("%0d layers done, expected %0d", layers_done, layers));
    check(
        (msg_reads == writes) && (sign_writes == writes) && (post_writes == writes) && (
          updates == writes),
        $sformatf(
        "%0d message reads, %0d sign writes, %0d posterior writes, %0d updates, expected %0d",
        msg_reads,
        sign_writes,
        post_writes,
        updates,
        writes
        ));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    start          = 1'bx;
    abort          = 1'bx;
    token_next     = 1'bx;
    token_state    = 'x;
    release_next   = 1'bx;
    msg_rdata_hard = 'x;
    msg_rdata_ext  = 'x;
  endtask

  task automatic drive_reset();
    start          <= 1'b0;
    abort          <= 1'b0;
    token_next     <= 1'b0;
    token_state    <= '0;
    release_next   <= 1'b0;
    msg_rdata_hard <= '0;
    msg_rdata_ext  <= '0;
  endtask

  task automatic check_idle();
    check(
        (msg_re === 1'b0) && (sign_we === 1'b0) && (post_we === 1'b0) && (layer_done === 1'b0
          ) && (upd_valid === 1'b0),
        "activity after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    running      = 1'b0;
    tokens_due   = 0;
    tokens_given = 0;
    last_token   = 0;
    layers_done  = 0;
    release_at   = 0;
    releases     = 0;
    msg_reads    = 0;
    sign_writes  = 0;
    post_writes  = 0;
    updates      = 0;
    zero_tests   = 0;
    early_reads  = 0;
    range_errors = 0;
    waiting      = 1'b0;
    for (int s = 0; s < SCHED_LEN; s++) begin
      sign_written[s] = 0;
    end

    reset();
    idle_after_reset();

    watch = 1'b1;
    decode(FIRST_ITERATIONS);
    decode(SECOND_ITERATIONS);

    // Idle after the abort
    repeat (IDLE_CYCLES) @(posedge clk);
    check(
        (msg_re === 1'b0) && (sign_we === 1'b0) && (post_we === 1'b0) && (
          write_tags[TAG_W-1] === 1'b0) && (write_tags[2*TAG_W-1] === 1'b0) && (
          write_tags[3*TAG_W-1] === 1'b0),
        "activity after the abort");

    check(zero_tests == FIRST_ITERATIONS + SECOND_ITERATIONS, $sformatf("%0d zero tests", zero_tests
          ));
    check(releases == FIRST_ITERATIONS - 1, $sformatf("%0d iterations released", releases));
    check(early_reads == 0, $sformatf("%0d message reads before the release", early_reads));
    check(range_errors == 0, $sformatf("%0d addresses out of range", range_errors));
    begin
      int missed;
      missed = 0;
      for (int s = 0; s < SCHED_LEN; s++) begin
        missed = missed + int'(sign_written[s] != FIRST_ITERATIONS + SECOND_ITERATIONS);
      end
      check(missed == 0, $sformatf("%0d message signs not written once an iteration", missed));
    end

    $display("%0d message reads, %0d layers, %0d zero tests", msg_reads, layers_done, zero_tests);
    finish_bench();
  end

endmodule
