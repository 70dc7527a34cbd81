// =============================================================================
// tb_enc.sv : eu_enc against a bit-serial encoder model
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

module tb_enc;
  import eu_pkg::*;

  localparam int HALF = BEAT_W / 2;
  localparam int RATE_CODEWORDS = 6;
  localparam int RANDOM_CODEWORDS = 160;
  localparam int TIMEOUT = 200000;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WTAG_W-1:0] tid;
    logic              last;
  } in_beat_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [WTAG_W-1:0] tid;
    logic              user;
    logic              last;
  } out_beat_t;

  logic                     clk;
  logic                     rst_n;
  logic                     enc_in_tvalid;
  logic                     enc_in_tready;
  logic        [BEAT_W-1:0] enc_in_tdata;
  logic        [WTAG_W-1:0] enc_in_tid;
  logic                     enc_in_tlast;
  logic                     enc_out_tvalid;
  logic                     enc_out_tready;
  logic        [BEAT_W-1:0] enc_out_tdata;
  logic        [WTAG_W-1:0] enc_out_tid;
  logic                     enc_out_tuser;
  logic                     enc_out_tlast;
  eu_enc_evt_t              evt;

  in_beat_t                 in_q           [$];
  out_beat_t                exp_q          [$];
  int                       passed;
  int                       failed;
  int                       in_pct;
  int                       out_pct;
  int                       cycle = 0;
  int                       first_out;
  int                       last_out;
  int                       out_beats;
  int                       done_events;
  int                       length_events;
  int                       bad_expected;
  int                       cw_expected;
  int                       beat_errors;

  eu_enc u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_in_tvalid (enc_in_tvalid),
      .enc_in_tready (enc_in_tready),
      .enc_in_tdata  (enc_in_tdata),
      .enc_in_tid    (enc_in_tid),
      .enc_in_tlast  (enc_in_tlast),
      .enc_out_tvalid(enc_out_tvalid),
      .enc_out_tready(enc_out_tready),
      .enc_out_tdata (enc_out_tdata),
      .enc_out_tid   (enc_out_tid),
      .enc_out_tuser (enc_out_tuser),
      .enc_out_tlast (enc_out_tlast),
      .evt           (evt)
  );

  `EU_UNIT_CLOCK(clk)

  // ---------------------------------------------------------------------------
  // Reference encoder
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic bit_in);
    logic feedback;
    feedback = crc[15] ^ bit_in;
    return {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0);
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      beat[word*32+:32] = $urandom();
    end
    return beat;
  endfunction

  // Builds the 73 expected beats of a codeword from its 65 normalized beats
  task automatic model_codeword(input logic [BEAT_W-1:0] host[65], input logic [WTAG_W-1:0] tid,
                                input bit bad);
    logic      [Z-1:0] col   [eu_pkg::BASE_COLS];
    logic      [Z-1:0] lambda[        BASE_ROWS];
    logic      [ 15:0] crc_a;
    logic      [ 15:0] crc_b;
    logic      [Z-1:0] check;
    out_beat_t         beat;

    crc_a = CRC_INIT;
    crc_b = CRC_INIT;
    for (int b = 0; b < 32; b++) begin
      for (int lane = 0; lane < BEAT_W; lane++) begin
        crc_a = crc_bit(crc_a, host[b][lane]);
        crc_b = crc_bit(crc_b, host[b+32][lane]);
      end
    end
    for (int lane = 0; lane < META_HALF_W; lane++) begin
      crc_a = crc_bit(crc_a, host[64][META_A_LSB+lane]);
      crc_b = crc_bit(crc_b, host[64][META_B_LSB+lane]);
    end

    for (int c = 0; c < 128; c++) begin
      col[c] = host[c/2][(c%2)*Z+:Z];
    end
    col[128] = {crc_b, crc_a, host[64][META_W-1:0]};

    for (int r = 0; r < BASE_ROWS; r++) begin
      lambda[r] = '0;
      for (int c = 0; c <= 128; c++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          for (int m = 0; m < Z; m++) begin
            lambda[r][m] ^= col[c][(m+int'(eu_code_pkg::BASE_SHIFT[r][c]))%Z];
          end
        end
      end
    end

    // Dual-diagonal back substitution, written serially
    col[129] = '0;
    for (int r = 0; r < BASE_ROWS; r++) begin
      col[129] ^= lambda[r];
    end
    for (int m = 0; m < Z; m++) begin
      col[130][m] = lambda[0][m] ^ col[129][(m+1)%Z];
    end
    for (int i = 1; i <= 14; i++) begin
      col[130+i] = lambda[i] ^ col[129+i] ^ ((i == 7) ? col[129] : '0);
    end

    // The model codeword must satisfy every check
    for (int r = 0; r < BASE_ROWS; r++) begin
      check = '0;
      for (int c = 0; c < eu_pkg::BASE_COLS; c++) begin
        if (eu_code_pkg::BASE_NZ[r][c]) begin
          for (int m = 0; m < Z; m++) begin
            check[m] ^= col[c][(m+int'(eu_code_pkg::BASE_SHIFT[r][c]))%Z];
          end
        end
      end
      if (check != '0) begin
        $display("model: row %0d of the reference codeword is not satisfied", r);
        failed++;
      end
    end

    for (int b = 0; b < CW_BEATS; b++) begin
      beat.tid  = tid;
      beat.last = (b == CW_BEATS - 1);
      beat.user = beat.last && bad;
      beat.data = (b == CW_BEATS - 1) ? {{Z{1'b0}}, col[144]} : {col[2*b+1], col[2*b]};
      exp_q.push_back(beat);
    end
    cw_expected++;
    bad_expected += int'(bad);
  endtask

  // Queues one input codeword of the given length (65 is the correct one)
  task automatic add_codeword(input int length);
    logic     [BEAT_W-1:0] host [65];
    logic     [WTAG_W-1:0] tid;
    logic     [BEAT_W-1:0] sent;
    in_beat_t              beat;
    tid = WTAG_W'($urandom());
    for (int b = 0; b < 65; b++) begin
      host[b] = '0;
    end
    for (int b = 0; b < length; b++) begin
      sent = random_beat();
      if (b < 65) begin
        host[b] = sent;
      end
      beat.data = sent;
      beat.tid  = tid;
      beat.last = (b == length - 1);
      in_q.push_back(beat);
    end
    // Lanes above the metadata are ignored on input
    host[64][BEAT_W-1:META_W] = '0;
    model_codeword(host, tid, length != 65);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and monitor
  // ---------------------------------------------------------------------------
  // Input driver holds each beat until it is taken
  initial begin
    in_beat_t next;
    enc_in_tvalid  = 1'b0;
    enc_in_tdata   = '0;
    enc_in_tid     = '0;
    enc_in_tlast   = 1'b0;
    enc_out_tready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (enc_in_tvalid && enc_in_tready) begin
          void'(in_q.pop_front());
        end
        if (!(enc_in_tvalid && !enc_in_tready)) begin
          if (in_q.size() != 0 && $urandom_range(99) < in_pct) begin
            next = in_q[0];
            enc_in_tvalid <= 1'b1;
            enc_in_tdata  <= next.data;
            enc_in_tid    <= next.tid;
            enc_in_tlast  <= next.last;
          end else begin
            enc_in_tvalid <= 1'b0;
          end
        end
        enc_out_tready <= ($urandom_range(99) < out_pct);
      end
    end
  end

  // Output monitor
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n && evt.done) begin
        done_events++;
      end
      if (rst_n && evt.length_error) begin
        length_events++;
      end
      if (rst_n && enc_out_tvalid && enc_out_tready) begin
        if (exp_q.size() == 0) begin
          $display("unexpected output beat at cycle %0d", cycle);
          beat_errors++;
        end else begin
          if (enc_out_tdata !== exp_q[0].data || enc_out_tid !== exp_q[0].tid ||
              enc_out_tuser !== exp_q[0].user || enc_out_tlast !== exp_q[0].last) begin
            if (beat_errors < 10) begin
              $display("beat mismatch at cycle %0d (beat %0d of its codeword)", cycle,
                       (CW_BEATS - exp_q.size() % CW_BEATS) % CW_BEATS);
            end
            beat_errors++;
          end
          void'(exp_q.pop_front());
        end
        if (out_beats == 0) begin
          first_out = cycle;
        end
        last_out = cycle;
        out_beats++;
      end
    end
  end

  task automatic drain(input string phase);
    int waited;
    waited = 0;
    while ((exp_q.size() != 0 || in_q.size() != 0) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (waited >= TIMEOUT) begin
      $display("%s: timeout with %0d beats outstanding", phase, exp_q.size());
      failed++;
    end
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed        = 0;
    failed        = 0;
    out_beats     = 0;
    done_events   = 0;
    length_events = 0;
    bad_expected  = 0;
    cw_expected   = 0;
    beat_errors   = 0;
    in_pct        = 100;
    out_pct       = 100;
    rst_n         = 1'b0;
    repeat (6) @(posedge clk);

    // Full rate: back-to-back codewords leave without a bubble
    for (int n = 0; n < RATE_CODEWORDS; n++) begin
      add_codeword(65);
    end
    rst_n = 1'b1;
    drain("full rate");
    check(beat_errors == 0, "full-rate codewords match the model");
    check(out_beats == RATE_CODEWORDS * CW_BEATS, "full-rate beat count");
    check(last_out - first_out + 1 == RATE_CODEWORDS * CW_BEATS, $sformatf(
          "full-rate output spans %0d cycles for %0d beats", last_out - first_out + 1, out_beats));

    // Random lengths, gaps and backpressure
    in_pct  = 70;
    out_pct = 60;
    for (int n = 0; n < RANDOM_CODEWORDS; n++) begin
      case ($urandom_range(
          9
      ))
        0: add_codeword(1 + $urandom_range(63));
        1: add_codeword(66 + $urandom_range(6));
        default: add_codeword(65);
      endcase
    end
    add_codeword(64);
    add_codeword(1);
    add_codeword(66);
    drain("random");
    check(beat_errors == 0, $sformatf(
          "random codewords match the model (%0d bad beats)", beat_errors));
    check(done_events == cw_expected, $sformatf("done events %0d of %0d", done_events, cw_expected
          ));
    check(length_events == bad_expected, $sformatf(
          "length events %0d of %0d", length_events, bad_expected));
    check(bad_expected > 0, "wrong-length codewords were sent");

    $display("%0d cycles, %0d codewords, %0d with a wrong length", cycle, cw_expected,
             bad_expected);
    `EU_UNIT_SUMMARY("tb_enc", passed, failed)
  end

endmodule
