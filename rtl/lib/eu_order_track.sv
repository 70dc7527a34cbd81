// =============================================================================
// eu_order_track.sv : one word tracked through a queue
// =============================================================================

module eu_order_track #(
    parameter int WIDTH = 8,
    parameter int LIMIT = 2,
    parameter int CNT_W = $clog2(LIMIT + 2)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pick,
    input  logic             push,
    input  logic [WIDTH-1:0] in_data,
    input  logic             pop,
    input  logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] held,
    output logic             tracking,
    output logic             due,
    output logic             match
);

  logic [CNT_W-1:0] ahead;
  logic [WIDTH-1:0] tracked_data;

  // The count is one wider than the queue needs, so an overfull queue shows
  // as a count above LIMIT instead of wrapping to a legal value.
  assign due   = tracking && pop && (ahead == '0);
  assign match = (out_data == tracked_data);

  // Words in the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Tracked word and the words ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (tracking) begin
      if (due) begin
        tracking <= 1'b0;
      end else if (pop) begin
        ahead <= ahead - 1'b1;
      end
    end else if (pick && push) begin
      tracking <= 1'b1;
      ahead    <= held - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && pick && push) begin
      tracked_data <= in_data;
    end
  end

endmodule
