// =============================================================================
// tb_lib_crc.sv : CRC-16 matrices against a bit-serial register
// =============================================================================

`include "dv/unit/lib/eu_unit_common.svh"

// -----------------------------------------------------------------------------
// Bit-serial reference
// -----------------------------------------------------------------------------
package tb_lib_crc_ref_pkg;

  function automatic logic [15:0] serial_bit(input logic [15:0] crc, input logic d);
    logic feedback;
    feedback = crc[15] ^ d;
    return {crc[14:0], 1'b0} ^ (feedback ? eu_pkg::CRC_POLY : 16'h0000);
  endfunction

endpackage

// -----------------------------------------------------------------------------
// Random words through the three matrices at one data width
// -----------------------------------------------------------------------------
module tb_lib_crc_case #(
    parameter int          DATA_W  = 8,
    parameter int unsigned SEED    = 1,
    parameter int          VECTORS = 300
) (
    output logic finished,
    output int   passed,
    output int   failed
);

  import tb_lib_crc_ref_pkg::*;

  logic        [      15:0] crc_in;
  logic        [DATA_W-1:0] data;
  logic        [      15:0] step_out;
  logic        [      15:0] data_out;
  logic        [      15:0] adv_out;
  logic        [      15:0] expect_step;
  logic        [      15:0] expect_data;
  logic        [      15:0] expect_adv;
  int unsigned              rng;

  eu_crc16_step #(
      .DATA_W(DATA_W)
  ) u_step (
      .crc_in (crc_in),
      .data   (data),
      .crc_out(step_out)
  );

  eu_crc16_data #(
      .DATA_W(DATA_W)
  ) u_data (
      .data   (data),
      .contrib(data_out)
  );

  eu_crc16_adv #(
      .DATA_W(DATA_W)
  ) u_adv (
      .crc_in (crc_in),
      .crc_out(adv_out)
  );

  function automatic int unsigned next_rand();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL DATA_W %0d: %s", DATA_W, what);
    end
  endtask

  initial begin
    rng      = SEED;
    passed   = 0;
    failed   = 0;
    finished = 1'b0;
    crc_in   = '0;
    data     = '0;
    #1;

    for (int v = 0; v < VECTORS; v++) begin
      crc_in = 16'(next_rand());
      for (int i = 0; i < DATA_W; i++) begin
        data[i] = next_rand() % 2 == 1;
      end
      // Sparse words and edge values now and then
      if (v % 10 == 1) begin
        data = '0;
        data[next_rand()%DATA_W] = 1'b1;
      end
      if (v == 2) begin
        data = '1;
      end
      #1;

      expect_step = crc_in;
      expect_data = 16'h0000;
      expect_adv  = crc_in;
      for (int i = 0; i < DATA_W; i++) begin
        expect_step = serial_bit(expect_step, data[i]);
        expect_data = serial_bit(expect_data, data[i]);
        expect_adv  = serial_bit(expect_adv, 1'b0);
      end

      check(step_out == expect_step, $sformatf("step %h expected %h", step_out, expect_step));
      check(data_out == expect_data, $sformatf("data %h expected %h", data_out, expect_data));
      check(adv_out == expect_adv, $sformatf("adv %h expected %h", adv_out, expect_adv));
    end
    finished = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top with the project reference values
// -----------------------------------------------------------------------------
module tb_lib_crc;

  import tb_lib_crc_ref_pkg::*;

  localparam int CASES = 7;
  localparam int BEAT_W = eu_pkg::BEAT_W;
  localparam int TAIL_W = eu_pkg::META_HALF_W;
  localparam int ZERO_BEATS = eu_pkg::CRC_A_BEATS;
  localparam int ZERO_BITS = ZERO_BEATS * BEAT_W + TAIL_W;
  localparam int WATCHDOG_PS = 1_000_000;

  logic [CASES-1:0] finished;
  int               passed       [CASES];
  int               failed       [CASES];
  int               own_passed;
  int               own_failed;
  int               total_passed;
  int               total_failed;

  logic [     15:0] beat_crc_in;
  logic [     15:0] beat_crc_out;
  logic [     15:0] tail_crc_in;
  logic [     15:0] tail_crc_out;
  logic [     15:0] byte_crc_out;
  logic [     15:0] serial;
  logic [     15:0] chained;
  logic [      7:0] byte_bits;

  tb_lib_crc_case #(
      .DATA_W(1),
      .SEED  (101)
  ) u_w1 (
      .finished(finished[0]),
      .passed  (passed[0]),
      .failed  (failed[0])
  );
  tb_lib_crc_case #(
      .DATA_W(8),
      .SEED  (102)
  ) u_w8 (
      .finished(finished[1]),
      .passed  (passed[1]),
      .failed  (failed[1])
  );
  tb_lib_crc_case #(
      .DATA_W(16),
      .SEED  (103)
  ) u_w16 (
      .finished(finished[2]),
      .passed  (passed[2]),
      .failed  (failed[2])
  );
  tb_lib_crc_case #(
      .DATA_W(37),
      .SEED  (104)
  ) u_w37 (
      .finished(finished[3]),
      .passed  (passed[3]),
      .failed  (failed[3])
  );
  tb_lib_crc_case #(
      .DATA_W(112),
      .SEED  (105)
  ) u_w112 (
      .finished(finished[4]),
      .passed  (passed[4]),
      .failed  (failed[4])
  );
  tb_lib_crc_case #(
      .DATA_W(512),
      .SEED  (106)
  ) u_w512 (
      .finished(finished[5]),
      .passed  (passed[5]),
      .failed  (failed[5])
  );
  tb_lib_crc_case #(
      .DATA_W(224),
      .SEED  (107)
  ) u_w224 (
      .finished(finished[6]),
      .passed  (passed[6]),
      .failed  (failed[6])
  );

  // Chains for the long zero message
  eu_crc16_step #(
      .DATA_W(BEAT_W)
  ) u_beat (
      .crc_in (beat_crc_in),
      .data   ('0),
      .crc_out(beat_crc_out)
  );

  eu_crc16_step #(
      .DATA_W(TAIL_W)
  ) u_tail (
      .crc_in (tail_crc_in),
      .data   ('0),
      .crc_out(tail_crc_out)
  );

  eu_crc16_step #(
      .DATA_W(8)
  ) u_byte (
      .crc_in (eu_pkg::CRC_INIT),
      .data   (byte_bits),
      .crc_out(byte_crc_out)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      own_passed++;
    end else begin
      own_failed++;
      $display("FAIL: %s", what);
    end
  endtask

  initial begin
    own_passed  = 0;
    own_failed  = 0;
    beat_crc_in = eu_pkg::CRC_INIT;
    tail_crc_in = '0;
    byte_bits   = '0;

    // Empty message
    check(eu_pkg::CRC_INIT == 16'hFFFF, "initial value");
    $display("CRC of the empty message: %h", eu_pkg::CRC_INIT);

    // All-zero message of CRC_A_BEATS beats and one metadata half
    serial = eu_pkg::CRC_INIT;
    for (int i = 0; i < ZERO_BITS; i++) begin
      serial = serial_bit(serial, 1'b0);
    end
    for (int b = 0; b < ZERO_BEATS; b++) begin
      #1;
      beat_crc_in = beat_crc_out;
    end
    tail_crc_in = beat_crc_in;
    #1;
    chained = tail_crc_out;
    $display("CRC of the %0d-bit all-zero message: %h", ZERO_BITS, serial);
    check(ZERO_BITS == 16496, "zero message length");
    check(chained == serial, $sformatf("zero message chained %h serial %h", chained, serial));

    // Byte 0x31 fed least significant bit first
    byte_bits = 8'h31;
    serial    = eu_pkg::CRC_INIT;
    for (int i = 0; i < 8; i++) begin
      serial = serial_bit(serial, byte_bits[i]);
    end
    #1;
    $display("CRC of the 8-bit message 0x31: %h", serial);
    check(byte_crc_out == serial, $sformatf("byte step %h serial %h", byte_crc_out, serial));

    fork
      wait (&finished);
      #(WATCHDOG_PS);
    join_any
    total_passed = own_passed;
    total_failed = own_failed;
    for (int i = 0; i < CASES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    if (!(&finished)) begin
      $display("watchdog expired");
      total_failed++;
    end
    `EU_UNIT_SUMMARY("tb_lib_crc", total_passed, total_failed)
  end

endmodule
