// =============================================================================
// eu_slice_pair_formal.sv : eu_slice_pair proof harness
// =============================================================================

`include "eu_formal_common.svh"

module eu_slice_pair_formal #(
    parameter int WIDTH = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [1:0]            in_valid,
    input logic [1:0][WIDTH-1:0] in_data,
    input logic [1:0]            out_ready,
    input logic                  pick,
    input logic                  pick_port
);

  localparam int CNT_W = 3;

  logic [      1:0]            in_ready;
  logic [      1:0]            out_valid;
  logic [      1:0][WIDTH-1:0] out_data;
  logic [      1:0][      1:0] behind;
  logic [      1:0]            push;
  logic [      1:0]            pop;
  logic [      1:0][CNT_W-1:0] held;

  // Tracked word
  logic                        tracking;
  logic                        track_port;
  logic [WIDTH-1:0]            track_data;
  logic [CNT_W-1:0]            ahead;
  logic [CNT_W-1:0]            earlier;
  logic                        at_head;

  `EU_FORMAL_RESET

  eu_slice_pair #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .behind   (behind)
  );

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // ---------------------------------------------------------------------------
  // Words held in each slice
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        held[p] <= held[p] + CNT_W'(push[p]) - CNT_W'(pop[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One word, chosen by the free inputs, with the words of its own port ahead
  // of it and the words of the other port that arrived before it
  // ---------------------------------------------------------------------------
  assign at_head = tracking && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      track_port <= 1'b0;
      ahead      <= '0;
      earlier    <= '0;
    end else if (tracking) begin
      if (at_head && pop[track_port]) begin
        tracking <= 1'b0;
      end else if (pop[track_port]) begin
        ahead <= ahead - 1'b1;
      end
      if (pop[!track_port] && (earlier != '0)) begin
        earlier <= earlier - 1'b1;
      end
    end else if (pick && push[pick_port]) begin
      tracking   <= 1'b1;
      track_port <= pick_port;
      ahead      <= held[pick_port] - CNT_W'(pop[pick_port]);
      earlier    <= held[!pick_port] - CNT_W'(pop[!pick_port]) + CNT_W'(pick_port && push[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && pick && push[pick_port]) begin
      track_data <= in_data[pick_port];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      a_held_bound_0 : assert (held[0] <= CNT_W'(2));
      a_held_bound_1 : assert (held[1] <= CNT_W'(2));
      a_valid_held_0 : assert (out_valid[0] == (held[0] != '0));
      a_valid_held_1 : assert (out_valid[1] == (held[1] != '0));
      a_ready_room_0 : assert (in_ready[0] == (held[0] < CNT_W'(2)));
      a_ready_room_1 : assert (in_ready[1] == (held[1] < CNT_W'(2)));
      a_one_behind : assert (!(behind[0] != '0 && behind[1] != '0));
      if (at_head) begin
        a_head_valid : assert (out_valid[track_port]);
        a_head_data : assert (out_data[track_port] == track_data);
        a_head_behind : assert (CNT_W'(behind[track_port]) == earlier);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      c_behind_two : cover (at_head && earlier == CNT_W'(2) && track_port);
      c_behind_two_first : cover (at_head && earlier == CNT_W'(2) && !track_port);
      c_tie_second : cover (at_head && track_port && earlier != '0 && pop == 2'b01);
      c_both_full : cover (held[0] == CNT_W'(2) && held[1] == CNT_W'(2) && pop == 2'b11);
    end
  end

endmodule
