// =============================================================================
// eu_ram_rf_macro.sv : one fakeregfile macro chosen by size
// =============================================================================

module eu_ram_rf_macro #(
    parameter int TILE_DEPTH = 32,
    parameter int TILE_WIDTH = 46
) (
    input  logic                          clk,
    input  logic                          re,
    input  logic [$clog2(TILE_DEPTH)-1:0] raddr,
    output logic [        TILE_WIDTH-1:0] rdata,
    input  logic                          we,
    input  logic [$clog2(TILE_DEPTH)-1:0] waddr,
    input  logic [        TILE_WIDTH-1:0] wdata
);

  // Write every bit of the word
  localparam logic [TILE_WIDTH-1:0] FULL_MASK = '1;

  if (TILE_DEPTH == 32 && TILE_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_ram (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FULL_MASK)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_ram (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FULL_MASK)
    );
  end else if (TILE_DEPTH == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_ram (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FULL_MASK)
    );
  end else begin : g_bad_size
    $error("eu_ram_rf_macro: no macro of this size");
  end

endmodule
