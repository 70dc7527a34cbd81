// =============================================================================
// eu_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module eu_ram_1r1w #(
    parameter int DEPTH        = 64,
    parameter int WIDTH        = 32,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

`ifdef EU_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  localparam int FLOP_LIMIT = 4096;

  // ALWAYS_MACRO places an array below the limit in macros as well
  if (MACROS && (ALWAYS_MACRO || DEPTH * WIDTH > FLOP_LIMIT)) begin : g_macro
    eu_ram_1r1w_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
