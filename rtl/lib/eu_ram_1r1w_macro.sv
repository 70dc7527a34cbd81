// =============================================================================
// eu_ram_1r1w_macro.sv : one-read one-write RAM tiled from fakeregfile macros
// =============================================================================

module eu_ram_1r1w_macro #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  // ---------------------------------------------------------------------------
  // Macro sizes
  // ---------------------------------------------------------------------------
  // KIND_SITE is the LEF footprint grown by the 2 um placement halo on every
  // side, in 0.001 um2
  localparam int KINDS = 3;
  localparam int KIND_DEPTH[KINDS] = '{32, 64, 128};
  localparam int KIND_WIDTH[KINDS] = '{46, 64, 64};
  localparam longint KIND_SITE[KINDS] = '{209664, 395520, 464736};

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int kind_count(int k);
    return tiles(DEPTH, KIND_DEPTH[k]) * tiles(WIDTH, KIND_WIDTH[k]);
  endfunction

  function automatic longint kind_cost(int k);
    return longint'(kind_count(k)) * KIND_SITE[k];
  endfunction

  // Kinds within 10 % of the least placed area count as equal, and among
  // them the one with the fewest macros wins. Each extra row of macros adds
  // a level to the read select.
  function automatic int pick_kind();
    int     best;
    int     count;
    int     best_count;
    longint cost;
    longint best_cost;
    longint least;
    least = kind_cost(0);
    for (int k = 1; k < KINDS; k++) begin
      if (kind_cost(k) < least) begin
        least = kind_cost(k);
      end
    end
    best       = 0;
    best_count = 0;
    best_cost  = 0;
    for (int k = 0; k < KINDS; k++) begin
      count = kind_count(k);
      cost  = kind_cost(k);
      if (cost * 100 <= least * 110 && (best_count == 0 || count < best_count ||
          (count == best_count && cost < best_cost))) begin
        best       = k;
        best_count = count;
        best_cost  = cost;
      end
    end
    return best;
  endfunction

  localparam int KIND = pick_kind();
  localparam int TILE_DEPTH = KIND_DEPTH[KIND];
  localparam int TILE_WIDTH = KIND_WIDTH[KIND];
  localparam int ROWS = tiles(DEPTH, TILE_DEPTH);
  localparam int COLS = tiles(WIDTH, TILE_WIDTH);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * TILE_WIDTH;

  logic [TILE_ADDR_W-1:0]            tile_raddr;
  logic [TILE_ADDR_W-1:0]            tile_waddr;
  logic [     BANK_W-1:0]            rbank;
  logic [     BANK_W-1:0]            wbank;
  logic [     BANK_W-1:0]            rbank_q;
  logic                              read_q;
  logic [      PAD_W-1:0]            wdata_pad;
  logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [      WIDTH-1:0]            hold_q;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  if (ROWS > 1) begin : g_banked
    assign tile_raddr = raddr[TILE_ADDR_W-1:0];
    assign tile_waddr = waddr[TILE_ADDR_W-1:0];
    assign rbank      = BANK_W'(raddr[ADDR_W-1:TILE_ADDR_W]);
    assign wbank      = BANK_W'(waddr[ADDR_W-1:TILE_ADDR_W]);
  end else begin : g_single
    assign tile_raddr = TILE_ADDR_W'(raddr);
    assign tile_waddr = TILE_ADDR_W'(waddr);
    assign rbank      = '0;
    assign wbank      = '0;
  end

  assign wdata_pad = PAD_W'(wdata);

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_re;
    logic row_we;

    assign row_re = re && (rbank == BANK_W'(r));
    assign row_we = we && (wbank == BANK_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      eu_ram_rf_macro #(
          .TILE_DEPTH(TILE_DEPTH),
          .TILE_WIDTH(TILE_WIDTH)
      ) u_tile (
          .clk  (clk),
          .re   (row_re),
          .raddr(tile_raddr),
          .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
          .we   (row_we),
          .waddr(tile_waddr),
          .wdata(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output select and hold
  // ---------------------------------------------------------------------------
  // The macro output is undefined after a cycle without a read, so the last
  // read word is kept in hold_q. read_q has no reset because rdata carries no
  // meaning before the first read.
  always_ff @(posedge clk) begin
    read_q <= re;
    if (re) begin
      rbank_q <= rbank;
    end
    hold_q <= rdata;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Padding bits of the last column are never read
  logic [PAD_W-1:0] selected;
  // verilator lint_on UNUSEDSIGNAL

  assign selected = row_rdata[rbank_q];
  assign rdata    = read_q ? selected[WIDTH-1:0] : hold_q;

endmodule
