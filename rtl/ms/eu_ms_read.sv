// =============================================================================
// eu_ms_read.sv : min-sum read engine and check-node lanes
// =============================================================================

module eu_ms_read
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic                                       abort,
    input  logic       [  ITER_CNT_W-1:0]              limit,
    input  logic       [ LANE_GROUPS-1:0][MSG_MAG_W-1:0] offset,
    input  logic                                       layer_done,
    input  write_tag_t [  WRITE_TAGS-1:0]              write_tags,
    input  logic                                       commit,
    input  logic       [       COL_W-1:0]              commit_col,
    input  post_vec_t                                  commit_post,
    output logic                                       post_re,
    output logic                                       post_fetch,
    output logic       [       COL_W-1:0]              post_col,
    input  post_vec_t                                  post_rdata,
    output logic                                       sign_re,
    output logic       [      SIDX_W-1:0]              sign_raddr,
    input  logic       [           Z-1:0]              sign_rdata,
    output logic       [STATE_GROUPS-1:0]              state_re,
    output logic       [STATE_GROUPS-1:0][LAYER_W-1:0] state_raddr,
    input  state_vec_t                                 state_rdata,
    output logic       [STATE_GROUPS-1:0]              state_we,
    output logic       [STATE_GROUPS-1:0][LAYER_W-1:0] state_waddr,
    output state_vec_t                                 state_wdata,
    output logic                                       msg_we,
    output logic       [  MSG_ADDR_W-1:0]              msg_waddr,
    output msg_word_t                                  msg_wdata,
    output logic                                       token_next,
    output hold_vec_t                                  token_state
);

  localparam logic [SIDX_W-1:0] LAST_SIDX = SIDX_W'(SCHED_LEN - 1);
  localparam logic [1:0] LAYERS_OPEN_MAX = 2'(MSG_BANKS);

  typedef struct packed {
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic [LAYER_W-1:0] row;
    logic [POS_W-1:0]   pos;
    logic               first;
    logic               last;
  } entry_t;

  typedef struct packed {
    logic      ready;
    post_src_e source;
  } lookup_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               zero_msg;
    post_src_e          source;
    logic [POS_W-1:0]   pos;
    logic [LAYER_W-1:0] row;
    logic [BANK_W-1:0]  bank;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } stage_t;

  function automatic entry_t sched_entry(logic [SIDX_W-1:0] index);
    entry_t entry;
    entry.col   = COL_W'(eu_code_pkg::SCHED_COL[index]);
    entry.shift = SHIFT_W'(eu_code_pkg::SCHED_SHIFT[index]);
    entry.row   = LAYER_W'(eu_code_pkg::SCHED_ROW[index]);
    entry.pos   = POS_W'(eu_code_pkg::SCHED_POS[index]);
    entry.first = eu_code_pkg::SCHED_FIRST[index];
    entry.last  = eu_code_pkg::SCHED_LAST[index];
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                    active;
  logic      [    SIDX_W-1:0]              sidx;
  logic      [    SIDX_W-1:0]              fetch;
  logic      [ITER_CNT_W-1:0]              iteration;
  logic      [    BANK_W-1:0]              bank;
  logic      [           1:0]              in_flight;

  entry_t                                  head;
  entry_t                                  ahead;
  logic                                    advanced;
  lookup_t   [           1:0]              found;
  lookup_t                                 head_found;
  lookup_t                                 ahead_found;
  logic                                    ahead_same;
  logic                                    head_ready;
  post_src_e                               head_source;
  logic                                    window_ok;
  logic                                    issue;

  logic      [ BASE_COLS-1:0][  CNT_W-1:0] count;
  logic      [ BASE_COLS-1:0][LAYER_W-1:0] newest;

  stage_t                                  s0;
  stage_t                                  s1;
  stage_t                                  s2;
  stage_t                                  s3;
  stage_t                                  s4;
  // Stage 5 uses the end flags and the row only
  // verilator lint_off UNUSEDSIGNAL
  stage_t                                  s5;
  // verilator lint_on UNUSEDSIGNAL

  lane_read_t [LANE_GROUPS-1:0]            lane_read;
  lane_term_t [LANE_GROUPS-1:0]            lane_term;
  logic      [LANE_GROUPS-1:0]             lane_sum_load;

  post_vec_t                               landed;
  post_vec_t                               post_in;
  post_vec_t                               r3_post;
  post_vec_t                               x4;
  logic      [         Z-1:0]              hard4;

  // ---------------------------------------------------------------------------
  // Schedule walk
  // ---------------------------------------------------------------------------
  // head is the entry at sidx and ahead the one after it. The table is read at
  // fetch, two entries on, so no lookup lies on the issue path.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active    <= 1'b0;
      sidx      <= '0;
      fetch     <= '0;
      iteration <= '0;
      bank      <= '0;
      advanced  <= 1'b0;
    end else if (start) begin
      active    <= 1'b1;
      sidx      <= '0;
      fetch     <= SIDX_W'(2);
      iteration <= '0;
      bank      <= '0;
      advanced  <= 1'b0;
    end else begin
      advanced <= issue;
      if (issue) begin
        sidx  <= (sidx == LAST_SIDX) ? '0 : sidx + 1'b1;
        fetch <= (fetch == LAST_SIDX) ? '0 : fetch + 1'b1;
        if (head.last) begin
          bank <= (bank == BANK_W'(MSG_BANKS - 1)) ? '0 : bank + 1'b1;
        end
        if (sidx == LAST_SIDX) begin
          iteration <= iteration + 1'b1;
          if (iteration + 1'b1 == limit) begin
            active <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      ahead <= '0;
    end else if (start) begin
      head  <= sched_entry('0);
      ahead <= sched_entry(SIDX_W'(1));
    end else if (issue) begin
      head  <= ahead;
      ahead <= sched_entry(fetch);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 2'(issue && head.first) - 2'(layer_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending-write scoreboard
  // ---------------------------------------------------------------------------
  // A read reserves its column until its own write lands, and newest holds the
  // row of the last read, whose write is the one a later read must see.
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      count  <= '0;
      newest <= '0;
    end else begin
      for (int c = 0; c < BASE_COLS; c++) begin
        logic reserve;
        logic land;
        reserve = issue && int'(head.col) == c;
        land    = commit && int'(commit_col) == c;
        count[c] <= count[c] + CNT_W'(reserve) - CNT_W'(land);
        if (reserve) begin
          newest[c] <= head.row;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue lookups, one cycle ahead
  // ---------------------------------------------------------------------------
  // Both candidates for the next cycle are looked up, the head in case it
  // stalls and the entry after it in case it issues. A column is ready when no
  // write is owed once this cycle's write lands, or when the newest owed write
  // is at write stage 1 or later. From stage 1 its value is taken from the
  // write port, from stage 2 from the landed copy, and from stage 3 the RAM has
  // it by the read.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic [  COL_W-1:0] col;
      logic [  CNT_W-1:0] owed;
      logic [LAYER_W-1:0] writer;
      logic               landing;
      col      = (l == 0) ? head.col : ahead.col;
      owed     = count[col];
      writer   = newest[col];
      landing  = commit && commit_col == col;
      found[l] = '{ready: owed == '0 || (owed == CNT_W'(1) && landing), source: SRC_RAM};
      for (int w = WRITE_TAGS - 1; w >= 0; w--) begin
        if (write_tags[w].valid && write_tags[w].col == col && write_tags[w].row == writer) begin
          found[l].ready = 1'b1;
          case (w)
            0:       found[l].source = SRC_WRITE;
            1:       found[l].source = SRC_LANDED;
            default: found[l].source = SRC_RAM;
          endcase
        end
      end
    end
  end

  // The scoreboard seen here lacks the read issued in this cycle, so the
  // entry after the head also checks that it reads another column.
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      head_found  <= '{ready: 1'b1, source: SRC_RAM};
      ahead_found <= '{ready: 1'b0, source: SRC_RAM};
      ahead_same  <= 1'b0;
    end else begin
      head_found  <= found[0];
      ahead_found <= found[1];
      ahead_same  <= ahead.col == head.col;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue decision from registers
  // ---------------------------------------------------------------------------
  // The first read of a layer needs a free message bank, and its last read a
  // free hold register in the write engine, so three layers at most are open.
  assign head_ready  = advanced ? (ahead_found.ready && !ahead_same) : head_found.ready;
  assign head_source = advanced ? ahead_found.source : head_found.source;
  assign window_ok   = !(head.first || head.last) || (in_flight != LAYERS_OPEN_MAX);
  assign issue       = active && head_ready && window_ok;

  // ---------------------------------------------------------------------------
  // Memory reads
  // ---------------------------------------------------------------------------
  // The posterior port is registered in eu_ms, where it is shared with the
  // read-out. The other ports are registered here, so every macro sees the
  // read one cycle after the issue. A forwarded read leaves the posterior RAM
  // alone, because its column may be written in the same cycle.
  assign post_re     = issue;
  assign post_fetch  = issue && head_source == SRC_RAM;
  assign post_col    = head.col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sign_re <= 1'b0;
    end else begin
      sign_re <= issue;
    end
  end

  always_ff @(posedge clk) begin
    sign_raddr <= sidx;
  end

  for (genvar g = 0; g < STATE_GROUPS; g++) begin : g_state_port
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_re[g] <= 1'b0;
      end else begin
        state_re[g] <= issue && head.first;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      state_raddr[g] <= head.row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s0 <= '0;
      s1 <= '0;
      s2 <= '0;
      s3 <= '0;
      s4 <= '0;
      s5 <= '0;
    end else begin
      s0 <= '{
          valid: issue,
          first: head.first,
          last: head.last,
          zero_msg: (iteration == '0),
          source: head_source,
          pos: head.pos,
          row: head.row,
          bank: bank,
          col: head.col,
          shift: head.shift
      };
      s1 <= s0;
      s2 <= s1;
      s3 <= s2;
      s4 <= s3;
      s5 <= s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane group copies of the stage fields
  // ---------------------------------------------------------------------------
  // Each copy is loaded where its stage register is, so every lane sees the
  // same value in the same cycle. The copies are kept apart in synthesis,
  // because the lanes are kept modules and a shared net would reach all of
  // them unbuffered.
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_lane_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || abort) begin
        lane_read[g]     <= '0;
        lane_term[g]     <= '0;
        lane_sum_load[g] <= 1'b0;
      end else begin
        lane_read[g]     <= '{zero_msg: s0.zero_msg, pos: s0.pos};
        lane_term[g]     <= '{valid: s3.valid, first: s3.first, col: s3.col, pos: s3.pos};
        lane_sum_load[g] <= s4.valid && s4.last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: forwarded posteriors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (commit) begin
      landed <= commit_post;
    end
  end

  always_comb begin
    case (s1.source)
      SRC_WRITE:  post_in = commit_post;
      SRC_LANDED: post_in = landed;
      default:    post_in = post_rdata;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage 1: posterior rotation
  // ---------------------------------------------------------------------------
  eu_ms_lane_rot #(
      .LANES (Z),
      .LANE_W(POST_W),
      .PIPE  (2)
  ) u_rotate (
      .clk  (clk),
      .in   (post_in),
      .shift(s1.shift),
      .out  (r3_post)
  );

  // ---------------------------------------------------------------------------
  // Stages 1 to 6: check-node lanes
  // ---------------------------------------------------------------------------
  // Each lane is a module of its own to keep every technology mapping run to
  // one lane, because ABC ran out of memory on all 256 lanes in one module.
  for (genvar m = 0; m < Z; m++) begin : g_lane
    localparam int GROUP = m / BROADCAST_LANES;

    eu_ms_check u_check (
        .clk       (clk),
        .state     (state_rdata[m]),
        .sign      (sign_rdata[m]),
        .read_pos  (lane_read[GROUP].pos),
        .zero_msg  (lane_read[GROUP].zero_msg),
        .post      (r3_post[m]),
        .term_valid(lane_term[GROUP].valid),
        .term_first(lane_term[GROUP].first),
        .term_col  (lane_term[GROUP].col),
        .term_pos  (lane_term[GROUP].pos),
        .sum_load  (lane_sum_load[GROUP]),
        .offset    (offset[GROUP]),
        .ext       (x4[m]),
        .hard      (hard4[m]),
        .hold      (token_state[m])
    );

    assign state_wdata[m].first  = token_state[m].first;
    assign state_wdata[m].second = token_state[m].second;
    assign state_wdata[m].mag0   = token_state[m].mag0;
    assign state_wdata[m].mag1   = token_state[m].mag1;
    assign state_wdata[m].mag2   = token_state[m].mag2;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: message buffer write
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      msg_we <= 1'b0;
    end else begin
      msg_we <= s3.valid;
    end
  end

  always_ff @(posedge clk) begin
    msg_waddr <= MSG_ADDR_W'(s3.bank) * MSG_ADDR_W'(MAX_DEG) + MSG_ADDR_W'(s3.pos);
  end

  assign msg_wdata.hard = hard4;
  assign msg_wdata.ext = x4;

  // ---------------------------------------------------------------------------
  // Stage 6: check state write and hand-over
  // ---------------------------------------------------------------------------
  // The write engine registers the hand-over, so it is given a cycle early.
  assign token_next = s5.valid && s5.last;

  for (genvar g = 0; g < STATE_GROUPS; g++) begin : g_state_write
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || abort) begin
        state_we[g] <= 1'b0;
      end else begin
        state_we[g] <= s5.valid && s5.last;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      state_waddr[g] <= s5.row;
    end
  end

endmodule
