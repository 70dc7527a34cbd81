// =============================================================================
// eu_regs_irq.sv : interrupt status and enable registers
// =============================================================================

module eu_regs_irq
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  eu_regs_bus_t                  bus,
    output logic                          hit,
    output logic         [APB_DATA_W-1:0] rdata,
    input  logic         [  NUM_IRQS-1:0] events,
    output logic                          irq
);

  logic [  NUM_IRQS-1:0] status;
  logic [  NUM_IRQS-1:0] enable;
  logic                  status_sel;
  logic                  enable_sel;
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] enable_word;
  logic [  NUM_IRQS-1:0] enable_next;
  logic [  NUM_IRQS-1:0] clear;
  logic [  NUM_IRQS-1:0] status_d;
  logic [  NUM_IRQS-1:0] enable_d;

  assign status_sel  = (bus.offset == IRQ_STATUS_OFFSET);
  assign enable_sel  = (bus.offset == IRQ_ENABLE_OFFSET);
  assign hit         = status_sel || enable_sel;

  assign status_word = APB_DATA_W'(status);
  assign enable_word = APB_DATA_W'(enable);
  assign enable_next = NUM_IRQS'(merge(enable_word, bus.wdata, bus.wstrb));

  // Write one to clear, only in the strobed bytes
  always_comb begin
    clear = '0;
    if (bus.wr && status_sel) begin
      clear = NUM_IRQS'(merge('0, bus.wdata, bus.wstrb));
    end
  end

  // An event in the cycle of its clear keeps the bit set, so none is lost
  assign status_d = (status & ~clear) | events;
  assign enable_d = (bus.wr && enable_sel) ? enable_next : enable;

  // The line is formed from the next status and enable, so it leaves a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= status_d;
      enable <= enable_d;
      irq    <= |(status_d & enable_d);
    end
  end

  // Read data
  assign rdata = status_sel ? status_word : (enable_sel ? enable_word : '0);

endmodule
