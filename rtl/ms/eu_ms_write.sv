// =============================================================================
// eu_ms_write.sv : min-sum write engine and posterior update
// =============================================================================

module eu_ms_write
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic                                     abort,
    input  logic                                     token_next,
    input  hold_vec_t                                token_state,
    input  logic                                     release_next,
    output logic                                     msg_re,
    output logic       [MSG_ADDR_W-1:0]              msg_raddr,
    input  msg_word_t                                msg_rdata,
    output logic                                     sign_we,
    output logic       [    SIDX_W-1:0]              sign_waddr,
    output logic       [         Z-1:0]              sign_wdata,
    output logic                                     post_we,
    output logic       [     COL_W-1:0]              post_col,
    output post_vec_t                                post_wdata,
    output write_tag_t [WRITE_TAGS-1:0]              write_tags,
    output logic                                     layer_done,
    output logic                                     upd_valid,
    output logic       [   LAYER_W-1:0]              upd_row,
    output logic       [OTHER_ROWS-1:0]              upd_other_valid,
    output logic       [OTHER_ROWS-1:0][LAYER_W-1:0] upd_other_row,
    output logic       [OTHER_ROWS-1:0][SHIFT_W-1:0] upd_other_shift,
    output logic       [         Z-1:0]              upd_delta,
    output logic                                     upd_check
);

  localparam logic [SIDX_W-1:0] LAST_SLOT = SIDX_W'(SCHED_LEN - 1);
  localparam logic [LAYER_W-1:0] LAST_LAYER = LAYER_W'(BASE_ROWS - 1);
  localparam logic signed [POST_W:0] POST_LIMIT = (POST_W + 1)'((1 << (POST_W - 1)) - 1);

  typedef struct packed {
    logic               valid;
    logic               check;
    logic               hold;
    logic [POS_W-1:0]   pos;
    logic [LAYER_W-1:0] row;
    logic [SIDX_W-1:0]  slot;
    logic [SIDX_W-1:0]  sidx;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  hold_vec_t                               hold_even;
  hold_vec_t                               hold_odd;
  hold_vec_t                               hold_sel;
  logic                                    token;
  logic                                    release_iter;
  logic                                    hold_wr;
  logic                                    hold_rd;
  logic      [           1:0]              tokens;
  logic      [    SIDX_W-1:0]              slot;
  logic      [   LAYER_W-1:0]              layer;
  logic      [    BANK_W-1:0]              bank;
  logic                                    slot_last;
  logic                                    issue;
  logic                                    waiting;

  stage_t                                  w1;
  stage_t                                  w2;
  stage_t                                  w3;
  // Stage 4 uses the column and the valid flag only
  // verilator lint_off UNUSEDSIGNAL
  stage_t                                  w4;
  // verilator lint_on UNUSEDSIGNAL

  post_vec_t                               p1;
  logic      [         Z-1:0]              sign1;
  logic      [         Z-1:0]              delta1;
  post_vec_t                               p2;
  logic      [         Z-1:0]              sign2;
  logic      [         Z-1:0]              delta2;
  logic      [   SHIFT_W-1:0]              back_shift;
  logic      [OTHER_ROWS-1:0]              other_valid2;
  logic      [OTHER_ROWS-1:0][LAYER_W-1:0] other_row2;
  logic      [OTHER_ROWS-1:0][SHIFT_W-1:0] other_shift2;

  // ---------------------------------------------------------------------------
  // Hand-over and iteration release
  // ---------------------------------------------------------------------------
  // Both arrive a cycle early and are registered here, so no input reaches
  // layer_done or msg_re in the cycle it changes.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      token <= 1'b0;
    end else begin
      token <= token_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_iter <= 1'b0;
    end else begin
      release_iter <= release_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold registers for the check state of finished layers
  // ---------------------------------------------------------------------------
  // Two plain registers rather than an array, so that synthesis keeps them
  // as flops instead of inferring a 14,336-bit memory
  always_ff @(posedge clk) begin
    if (token && !hold_wr) begin
      hold_even <= token_state;
    end
    if (token && hold_wr) begin
      hold_odd <= token_state;
    end
  end

  assign hold_sel = w1.hold ? hold_odd : hold_even;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      hold_wr <= 1'b0;
      tokens  <= '0;
    end else begin
      if (token) begin
        hold_wr <= !hold_wr;
      end
      tokens <= tokens + 2'(token) - 2'(issue && slot_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot walk
  // ---------------------------------------------------------------------------
  // layer counts positions in LAYER_ORDER, and an iteration ends at the last
  // one. The syndrome and the scoreboard tags take the base row of the
  // position, looked up into stage 1.
  assign slot_last  = eu_code_pkg::WRITE_LAST[slot];

  // A token can be used in the cycle it arrives because the hold register is
  // first read one cycle later.
  assign issue      = (tokens != '0 || token) && (!waiting || release_iter);
  assign layer_done = issue && slot_last;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      slot    <= '0;
      layer   <= '0;
      bank    <= '0;
      hold_rd <= 1'b0;
      waiting <= 1'b0;
    end else begin
      if (release_iter) begin
        waiting <= 1'b0;
      end
      if (issue) begin
        slot <= (slot == LAST_SLOT) ? '0 : slot + 1'b1;
        if (slot_last) begin
          layer   <= (layer == LAST_LAYER) ? '0 : layer + 1'b1;
          bank    <= (bank == BANK_W'(MSG_BANKS - 1)) ? '0 : bank + 1'b1;
          hold_rd <= !hold_rd;
          if (layer == LAST_LAYER) begin
            waiting <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: message buffer read
  // ---------------------------------------------------------------------------
  assign msg_re = issue;
  assign msg_raddr = MSG_ADDR_W'(bank) * MSG_ADDR_W'(MAX_DEG) + MSG_ADDR_W'(eu_code_pkg::WRITE_POS[slot]);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      w1 <= '0;
      w2 <= '0;
      w3 <= '0;
      w4 <= '0;
    end else begin
      w1 <= '{
          valid: issue,
          check: slot_last && (layer == LAST_LAYER),
          hold: hold_rd,
          pos: eu_code_pkg::WRITE_POS[slot],
          row: LAYER_W'(eu_code_pkg::LAYER_ORDER[layer]),
          slot: slot,
          sidx: eu_code_pkg::WRITE_SIDX[slot],
          col: eu_code_pkg::WRITE_COL[slot],
          shift: eu_code_pkg::WRITE_SHIFT[slot]
      };
      w2 <= w1;
      w3 <= w2;
      w4 <= w3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: new check messages and posteriors
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < Z; m++) begin
      logic        [MSG_MAG_W-1:0] mag;
      logic                        negative;
      logic signed [     POST_W:0] sum;
      post_t                       ext;
      check_hold_t                 state;
      state = hold_sel[m];
      ext   = msg_rdata.ext[m];
      if (w1.pos == state.first) begin
        mag = state.mag1;
      end else if (w1.pos == state.second) begin
        mag = state.mag2;
      end else begin
        mag = state.mag0;
      end
      negative = state.parity ^ ext[POST_W-1];
      sum      = (POST_W + 1)'(ext) + (negative ? -(POST_W + 1)'(mag) : (POST_W + 1)'(mag));
      if (sum > POST_LIMIT) begin
        p1[m] = POST_W'(POST_LIMIT);
      end else if (sum < -POST_LIMIT) begin
        p1[m] = POST_W'(-POST_LIMIT);
      end else begin
        p1[m] = POST_W'(sum);
      end
      sign1[m]  = negative;
      delta1[m] = p1[m][POST_W-1] ^ msg_rdata.hard[m];
    end
  end

  // Rows of the column for the syndrome, looked up a stage early
  always_ff @(posedge clk) begin
    p2     <= p1;
    sign2  <= sign1;
    delta2 <= delta1;
    for (int o = 0; o < OTHER_ROWS; o++) begin
      other_valid2[o] <= eu_code_pkg::WRITE_OTHER_VALID[w1.slot][o];
      other_row2[o]   <= eu_code_pkg::WRITE_OTHER_ROW[w1.slot][o];
      other_shift2[o] <= eu_code_pkg::WRITE_OTHER_SHIFT[w1.slot][o];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: message signs, syndrome update and rotation back to bit order
  // ---------------------------------------------------------------------------
  assign sign_we    = w2.valid;
  assign sign_waddr = w2.sidx;
  assign sign_wdata = sign2;

  assign upd_valid  = w2.valid;
  assign upd_row    = w2.row;
  assign upd_other_valid = other_valid2;
  assign upd_other_row   = other_row2;
  assign upd_other_shift = other_shift2;
  assign upd_delta  = delta2;
  assign upd_check  = w2.check;

  assign back_shift = -w2.shift;

  eu_ms_lane_rot #(
      .LANES (Z),
      .LANE_W(POST_W),
      .PIPE  (2)
  ) u_rotate (
      .clk  (clk),
      .in   (p2),
      .shift(back_shift),
      .out  (post_wdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: posterior write
  // ---------------------------------------------------------------------------
  // The RAM port is registered in eu_ms from the stage 3 tag, and post_we
  // marks the write landing for the scoreboard.
  assign post_we = w4.valid;
  assign post_col = w4.col;

  // Writes of stages 1 to 3, looked up by the read engine
  assign write_tags[0] = '{valid: w1.valid, row: w1.row, col: w1.col};
  assign write_tags[1] = '{valid: w2.valid, row: w2.row, col: w2.col};
  assign write_tags[2] = '{valid: w3.valid, row: w3.row, col: w3.col};

endmodule
