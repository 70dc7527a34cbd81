// =============================================================================
// tb_gate_ms_read.sv : eu_ms_read netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_ms_read;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int LAYER_DELAY = 2;
  localparam int ZERO_TEST_WAIT = 8;
  localparam int ABORT_DELAY = 8;
  localparam int DECODE_WAIT = 6_000;
  localparam int WATCHDOG = 16_000;

  `include "eu_gate_unit.svh"

  `include "eu_gate_ms.svh"

  // A decode run to its limit, then one stopped by the zero test of its first
  // iteration while the reads of the second go on
  localparam int FULL_LIMIT = 2;
  localparam int STOP_LIMIT = 3;

  localparam int MAX_READS = FULL_LIMIT * SCHED_LEN + 64;
  localparam int MAX_LAYERS = FULL_LIMIT * BASE_ROWS + 4;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  // Lane and group vectors are flat, because Icarus mishandles a variable
  // index into a multi-dimensional packed array
  logic                              start;
  logic                              abort;
  logic   [          ITER_CNT_W-1:0] limit;
  logic   [           MSG_MAG_W-1:0] offset;
  logic                              layer_done;
  logic   [    WRITE_TAGS*TAG_W-1:0] write_tags;
  logic                              commit;
  logic   [               COL_W-1:0] commit_col;
  logic   [            Z*POST_W-1:0] commit_post;
  logic                              post_re;
  logic                              post_fetch;
  logic   [               COL_W-1:0] post_col;
  logic   [            Z*POST_W-1:0] post_rdata;
  logic                              sign_re;
  logic   [              SIDX_W-1:0] sign_raddr;
  logic   [                   Z-1:0] sign_rdata;
  logic   [        STATE_GROUPS-1:0] state_re;
  logic   [STATE_GROUPS*LAYER_W-1:0] state_raddr;
  logic   [      Z*STATE_LANE_W-1:0] state_rdata;
  logic   [        STATE_GROUPS-1:0] state_we;
  logic   [STATE_GROUPS*LAYER_W-1:0] state_waddr;
  logic   [      Z*STATE_LANE_W-1:0] state_wdata;
  logic                              msg_we;
  logic   [          MSG_ADDR_W-1:0] msg_waddr;
  logic   [        Z*(POST_W+1)-1:0] msg_wdata;
  logic                              token_next;
  logic                              token;
  logic   [            Z*HOLD_W-1:0] token_state;

  // ---------------------------------------------------------------------------
  // Synthesis netlist
  // ---------------------------------------------------------------------------
  eu_ms_read u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (abort),
      .limit      (limit),
      .offset     ({LANE_GROUPS{offset}}),
      .layer_done (layer_done),
      .write_tags (write_tags),
      .commit     (commit),
      .commit_col (commit_col),
      .commit_post(commit_post),
      .post_re    (post_re),
      .post_fetch (post_fetch),
      .post_col   (post_col),
      .post_rdata (post_rdata),
      .sign_re    (sign_re),
      .sign_raddr (sign_raddr),
      .sign_rdata (sign_rdata),
      .state_re   (state_re),
      .state_raddr(state_raddr),
      .state_rdata(state_rdata),
      .state_we   (state_we),
      .state_waddr(state_waddr),
      .state_wdata(state_wdata),
      .msg_we     (msg_we),
      .msg_waddr  (msg_waddr),
      .msg_wdata  (msg_wdata),
      .token_next (token_next),
      .token_state(token_state)
  );

  // Hand-over flop of the write engine
  always @(posedge clk) begin
    token <= (!rst_n || abort) ? 1'b0 : token_next;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check_known(input string phase);
    check_x(!$isunknown(post_re) && !$isunknown(post_fetch) && !$isunknown(sign_re) && !$isunknown(
          msg_we) && !$isunknown(token), $sformatf(
          "%s: post_re %b, post_fetch %b, sign_re %b, msg_we %b, token %b",
          phase,
          post_re,
          post_fetch,
          sign_re,
          msg_we,
          token
          ));
    check_x(!$isunknown(state_re) && !$isunknown(state_we), $sformatf(
          "%s: state_re %b, state_we %b", phase, state_re, state_we));
    if (post_re === 1'b1) begin
      check_x(!$isunknown(post_col), $sformatf("%s: post_col %h", phase, post_col));
    end
    if (sign_re === 1'b1) begin
      check_x(!$isunknown(sign_raddr), $sformatf("%s: sign_raddr %h", phase, sign_raddr));
    end
    if (msg_we === 1'b1) begin
      check_x(!$isunknown(msg_waddr), $sformatf("%s: msg_waddr %h", phase, msg_waddr));
    end
    for (int g = 0; g < STATE_GROUPS; g++) begin
      logic [LAYER_W-1:0] raddr;
      logic [LAYER_W-1:0] waddr;
      raddr = state_raddr[g*LAYER_W+:LAYER_W];
      waddr = state_waddr[g*LAYER_W+:LAYER_W];
      if (state_re[g] === 1'b1) begin
        check_x(!$isunknown(raddr), $sformatf("%s: state_raddr of group %0d %h", phase, g, raddr));
      end
      if (state_we[g] === 1'b1) begin
        check_x(!$isunknown(waddr), $sformatf("%s: state_waddr of group %0d %h", phase, g, waddr));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write engine and memory model
  // ---------------------------------------------------------------------------
  // Each handed-over layer is written back one column a cycle in its read
  // order, through three tagged stages to the posterior commit, and the last
  // write of an iteration is followed by the wait for the zero test. The
  // memories return known patterns. The engine has no input-to-output path,
  // so the model samples and then drives at the falling edge, and a take seen
  // there happens at the next rising edge.
  int layers_allowed;
  int reads;
  int fetches;
  int sign_reads;
  int msg_writes;
  int tokens;
  int state_reads;
  int state_writes;
  int range_errors;
  int read_col       [ MAX_READS];
  int layer_start    [MAX_LAYERS];
  int layer_row      [MAX_LAYERS];
  int layers;
  int layers_queued;
  int layers_written;
  int queue_read;
  int queue_end;
  int write_from;
  int reads_before;
  int sign_read_of   [ SCHED_LEN];
  bit stage_valid    [         5];
  bit stage_last     [         5];
  int stage_row      [         5];
  int stage_col      [         5];

  task automatic clear_writes();
    for (int s = 0; s < 5; s++) begin
      stage_valid[s] = 1'b0;
      stage_last[s]  = 1'b0;
      stage_row[s]   = 0;
      stage_col[s]   = 0;
    end
    layers         = 0;
    layers_queued  = 0;
    layers_written = 0;
    queue_read     = 0;
    queue_end      = 0;
    write_from     = 0;
    reads          = 0;
  endtask

  always @(negedge clk) begin
    if (watch) begin

      // The first read of a layer is marked by its state read a cycle later
      if (state_re[0] === 1'b1) begin
        if (layers < MAX_LAYERS) begin
          layer_start[layers] = reads - 1;
        end
        layers      = layers + 1;
        state_reads = state_reads + 1;
      end
      if (state_we[0] === 1'b1) begin
        state_writes = state_writes + 1;
      end

      // A hand-over queues the reads of its layer, with the row of its
      // state write in the same cycle
      if (token === 1'b1) begin
        if (layers_queued < MAX_LAYERS) begin
          layer_row[layers_queued] = int'(state_waddr[LAYER_W-1:0]);
        end
        layers_queued = layers_queued + 1;
        tokens        = tokens + 1;
      end

      reads_before = reads;
      if (post_re === 1'b1) begin
        if (reads < MAX_READS) begin
          read_col[reads] = int'(post_col);
        end
        reads        = reads + 1;
        fetches      = fetches + int'(post_fetch === 1'b1);
        range_errors = range_errors + int'(post_col >= COL_W'(BASE_COLS));
      end
      if (sign_re === 1'b1) begin
        sign_reads = sign_reads + 1;
        if (sign_raddr < SIDX_W'(SCHED_LEN)) begin
          sign_read_of[sign_raddr] = sign_read_of[sign_raddr] + 1;
        end else begin
          range_errors = range_errors + 1;
        end
      end
      if (msg_we === 1'b1) begin
        msg_writes   = msg_writes + 1;
        range_errors = range_errors + int'(msg_waddr >= MSG_ADDR_W'(MSG_DEPTH));
      end

      // Write stages 4 to 0. A layer ends at the first read of the next, or
      // at the last read taken before this cycle.
      for (int s = 4; s > 0; s--) begin
        stage_valid[s] = stage_valid[s-1];
        stage_last[s]  = stage_last[s-1];
        stage_row[s]   = stage_row[s-1];
        stage_col[s]   = stage_col[s-1];
      end
      stage_valid[0] = 1'b0;
      stage_last[0]  = 1'b0;
      if ((queue_read == queue_end) && (layers_written < layers_queued) && (
          layers_written < layers_allowed) && (cycle >= write_from)) begin
        queue_read = layer_start[layers_written];
        queue_end  = (layers_written + 1 < layers) ? layer_start[layers_written+1] : reads_before;
      end
      if ((queue_read < queue_end) && (cycle >= write_from)) begin
        stage_valid[0] = 1'b1;
        stage_last[0]  = (queue_read + 1 == queue_end);
        stage_row[0]   = layer_row[layers_written];
        stage_col[0]   = read_col[queue_read];
        queue_read     = queue_read + 1;
        if (stage_last[0]) begin
          layers_written = layers_written + 1;
          if (layers_written % BASE_ROWS == 0) begin
            write_from = cycle + 1 + ZERO_TEST_WAIT;
          end else begin
            write_from = cycle + 1 + LAYER_DELAY;
          end
        end
      end

      layer_done = stage_valid[0] && stage_last[0];
      for (int w = 0; w < WRITE_TAGS; w++) begin
        write_tags[w*TAG_W+:TAG_W] = {
          stage_valid[w+1], LAYER_W'(stage_row[w+1]), COL_W'(stage_col[w+1])
        };
      end
      commit     = stage_valid[4];
      commit_col = COL_W'(stage_col[4]);
      for (int m = 0; m < Z; m++) begin
        commit_post[m*POST_W+:POST_W] = POST_W'(mix({8'(cycle), 8'(m), 16'h51E7}));
        post_rdata[m*POST_W+:POST_W]  = POST_W'(mix({8'(cycle), 8'(m), 16'h1D4B}));
      end
      sign_rdata = Z'(mix({16'(cycle), 16'h6C21}));
      for (int m = 0; m < Z; m++) begin
        state_rdata[m*STATE_LANE_W+:STATE_LANE_W] =
            STATE_LANE_W'(mix({8'(cycle), 8'(m), 16'h4F09}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic begin_decode(input int iterations);
    @(negedge clk);
    clear_writes();
    limit = ITER_CNT_W'(iterations);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic end_decode();
    repeat (ABORT_DELAY) @(posedge clk);
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
  endtask

  task automatic wait_layers(input int target);
    int waited;
    waited = 0;
    while (((layers_written < target) || stage_valid[1] || stage_valid[2] || stage_valid[3] ||
            stage_valid[4]) && (waited < DECODE_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    check(layers_written == target, $sformatf(
          "%0d layers written, expected %0d", layers_written, target));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    start       = 1'bx;
    abort       = 1'bx;
    limit       = 'x;
    offset      = 'x;
    layer_done  = 1'bx;
    write_tags  = 'x;
    commit      = 1'bx;
    commit_col  = 'x;
    commit_post = 'x;
    post_rdata  = 'x;
    sign_rdata  = 'x;
    state_rdata = 'x;
  endtask

  task automatic drive_reset();
    start       <= 1'b0;
    abort       <= 1'b0;
    limit       <= '0;
    offset      <= '0;
    layer_done  <= 1'b0;
    write_tags  <= '0;
    commit      <= 1'b0;
    commit_col  <= '0;
    commit_post <= '0;
    post_rdata  <= '0;
    sign_rdata  <= '0;
    state_rdata <= '0;
  endtask

  task automatic check_idle();
    check(
        (post_re === 1'b0) && (sign_re === 1'b0) && (msg_we === 1'b0) && (token === 1'b0) && (
          state_re === '0) && (state_we === '0),
        "activity after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int full_reads;
    int full_fetches;
    int quiet;

    layers_allowed = 0;
    fetches        = 0;
    sign_reads     = 0;
    msg_writes     = 0;
    tokens         = 0;
    state_reads    = 0;
    state_writes   = 0;
    range_errors   = 0;
    clear_writes();
    for (int s = 0; s < SCHED_LEN; s++) begin
      sign_read_of[s] = 0;
    end

    reset();
    idle_after_reset();

    // A decode to its limit reads every circulant once an iteration
    watch          = 1'b1;
    layers_allowed = FULL_LIMIT * BASE_ROWS;
    begin_decode(FULL_LIMIT);
    wait_layers(FULL_LIMIT * BASE_ROWS);
    end_decode();
    full_reads   = reads;
    full_fetches = fetches;
    check(reads == FULL_LIMIT * SCHED_LEN, $sformatf(
          "%0d reads, expected %0d", reads, FULL_LIMIT * SCHED_LEN));
    check((sign_reads == reads) && (msg_writes == reads), $sformatf(
          "%0d sign reads and %0d message writes for %0d reads", sign_reads, msg_writes, reads));
    check((tokens == FULL_LIMIT * BASE_ROWS) && (state_reads == tokens) && (state_writes == tokens),
          $sformatf(
          "%0d hand-overs, %0d state reads, %0d state writes", tokens, state_reads, state_writes));
    begin
      int missed;
      missed = 0;
      for (int s = 0; s < SCHED_LEN; s++) begin
        missed = missed + int'(sign_read_of[s] != FULL_LIMIT);
      end
      check(missed == 0, $sformatf("%0d schedule entries not read once an iteration", missed));
    end

    // A decode stopped after its first iteration, with no write of the second
    offset         = MSG_MAG_W'(2);
    layers_allowed = BASE_ROWS;
    begin_decode(STOP_LIMIT);
    wait_layers(BASE_ROWS);
    end_decode();
    check(reads > SCHED_LEN, $sformatf("%0d reads before the stop", reads));
    repeat (2) @(posedge clk);
    quiet = 0;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      quiet = quiet + int'((post_re === 1'b0) && (sign_re === 1'b0) && (msg_we === 1'b0) && (
                           token === 1'b0) && (state_re === '0) && (state_we === '0));
    end
    check(quiet == IDLE_CYCLES, $sformatf(
          "activity in %0d cycles after the stop", IDLE_CYCLES - quiet));
    check(range_errors == 0, $sformatf("%0d addresses out of range", range_errors));

    $display("%0d reads in %0d iterations, %0d of them forwarded", full_reads, FULL_LIMIT,
             full_reads - full_fetches);
    finish_bench();
  end

endmodule
