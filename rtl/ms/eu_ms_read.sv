// =============================================================================
// eu_ms_read.sv : min-sum read engine and check-node minimum search
// =============================================================================

module eu_ms_read
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic                        abort,
    input  logic       [ITER_CNT_W-1:0] limit,
    input  logic       [ MSG_MAG_W-1:0] offset,
    input  logic                        layer_done,
    input  logic                        commit,
    input  logic       [     COL_W-1:0] commit_col,
    output logic                        post_re,
    output logic       [     COL_W-1:0] post_col,
    input  post_vec_t                   post_rdata,
    output logic                        sign_re,
    output logic       [    SIDX_W-1:0] sign_raddr,
    input  logic       [         Z-1:0] sign_rdata,
    output logic                        state_re,
    output logic       [   LAYER_W-1:0] state_raddr,
    input  state_vec_t                  state_rdata,
    output logic                        state_we,
    output logic       [   LAYER_W-1:0] state_waddr,
    output state_vec_t                  state_wdata,
    output logic                        msg_we,
    output logic       [MSG_ADDR_W-1:0] msg_waddr,
    output msg_word_t                   msg_wdata,
    output logic                        token,
    output hold_vec_t                   token_state,
    output logic       [ BASE_COLS-1:0] pending
);

  localparam logic [SIDX_W-1:0] LAST_SIDX = SIDX_W'(SCHED_LEN - 1);
  localparam logic [MSG_MAG_W-1:0] MAG_MAX = '1;
  localparam int DIFF_W = POST_W + 1;
  localparam logic signed [DIFF_W-1:0] MSG_LIMIT = DIFF_W'((1 << MSG_MAG_W) - 1);

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               zero_msg;
    logic [POS_W-1:0]   pos;
    logic [LAYER_W-1:0] layer;
    logic [BANK_W-1:0]  bank;
    logic [SHIFT_W-1:0] shift;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                       active;
  logic      [    SIDX_W-1:0] sidx;
  logic      [ITER_CNT_W-1:0] iteration;
  logic      [    BANK_W-1:0] bank;
  logic      [           1:0] in_flight;

  logic      [     COL_W-1:0] entry_col;
  logic      [   SHIFT_W-1:0] entry_shift;
  logic      [   LAYER_W-1:0] entry_layer;
  logic      [     POS_W-1:0] entry_pos;
  logic                       entry_first;
  logic                       entry_last;
  logic                       window_ok;
  logic                       issue;

  stage_t                     s1;
  stage_t                     s2;
  stage_t                     s3;
  stage_t                     s4;
  // Stage 5 uses the layer and the end flags only
  // verilator lint_off UNUSEDSIGNAL
  stage_t                     s5;
  // verilator lint_on UNUSEDSIGNAL

  msg_vec_t                   r1_msg;
  msg_vec_t                   r2_msg;
  msg_vec_t                   r3_msg;
  post_vec_t                  r3_post;
  msg_vec_t                   q3;
  logic      [         Z-1:0] hard3;
  msg_vec_t                   q4;
  logic      [         Z-1:0] hard4;
  hold_vec_t                  acc;

  // ---------------------------------------------------------------------------
  // Schedule walk
  // ---------------------------------------------------------------------------
  assign entry_col   = eu_code_pkg::SCHED_COL[sidx];
  assign entry_shift = eu_code_pkg::SCHED_SHIFT[sidx];
  assign entry_layer = eu_code_pkg::SCHED_ROW[sidx];
  assign entry_pos   = eu_code_pkg::SCHED_POS[sidx];
  assign entry_first = eu_code_pkg::SCHED_FIRST[sidx];
  assign entry_last  = eu_code_pkg::SCHED_LAST[sidx];

  // The first read of a layer needs a free message bank, and its last read a
  // free hold register in the write engine, so three layers at most are open.
  assign window_ok   = !(entry_first || entry_last) || (in_flight != 2'd3);
  assign issue       = active && !pending[entry_col] && window_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active    <= 1'b0;
      sidx      <= '0;
      iteration <= '0;
      bank      <= '0;
    end else if (start) begin
      active    <= 1'b1;
      sidx      <= '0;
      iteration <= '0;
      bank      <= '0;
    end else if (issue) begin
      sidx <= (sidx == LAST_SIDX) ? '0 : sidx + 1'b1;
      if (entry_last) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 2'(issue && entry_first) - 2'(layer_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending-write scoreboard
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      pending <= '0;
    end else begin
      for (int c = 0; c < BASE_COLS; c++) begin
        if (issue && int'(entry_col) == c) begin
          pending[c] <= 1'b1;
        end else if (commit && int'(commit_col) == c) begin
          pending[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory reads
  // ---------------------------------------------------------------------------
  assign post_re     = issue;
  assign post_col    = entry_col;
  assign sign_re     = issue;
  assign sign_raddr  = sidx;
  assign state_re    = issue && entry_first;
  assign state_raddr = entry_layer;

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s1 <= '0;
      s2 <= '0;
      s3 <= '0;
      s4 <= '0;
      s5 <= '0;
    end else begin
      s1 <= '{
          valid: issue,
          first: entry_first,
          last: entry_last,
          zero_msg: (iteration == '0),
          pos: entry_pos,
          layer: entry_layer,
          bank: bank,
          shift: entry_shift
      };
      s2 <= s1;
      s3 <= s2;
      s4 <= s3;
      s5 <= s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: old check messages and posterior rotation
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < Z; m++) begin
      logic [MSG_MAG_W-1:0] mag;
      mag = (s1.pos == state_rdata[m].index) ? state_rdata[m].mag2 : state_rdata[m].mag1;
      if (s1.zero_msg) begin
        r1_msg[m] = '0;
      end else if (sign_rdata[m]) begin
        r1_msg[m] = -MSG_W'(mag);
      end else begin
        r1_msg[m] = MSG_W'(mag);
      end
    end
  end

  eu_ms_lane_rot #(
      .LANES (Z),
      .LANE_W(POST_W),
      .PIPE  (2)
  ) u_rotate (
      .clk  (clk),
      .in   (post_rdata),
      .shift(s1.shift),
      .out  (r3_post)
  );

  always_ff @(posedge clk) begin
    r2_msg <= r1_msg;
    r3_msg <= r2_msg;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: variable messages
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < Z; m++) begin
      logic signed [DIFF_W-1:0] diff;
      diff = DIFF_W'(post_t'(r3_post[m])) - DIFF_W'(msg_t'(r3_msg[m]));
      if (diff > MSG_LIMIT) begin
        q3[m] = MSG_W'(MSG_LIMIT);
      end else if (diff < -MSG_LIMIT) begin
        q3[m] = MSG_W'(-MSG_LIMIT);
      end else begin
        q3[m] = MSG_W'(diff);
      end
      hard3[m] = r3_post[m][POST_W-1];
    end
  end

  always_ff @(posedge clk) begin
    q4    <= q3;
    hard4 <= hard3;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: message buffer write and minimum search
  // ---------------------------------------------------------------------------
  always_comb begin
    msg_we         = s4.valid;
    msg_waddr      = MSG_ADDR_W'(s4.bank) * MSG_ADDR_W'(MAX_DEG) + MSG_ADDR_W'(s4.pos);
    msg_wdata.hard = hard4;
    msg_wdata.msg  = q4;
  end

  always_ff @(posedge clk) begin
    if (s4.valid) begin
      for (int m = 0; m < Z; m++) begin
        logic [MSG_MAG_W-1:0] mag;
        logic                 negative;
        negative = q4[m][MSG_W-1];
        mag      = negative ? MSG_MAG_W'(-q4[m]) : q4[m][MSG_MAG_W-1:0];
        if (s4.first) begin
          acc[m].mag1   <= mag;
          acc[m].mag2   <= MAG_MAX;
          acc[m].index  <= s4.pos;
          acc[m].parity <= negative;
        end else begin
          if (mag < acc[m].mag1) begin
            acc[m].mag1  <= mag;
            acc[m].mag2  <= acc[m].mag1;
            acc[m].index <= s4.pos;
          end else if (mag < acc[m].mag2) begin
            acc[m].mag2 <= mag;
          end
          acc[m].parity <= acc[m].parity ^ negative;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: offset, stored check state and hand-over
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < Z; m++) begin
      token_state[m].parity = acc[m].parity;
      token_state[m].index  = acc[m].index;
      token_state[m].mag1   = (acc[m].mag1 > offset) ? acc[m].mag1 - offset : '0;
      token_state[m].mag2   = (acc[m].mag2 > offset) ? acc[m].mag2 - offset : '0;
      state_wdata[m].index  = acc[m].index;
      state_wdata[m].mag1   = token_state[m].mag1;
      state_wdata[m].mag2   = token_state[m].mag2;
    end
  end

  assign token       = s5.valid && s5.last;
  assign state_we    = token;
  assign state_waddr = s5.layer;

endmodule
