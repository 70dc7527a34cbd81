// =============================================================================
// tb_gate_enc.sv : eu_enc netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_enc;
  import eu_pkg::*;

  localparam int IDLE_CYCLES = 20;
  localparam int OUTPUT_WAIT = 2_000;
  localparam int WATCHDOG = 8_000;
  localparam int SHORT_BEATS = 10;
  localparam int STALL_EVERY = 7;

  `include "eu_gate_unit.svh"

  localparam logic [WTAG_W-1:0] FULL_TAG = 16'hC0DE;
  localparam logic [WTAG_W-1:0] SHORT_TAG = 16'h0BAD;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------

  logic                    in_tvalid;
  logic                    in_tready;
  logic       [BEAT_W-1:0] in_tdata;
  logic       [WTAG_W-1:0] in_tid;
  logic                    in_tlast;
  logic                    out_tvalid;
  logic                    out_tready;
  logic       [BEAT_W-1:0] out_tdata;
  logic       [WTAG_W-1:0] out_tid;
  logic                    out_tuser;
  logic                    out_tlast;
  eu_enc_evt_t             evt;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_in_tvalid (in_tvalid),
      .enc_in_tready (in_tready),
      .enc_in_tdata  (in_tdata),
      .enc_in_tid    (in_tid),
      .enc_in_tlast  (in_tlast),
      .enc_out_tvalid(out_tvalid),
      .enc_out_tready(out_tready),
      .enc_out_tdata (out_tdata),
      .enc_out_tid   (out_tid),
      .enc_out_tuser (out_tuser),
      .enc_out_tlast (out_tlast),
      .evt           (evt)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check_known(input string phase);
    check_x(!$isunknown(in_tready) && !$isunknown(out_tvalid) && !$isunknown(evt), $sformatf(
          "%s: in_tready %b, out_tvalid %b, evt %b", phase, in_tready, out_tvalid, evt));
    if (out_tvalid === 1'b1) begin
      check_x(!$isunknown(out_tlast) && !$isunknown(out_tuser) && !$isunknown(out_tid), $sformatf(
            "%s: out tlast %b tuser %b tid %h", phase, out_tlast, out_tuser, out_tid));
    end
  endtask

  // Input beat b of a codeword, with the metadata beat zero above META_W
  function automatic logic [BEAT_W-1:0] input_beat(input logic [WTAG_W-1:0] tag, input int b);
    logic [BEAT_W-1:0] data;
    logic [31:0] word;
    for (int w = 0; w < BEAT_W; w += 32) begin
      word = {tag, 8'(b), 8'(w / 32)} * 32'd2246822519;
      data[w+:32] = word ^ (word >> 13);
    end
    if (b == META_BEAT) begin
      for (int lane = META_W; lane < BEAT_W; lane++) begin
        data[lane] = 1'b0;
      end
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Output watch
  // ---------------------------------------------------------------------------
  // The output is stalled every STALL_EVERY-th cycle. The bench drives at the
  // falling edge, so a take seen there happens at the next rising edge.
  int               out_beats;
  int               codewords;
  int               data_errors;
  int               length_errors;
  int               done_events;
  logic [WTAG_W-1:0] last_tag;
  logic             last_user;
  logic [BEAT_W-1:0] meta_beat;

  always @(negedge clk) begin
    if (watch) begin
      if ((out_tvalid === 1'b1) && (out_tready === 1'b1)) begin
        if ((out_tid === FULL_TAG) && (out_beats < META_BEAT)) begin
          data_errors = data_errors + int'(out_tdata !== input_beat(FULL_TAG, out_beats));
        end
        if ((out_tid === FULL_TAG) && (out_beats == META_BEAT)) begin
          data_errors = data_errors + int'(out_tdata[META_W-1:0] !== meta_beat[META_W-1:0]);
        end
        check(out_tlast === (out_beats == LAST_BEAT), $sformatf(
              "tlast %b on output beat %0d", out_tlast, out_beats));
        if (out_tlast === 1'b1) begin
          codewords = codewords + 1;
          last_tag  = out_tid;
          last_user = out_tuser;
          out_beats = 0;
        end else begin
          out_beats = out_beats + 1;
        end
      end
      length_errors = length_errors + int'(evt.length_error === 1'b1);
      done_events   = done_events + int'(evt.done === 1'b1);
      out_tready    = (cycle % STALL_EVERY) != 0;
    end
  end

  // One input codeword of a given length, each beat held until taken
  task automatic send(input logic [WTAG_W-1:0] tag, input int beats);
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      in_tvalid = 1'b1;
      in_tdata  = input_beat(tag, b);
      in_tid    = tag;
      in_tlast  = (b == beats - 1);
      @(posedge clk);
      while (in_tready !== 1'b1) begin
        @(posedge clk);
      end
    end
    @(negedge clk);
    in_tvalid = 1'b0;
    in_tlast  = 1'b0;
  endtask

  task automatic wait_codewords(input int count);
    int waited;
    waited = 0;
    while ((codewords < count) && (waited < OUTPUT_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    in_tvalid  = 1'bx;
    in_tdata   = 'x;
    in_tid     = 'x;
    in_tlast   = 1'bx;
    out_tready = 1'bx;
  endtask

  task automatic drive_reset();
    in_tvalid  <= 1'b0;
    in_tdata   <= '0;
    in_tid     <= '0;
    in_tlast   <= 1'b0;
    out_tready <= 1'b0;
  endtask

  task automatic check_idle();
    check(out_tvalid === 1'b0, "output after reset");
    check(evt === '0, $sformatf("event %b after reset", evt));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    out_beats     = 0;
    codewords     = 0;
    data_errors   = 0;
    length_errors = 0;
    done_events   = 0;
    meta_beat     = input_beat(FULL_TAG, META_BEAT);

    reset();
    idle_after_reset();

    // A codeword of the host format, then one that ends early
    watch = 1'b1;
    send(FULL_TAG, HOST_BEATS);
    wait_codewords(1);
    check(codewords == 1, $sformatf("%0d codewords for one input", codewords));
    check((last_tag === FULL_TAG) && (last_user === 1'b0), $sformatf(
          "last beat tid %h tuser %b", last_tag, last_user));
    check(data_errors == 0, $sformatf("%0d systematic beats differ from the input", data_errors));

    send(SHORT_TAG, SHORT_BEATS);
    wait_codewords(2);
    check(codewords == 2, $sformatf("%0d codewords for two inputs", codewords));
    check((last_tag === SHORT_TAG) && (last_user === 1'b1), $sformatf(
          "short input: last beat tid %h tuser %b", last_tag, last_user));
    repeat (IDLE_CYCLES) @(posedge clk);
    check(length_errors == 1, $sformatf("%0d length error events", length_errors));
    check(done_events == 2, $sformatf("%0d done events", done_events));

    finish_bench();
  end

endmodule
