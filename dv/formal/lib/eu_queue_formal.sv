// =============================================================================
// eu_queue_formal.sv : eu_fifo, eu_fifo_ram, eu_fifo_head and eu_skid harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_queue_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3,
    parameter int KIND  = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  localparam int KIND_FLOP = 0;
  localparam int KIND_RAM = 1;
  localparam int KIND_SKID = 2;
  localparam int KIND_HEAD = 3;
  localparam int CAPACITY = (KIND == KIND_SKID) ? 2 : DEPTH;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int HELD_W = $clog2(CAPACITY + 2);

  logic              in_ready;
  logic              out_valid;
  logic [ WIDTH-1:0] out_data;
  logic [ CNT_W-1:0] count;
  logic              push;
  logic              pop;
  logic [HELD_W-1:0] held;
  logic              tracking;
  logic              due;
  logic              match;
  logic              stalled;
  logic [ WIDTH-1:0] stalled_data;
  logic              next_valid;
  logic [ WIDTH-1:0] next_data;

  `EU_FORMAL_RESET

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  if (KIND == KIND_RAM) begin : g_ram
    eu_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
    assign next_valid = 1'b0;
    assign next_data  = '0;
  end else if (KIND == KIND_SKID) begin : g_skid
    eu_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count      = '0;
    assign next_valid = 1'b0;
    assign next_data  = '0;
  end else if (KIND == KIND_HEAD) begin : g_head
    eu_fifo_head #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_ready  (in_ready),
        .in_data   (in_data),
        .out_valid (out_valid),
        .out_ready (out_ready),
        .out_data  (out_data),
        .count     (count),
        .next_valid(next_valid),
        .next_data (next_data)
    );
  end else begin : g_flop
    eu_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
    assign next_valid = 1'b0;
    assign next_data  = '0;
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Symbolic word, chosen by the free input pick
  // ---------------------------------------------------------------------------
  eu_order_track #(
      .WIDTH(WIDTH),
      .LIMIT(CAPACITY)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .pick    (pick),
      .push    (push),
      .in_data (in_data),
      .pop     (pop),
      .out_data(out_data),
      .held    (held),
      .tracking(tracking),
      .due     (due),
      .match   (match)
  );

  `EU_FORMAL_STALL(stalled, stalled_data, out_valid, out_ready, out_data)

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_order : assert (!due || match);
      a_tracked_held : assert (!tracking || held != '0);
      a_no_underflow : assert (!pop || held != '0);
      a_held_bound : assert (int'(held) <= CAPACITY);
      a_valid_held : assert (out_valid == (held != '0));
      a_out_stable : assert (!stalled || (out_valid && out_data == stalled_data));
    end
  end

  if (KIND == KIND_SKID) begin : g_skid_ready
    always_comb begin
      if (started && rst_n) begin
        a_ready_room : assert (in_ready == (int'(held) < CAPACITY));
      end
    end
  end else begin : g_count
    always_comb begin
      if (started && rst_n) begin
        a_count_model : assert (int'(count) == int'(held));
        c_full_pass : cover (push && pop && int'(held) == CAPACITY);
      end
    end
  end

  // The next head of the registered form is the head of the following cycle
  if (KIND == KIND_HEAD) begin : g_next
    logic             ran;
    logic             ahead_valid;
    logic [WIDTH-1:0] ahead_data;

    always_ff @(posedge clk) begin
      ran         <= started && rst_n;
      ahead_valid <= next_valid;
      ahead_data  <= next_data;
    end

    always_comb begin
      if (started && rst_n && ran) begin
        a_next_valid : assert (out_valid == ahead_valid);
        a_next_data : assert (!out_valid || out_data == ahead_data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_full_order : cover (due && int'(held) == CAPACITY);
      c_stalled : cover (due && stalled);
    end
  end

endmodule
