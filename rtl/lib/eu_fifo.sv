// =============================================================================
// eu_fifo.sv : FIFO with first-word fall-through
// =============================================================================

module eu_fifo #(
    parameter int WIDTH        = 8,
    parameter int DEPTH        = 2,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int FLOP_LIMIT = 4096;

  // Arrays over 4,096 bits are held in a RAM, because synthesis refuses a
  // flop memory of that size. ALWAYS_MACRO takes the RAM form at any size,
  // with the RAM in macros where the build has them.
  if (ALWAYS_MACRO || DEPTH * WIDTH > FLOP_LIMIT) begin : g_ram
    eu_fifo_ram #(
        .WIDTH       (WIDTH),
        .DEPTH       (DEPTH),
        .ALWAYS_MACRO(ALWAYS_MACRO)
    ) u_ram (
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
  end else begin : g_flop
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int CNT_W = $clog2(DEPTH + 1);
    localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
    localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

    logic [WIDTH-1:0] mem    [DEPTH];
    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;
    logic             push;
    logic             pop;

    // Handshake
    assign out_valid = (count != '0);
    assign in_ready  = (count != FULL_CNT) || out_ready;
    assign push      = in_valid && in_ready;
    assign pop       = out_valid && out_ready;
    assign out_data  = mem[rd_ptr];

    // Pointers and count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        count  <= '0;
      end else begin
        if (push) begin
          wr_ptr <= (wr_ptr == LAST_PTR) ? '0 : wr_ptr + 1'b1;
        end
        if (pop) begin
          rd_ptr <= (rd_ptr == LAST_PTR) ? '0 : rd_ptr + 1'b1;
        end
        if (push && !pop) begin
          count <= count + 1'b1;
        end else if (pop && !push) begin
          count <= count - 1'b1;
        end
      end
    end

    // Storage
    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end
  end

endmodule
