// =============================================================================
// eu_regs_patrol.sv : patrol control, status and list registers
// =============================================================================

module eu_regs_patrol
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  eu_regs_bus_t                     bus,
    output logic                             hit,
    output logic            [APB_DATA_W-1:0] rdata,
    output eu_patrol_cfg_t                   patrol_cfg,
    input  eu_patrol_stat_t                  patrol_stat
);

  localparam int LENGTH_W = LIST_IDX_W + 1;
  localparam int PAGES_W = PAGE_W + 1;
  localparam logic [LENGTH_W-1:0] LENGTH_MAX = LENGTH_W'(PATROL_LIST);
  localparam logic [PAGES_W-1:0] PAGES_MAX = PAGES_W'(1 << PAGE_W);
  localparam int LIST_TAG_W = APB_ADDR_W - LIST_SPAN_LSB;
  localparam logic [LIST_TAG_W-1:0] LIST_TAG = PATROL_LIST_OFFSET[APB_ADDR_W-1:LIST_SPAN_LSB];

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic                               start;
  logic                               stop;
  logic             [   LENGTH_W-1:0] length;
  logic             [    PAGES_W-1:0] pages;
  logic             [    PAGES_W-1:0] pages_used;
  eu_patrol_entry_t [PATROL_LIST-1:0] list;

  logic                               ctrl_sel;
  logic                               pages_sel;
  logic                               status_sel;
  logic                               list_sel;
  logic             [ LIST_IDX_W-1:0] entry;
  logic             [ APB_DATA_W-1:0] image;
  logic             [ APB_DATA_W-1:0] next;
  logic             [   LENGTH_W-1:0] length_next;
  logic             [    PAGES_W-1:0] pages_next;

  // ---------------------------------------------------------------------------
  // Address decode and register image
  // ---------------------------------------------------------------------------
  assign ctrl_sel   = (bus.offset == PATROL_CTRL_OFFSET);
  assign pages_sel  = (bus.offset == PATROL_PAGES_OFFSET);
  assign status_sel = (bus.offset == PATROL_STATUS_OFFSET);
  assign list_sel   = (bus.offset[APB_ADDR_W-1:LIST_SPAN_LSB] == LIST_TAG);
  assign entry      = bus.offset[LIST_SPAN_LSB-1:2];
  assign hit        = ctrl_sel || pages_sel || status_sel || list_sel;

  // START and STOP read as zero
  always_comb begin
    image = '0;
    if (ctrl_sel) begin
      image[PATROL_LENGTH_LSB+:LENGTH_W] = length;
    end
    if (pages_sel) begin
      image[PAGES_W-1:0] = pages;
    end
    if (status_sel) begin
      image[0]                         = patrol_stat.busy;
      image[PATROL_NEXT_LSB+:LENGTH_W] = patrol_stat.next;
      image[PATROL_PASSES_LSB+:16]     = patrol_stat.passes;
    end
    if (list_sel) begin
      image[BLOCK_W-1:0]           = list[entry].block;
      image[PATROL_DIE_LSB+:DIE_W] = list[entry].die;
    end
  end

  assign next = merge(image, bus.wdata, bus.wstrb);

  // A value above its limit is stored as the limit
  assign length_next = (next[PATROL_LENGTH_LSB+:LENGTH_W] > LENGTH_MAX) ? LENGTH_MAX :
                                                                          next[PATROL_LENGTH_LSB+:LENGTH_W];
  assign pages_next = (next[PAGES_W-1:0] > PAGES_MAX) ? PAGES_MAX : next[PAGES_W-1:0];

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // A page count of zero is given to eu_patrol as one, from a flop of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length     <= '0;
      pages      <= PATROL_PAGES_RESET;
      pages_used <= (PATROL_PAGES_RESET == '0) ? PAGES_W'(1) : PATROL_PAGES_RESET;
      list       <= '0;
    end else if (bus.wr) begin
      if (ctrl_sel) begin
        length <= length_next;
      end
      if (pages_sel) begin
        pages      <= pages_next;
        pages_used <= (pages_next == '0) ? PAGES_W'(1) : pages_next;
      end
      if (list_sel) begin
        list[entry].block <= next[BLOCK_W-1:0];
        list[entry].die   <= next[PATROL_DIE_LSB+:DIE_W];
      end
    end
  end

  // Pulses leave a flop so that no APB input reaches eu_patrol in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 1'b0;
      stop  <= 1'b0;
    end else begin
      start <= bus.wr && ctrl_sel && next[PATROL_START_BIT];
      stop  <= bus.wr && ctrl_sel && next[PATROL_STOP_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and configuration outputs
  // ---------------------------------------------------------------------------
  assign rdata = image;

  assign patrol_cfg.start  = start;
  assign patrol_cfg.stop   = stop;
  assign patrol_cfg.length = length;
  assign patrol_cfg.pages  = pages_used;
  assign patrol_cfg.list   = list;

endmodule
