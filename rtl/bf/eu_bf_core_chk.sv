// =============================================================================
// eu_bf_core_chk.sv : eu_bf_core step pipeline invariants
// =============================================================================

module eu_bf_core_chk
  import eu_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  busy,
    input logic                  done,
    input logic                  live_r,
    input logic                  live_c,
    input logic                  live_w,
    input logic                  live_x,
    input logic [BEAT_IDX_W-1:0] beat_r,
    input logic [BEAT_IDX_W-1:0] beat_c,
    input logic [BEAT_IDX_W-1:0] beat_w,
    input logic                  eval_active,
    input logic                  limit_wait,
    input logic [BEAT_IDX_W-1:0] eval_beat,
    input logic                  stop_now,
    input logic                  converged,
    input logic                  mem_we,
    input logic [    BEAT_W-1:0] flip_c
);

  function automatic logic [BEAT_IDX_W-1:0] next_beat(logic [BEAT_IDX_W-1:0] beat);
    return (int'(beat) == LAST_BEAT) ? '0 : beat + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps follow each other with no bubble
  // ---------------------------------------------------------------------------
  a_read_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) live_r && live_c |-> beat_r == next_beat(
      beat_c
  ));

  a_count_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) live_c && live_w |-> beat_c == next_beat(
      beat_w
  ));

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) live_r && live_w |-> live_c);

  // The step in the write stage is the one whose stop rules are judged
  a_judged_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_active && !limit_wait && live_w |-> beat_w == eval_beat);

  a_stop_kills :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_now |=> !live_r && !live_c && !live_w && !live_x);

  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) mem_we |-> live_w);

  // A converged syndrome makes every later step a no-op
  a_converged_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_active && !limit_wait && converged |-> flip_c == '0);

  // ---------------------------------------------------------------------------
  // Start and done
  // ---------------------------------------------------------------------------
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !busy);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy);

  // Cover points
  c_decode_limit :
  cover property (@(posedge clk) disable iff (!rst_n) stop_now && !converged ##1 limit_wait);

  c_decode_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stop_now && !converged ##1 !limit_wait);

endmodule

bind eu_bf_core eu_bf_core_chk u_eu_bf_core_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .busy       (busy),
    .done       (done),
    .live_r     (live_r),
    .live_c     (live_c),
    .live_w     (live_w),
    .live_x     (live_x),
    .beat_r     (beat_r),
    .beat_c     (beat_c),
    .beat_w     (beat_w),
    .eval_active(eval_active),
    .limit_wait (limit_wait),
    .eval_beat  (eval_beat),
    .stop_now   (stop_now),
    .converged  (converged),
    .mem_we     (mem_we),
    .flip_c     (flip_c)
);
