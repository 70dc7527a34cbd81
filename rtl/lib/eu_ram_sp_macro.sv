// =============================================================================
// eu_ram_sp_macro.sv : one fakeram7 macro chosen by size
// =============================================================================

module eu_ram_sp_macro #(
    parameter int TILE_DEPTH = 64,
    parameter int TILE_WIDTH = 21
) (
    input  logic                          clk,
    input  logic                          ce,
    input  logic                          we,
    input  logic [$clog2(TILE_DEPTH)-1:0] addr,
    input  logic [        TILE_WIDTH-1:0] wdata,
    output logic [        TILE_WIDTH-1:0] rdata
);

  if (TILE_DEPTH == 64 && TILE_WIDTH == 21) begin : g_64x21
    fakeram7_64x21 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 25) begin : g_64x25
    fakeram7_64x25 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 28) begin : g_64x28
    fakeram7_64x28 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 34) begin : g_256x34
    fakeram7_256x34 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (TILE_DEPTH == 2048 && TILE_WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_bad_size
    $error("eu_ram_sp_macro: no macro of this size");
  end

endmodule
