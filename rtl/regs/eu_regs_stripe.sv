// =============================================================================
// eu_regs_stripe.sv : stripe-group member and parity registers
// =============================================================================

module eu_regs_stripe
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  eu_regs_bus_t                    bus,
    output logic                            hit,
    output logic           [APB_DATA_W-1:0] rdata,
    output eu_stripe_cfg_t                  stripe_cfg
);

  localparam int HALF_DIES = MAX_DIES / 2;
  localparam int TABLE_TAG_W = APB_ADDR_W - STRIPE_SPAN_LSB;
  localparam logic [TABLE_TAG_W-1:0] TABLE_TAG = STRIPE_OFFSET[APB_ADDR_W-1:STRIPE_SPAN_LSB];

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  eu_stripe_cfg_t                     groups;

  logic                               table_hit;
  logic           [      GROUP_W-1:0] group;
  logic           [STRIPE_WORD_W-1:0] word;
  logic                               lo_sel;
  logic                               hi_sel;
  logic                               parity_sel;
  logic           [   APB_DATA_W-1:0] image;
  logic           [   APB_DATA_W-1:0] next;

  // ---------------------------------------------------------------------------
  // Address decode and register image
  // ---------------------------------------------------------------------------
  assign table_hit  = (bus.offset[APB_ADDR_W-1:STRIPE_SPAN_LSB] == TABLE_TAG);
  assign group      = bus.offset[STRIPE_SPAN_LSB-1-:GROUP_W];
  assign word       = bus.offset[2+:STRIPE_WORD_W];
  assign lo_sel     = table_hit && (word == STRIPE_LO_WORD);
  assign hi_sel     = table_hit && (word == STRIPE_HI_WORD);
  assign parity_sel = table_hit && (word == STRIPE_PARITY_WORD);
  assign hit        = lo_sel || hi_sel || parity_sel;

  always_comb begin
    image = '0;
    if (lo_sel) begin
      image = groups[group].members[HALF_DIES-1:0];
    end
    if (hi_sel) begin
      image = groups[group].members[MAX_DIES-1:HALF_DIES];
    end
    if (parity_sel) begin
      image[DIE_W-1:0] = groups[group].parity;
    end
  end

  assign next = merge(image, bus.wdata, bus.wstrb);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups <= '0;
    end else if (bus.wr) begin
      if (lo_sel) begin
        groups[group].members[HALF_DIES-1:0] <= next;
      end
      if (hi_sel) begin
        groups[group].members[MAX_DIES-1:HALF_DIES] <= next;
      end
      if (parity_sel) begin
        groups[group].parity <= next[DIE_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and configuration outputs
  // ---------------------------------------------------------------------------
  assign rdata = image;

  assign stripe_cfg = groups;

endmodule
