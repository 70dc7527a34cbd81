// =============================================================================
// eu_ram_1rw_macro.sv : one-port RAM tiled from fakeram7 macros
// =============================================================================

module eu_ram_1rw_macro #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro sizes
  // ---------------------------------------------------------------------------
  // KIND_SITE is the LEF footprint grown by the 2 um placement halo on every
  // side, in 0.001 um2. The liberty areas are nearly proportional to the bits,
  // so on their own they favour hundreds of small macros for a wide bank.
  localparam int KINDS = 9;
  localparam int KIND_DEPTH[KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int KIND_WIDTH[KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint KIND_SITE[KINDS] = '{
      144552,
      171100,
      186300,
      1892300,
      530432,
      568560,
      594780,
      3278000,
      4150698
  };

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

  logic [TILE_ADDR_W-1:0]            tile_addr;
  logic [     BANK_W-1:0]            bank;
  logic [     BANK_W-1:0]            bank_q;
  logic                              read_q;
  logic [      PAD_W-1:0]            wdata_pad;
  logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [      WIDTH-1:0]            hold_q;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  if (ROWS > 1) begin : g_banked
    assign tile_addr = addr[TILE_ADDR_W-1:0];
    assign bank      = BANK_W'(addr[ADDR_W-1:TILE_ADDR_W]);
  end else begin : g_single
    assign tile_addr = TILE_ADDR_W'(addr);
    assign bank      = '0;
  end

  assign wdata_pad = PAD_W'(wdata);

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_ce;

    assign row_ce = en && (bank == BANK_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      eu_ram_sp_macro #(
          .TILE_DEPTH(TILE_DEPTH),
          .TILE_WIDTH(TILE_WIDTH)
      ) u_tile (
          .clk  (clk),
          .ce   (row_ce),
          .we   (we),
          .addr (tile_addr),
          .wdata(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
          .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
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
    read_q <= en && !we;
    if (en && !we) begin
      bank_q <= bank;
    end
    hold_q <= rdata;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Padding bits of the last column are never read
  logic [PAD_W-1:0] selected;
  // verilator lint_on UNUSEDSIGNAL

  assign selected = row_rdata[bank_q];
  assign rdata    = read_q ? selected[WIDTH-1:0] : hold_q;

endmodule
