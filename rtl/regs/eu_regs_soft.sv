// =============================================================================
// eu_regs_soft.sv : min-sum limits and LLR table registers
// =============================================================================

module eu_regs_soft
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  eu_regs_bus_t                    bus,
    output logic                            hit,
    output logic           [APB_DATA_W-1:0] rdata,
    output eu_ms_cfg_t                      ms_cfg,
    output eu_llr_tables_t                  llr_tables
);

  localparam int WORD_CODES = LLR_CODES / 2;
  localparam int TABLE_TAG_W = APB_ADDR_W - LLR_SPAN_LSB;
  localparam logic [TABLE_TAG_W-1:0] TABLE_TAG = LLR_TABLE_OFFSET[APB_ADDR_W-1:LLR_SPAN_LSB];

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic           [        ITER_W-1:0] max_iter;
  logic           [     MSG_MAG_W-1:0] offset;
  eu_llr_tables_t                      tables;

  logic                                limits_hit;
  logic                                table_hit;
  logic           [LLR_WORD_IDX_W-1:0] word;
  logic           [     LLR_SEL_W-1:0] table_index;
  logic                                upper;
  logic           [    APB_DATA_W-1:0] image;
  logic           [    APB_DATA_W-1:0] next;

  // ---------------------------------------------------------------------------
  // Address decode and register image
  // ---------------------------------------------------------------------------
  assign limits_hit = (bus.offset == MS_LIMITS_OFFSET);
  assign table_hit = (bus.offset[APB_ADDR_W-1:LLR_SPAN_LSB] == TABLE_TAG);
  assign word = bus.offset[LLR_SPAN_LSB-1:2];
  assign table_index = word[LLR_WORD_IDX_W-1:1];
  assign upper = word[0];
  assign hit = limits_hit || table_hit;

  always_comb begin
    image = '0;
    if (limits_hit) begin
      image[ITER_W-1:0]               = max_iter;
      image[MS_OFFSET_LSB+:MSG_MAG_W] = offset;
    end
    if (table_hit) begin
      for (int code = 0; code < WORD_CODES; code++) begin
        image[LLR_STRIDE*code+:LLR_W] = tables[table_index][WORD_CODES*int'(upper)+code];
      end
    end
  end

  assign next = merge(image, bus.wdata, bus.wstrb);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_iter <= MS_MAX_ITER_RESET;
      offset   <= MS_OFFSET_RESET;
      tables   <= {LLR_TABLES{LLR_TABLE_RESET}};
    end else if (bus.wr) begin
      if (limits_hit) begin
        max_iter <= next[ITER_W-1:0];
        offset   <= next[MS_OFFSET_LSB+:MSG_MAG_W];
      end
      if (table_hit) begin
        for (int code = 0; code < WORD_CODES; code++) begin
          tables[table_index][WORD_CODES*int'(upper)+code] <= next[LLR_STRIDE*code+:LLR_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and configuration outputs
  // ---------------------------------------------------------------------------
  assign rdata = image;

  assign ms_cfg.max_iter = max_iter;
  assign ms_cfg.offset   = offset;
  assign llr_tables      = tables;

endmodule
