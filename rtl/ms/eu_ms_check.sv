// =============================================================================
// eu_ms_check.sv : one lane of the log-sum check node
// =============================================================================

module eu_ms_check
  import eu_pkg::*;
  import eu_ms_pkg::*;
(
    input  logic                         clk,
    input  check_state_t                 state,
    input  logic                         sign,
    input  logic         [    POS_W-1:0] read_pos,
    input  logic                         zero_msg,
    input  logic         [   POST_W-1:0] post,
    input  logic                         term_valid,
    input  logic                         term_first,
    input  logic         [    COL_W-1:0] term_col,
    input  logic         [    POS_W-1:0] term_pos,
    input  logic                         sum_load,
    input  logic         [MSG_MAG_W-1:0] offset,
    output logic         [   POST_W-1:0] ext,
    output logic                         hard,
    output check_hold_t                  hold
);

  localparam int DIFF_W = POST_W + 1;
  localparam logic signed [DIFF_W-1:0] MSG_LIMIT = DIFF_W'((1 << MSG_MAG_W) - 1);
  localparam logic signed [DIFF_W-1:0] POST_LIMIT = DIFF_W'((1 << (POST_W - 1)) - 1);
  localparam int KEY_W = MSG_MAG_W + COL_W;
  localparam int LEAD_W = $clog2(SUM_W);

  // Term sum and the least two keys of the layer so far
  typedef struct packed {
    logic [SUM_W-1:0] total;
    logic [KEY_W-1:0] key1;
    logic [KEY_W-1:0] key2;
    logic [POS_W-1:0] first;
    logic [POS_W-1:0] second;
    logic             parity;
  } acc_t;

  // Twice the base-2 logarithm of v in half steps, from its leading one and
  // the next FRAC_W bits, taken from LOG_BIAS and less the offset
  function automatic logic [MSG_MAG_W-1:0] log_mag(logic [SUM_W-1:0] value,
                                                   logic [MSG_MAG_W-1:0] less);
    logic [      LEAD_W-1:0] lead;
    logic [SUM_W+FRAC_W-1:0] wide;
    logic [      FRAC_W-1:0] frac;
    int                      half_steps;
    int                      mag;
    lead = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (value[b]) begin
        lead = LEAD_W'(b);
      end
    end
    wide       = {value, FRAC_W'(0)};
    frac       = wide[lead+:FRAC_W];
    half_steps = 2 * int'(lead) + int'(frac >= FRAC_W'(3)) + int'(frac >= FRAC_W'(11));
    mag        = LOG_BIAS - half_steps - int'(less);
    if (mag < 0) begin
      mag = 0;
    end else if (mag > MAGS - 1) begin
      mag = MAGS - 1;
    end
    return MSG_MAG_W'(mag);
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic        [    MSG_W-1:0] msg1;
  logic        [    MSG_W-1:0] msg2;
  logic        [    MSG_W-1:0] msg3;
  logic signed [   DIFF_W-1:0] diff;
  logic        [   POST_W-1:0] ext3;
  logic        [    MSG_W-1:0] var3;
  logic        [    MSG_W-1:0] var4;
  logic        [MSG_MAG_W-1:0] mag4;
  logic                        negative4;
  logic        [    KEY_W-1:0] key4;
  acc_t                        acc;

  // ---------------------------------------------------------------------------
  // Stage 1: old check message
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [MSG_MAG_W-1:0] mag;
    if (read_pos == state.first) begin
      mag = state.mag1;
    end else if (read_pos == state.second) begin
      mag = state.mag2;
    end else begin
      mag = state.mag0;
    end
    if (zero_msg) begin
      msg1 = '0;
    end else if (sign) begin
      msg1 = -MSG_W'(mag);
    end else begin
      msg1 = MSG_W'(mag);
    end
  end

  // Held for the two rotator stages of the posterior
  always_ff @(posedge clk) begin
    msg2 <= msg1;
    msg3 <= msg2;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: extrinsic value and variable message
  // ---------------------------------------------------------------------------
  always_comb begin
    diff = DIFF_W'(post_t'(post)) - DIFF_W'(msg_t'(msg3));
    if (diff > POST_LIMIT) begin
      ext3 = POST_W'(POST_LIMIT);
    end else if (diff < -POST_LIMIT) begin
      ext3 = POST_W'(-POST_LIMIT);
    end else begin
      ext3 = POST_W'(diff);
    end
    if (diff > MSG_LIMIT) begin
      var3 = MSG_W'(MSG_LIMIT);
    end else if (diff < -MSG_LIMIT) begin
      var3 = MSG_W'(-MSG_LIMIT);
    end else begin
      var3 = MSG_W'(diff);
    end
  end

  always_ff @(posedge clk) begin
    ext  <= ext3;
    var4 <= var3;
    hard <= post[POST_W-1];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: term sum and least two term keys
  // ---------------------------------------------------------------------------
  // A key is the magnitude above the column, so ties go to the lower column
  // whatever the read order.
  assign negative4 = var4[MSG_W-1];
  assign mag4      = negative4 ? MSG_MAG_W'(-var4) : var4[MSG_MAG_W-1:0];
  assign key4      = {mag4, term_col};

  always_ff @(posedge clk) begin
    if (term_valid) begin
      if (term_first) begin
        acc.total  <= SUM_W'(LOG_TERM[mag4]);
        acc.key1   <= key4;
        acc.key2   <= '1;
        acc.first  <= term_pos;
        acc.second <= term_pos;
        acc.parity <= negative4;
      end else begin
        acc.total <= acc.total + SUM_W'(LOG_TERM[mag4]);
        if (key4 < acc.key1) begin
          acc.key1   <= key4;
          acc.key2   <= acc.key1;
          acc.first  <= term_pos;
          acc.second <= acc.first;
        end else if (key4 < acc.key2) begin
          acc.key2   <= key4;
          acc.second <= term_pos;
        end
        acc.parity <= acc.parity ^ negative4;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: magnitudes of the sums
  // ---------------------------------------------------------------------------
  // The magnitudes are mapped before the register, so the hand-over to the
  // write engine starts at a flop. The offset is thus sampled a cycle before
  // the hand-over, which is safe because it changes only between decodes.
  always_ff @(posedge clk) begin
    if (sum_load) begin
      hold.parity <= acc.parity;
      hold.first  <= acc.first;
      hold.second <= acc.second;
      hold.mag0   <= log_mag(acc.total, offset);
      hold.mag1   <= log_mag(acc.total - SUM_W'(LOG_TERM[acc.key1[KEY_W-1:COL_W]]), offset);
      hold.mag2   <= log_mag(acc.total - SUM_W'(LOG_TERM[acc.key2[KEY_W-1:COL_W]]), offset);
    end
  end

endmodule
