// =============================================================================
// eu_regs_apb.sv : APB4 slave phases and error response
// =============================================================================

module eu_regs_apb
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    // Byte address bits below the word are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Register groups
    output eu_regs_bus_t                  bus,
    input  logic                          mapped,
    input  logic         [APB_DATA_W-1:0] rdata
);

  logic setup;
  logic access;
  logic mapped_q;

  assign setup      = psel && !penable;
  assign access     = psel && penable;

  // Read data is taken from the groups at the end of the setup phase, and
  // writes are decoded in the access phase, which APB guarantees has the same
  // address.
  assign bus.wr     = access && pwrite && mapped_q;
  assign bus.offset = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign bus.wdata  = pwdata;
  assign bus.wstrb  = pstrb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mapped_q <= 1'b0;
    end else if (setup) begin
      mapped_q <= mapped;
    end
  end

  // Access phase response
  // The response comes from flops loaded in the setup phase, which APB always
  // follows with the access phase, so no APB input reaches it combinationally
  // and every response bit leaves a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= setup;
      pslverr <= setup && !mapped;
      prdata  <= (setup && !pwrite) ? rdata : '0;
    end
  end

endmodule
