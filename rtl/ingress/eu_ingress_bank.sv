// =============================================================================
// eu_ingress_bank.sv : slot store bank with a write queue
// =============================================================================

module eu_ingress_bank #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 512,
    parameter  int TAG_W  = 6,
    parameter  int QUEUE  = 2,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(QUEUE + 1),
    localparam int PTR_W  = (QUEUE > 1) ? $clog2(QUEUE) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rd_en,
    input  logic [ADDR_W-1:0]            rd_addr,
    output logic [ WIDTH-1:0]            rd_data,
    input  logic                         wr_valid,
    input  logic [ADDR_W-1:0]            wr_addr,
    input  logic [ WIDTH-1:0]            wr_data,
    input  logic [ TAG_W-1:0]            wr_tag,
    output logic [ CNT_W-1:0]            count,
    output logic [ QUEUE-1:0]            held_valid,
    output logic [ QUEUE-1:0][TAG_W-1:0] held_tag
);

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  data;
  } entry_t;

  entry_t              entry     [QUEUE];
  entry_t              incoming;
  logic                pop;
  logic                bypass;
  logic                push;
  logic   [ PTR_W-1:0] fill;
  logic                ram_en;
  logic                ram_we;
  logic   [ADDR_W-1:0] ram_addr;
  logic   [ WIDTH-1:0] ram_wdata;

  // ---------------------------------------------------------------------------
  // Queue control, a read takes the bank and the queue waits
  // ---------------------------------------------------------------------------
  assign incoming = '{tag: wr_tag, addr: wr_addr, data: wr_data};
  assign pop      = (count != '0) && !rd_en;
  assign bypass   = (count == '0) && !rd_en && wr_valid;
  assign push     = wr_valid && !bypass;
  assign fill     = PTR_W'(count - CNT_W'(pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count - CNT_W'(pop) + CNT_W'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int i = 0; i < QUEUE - 1; i++) begin
        entry[i] <= entry[i+1];
      end
    end
    if (push) begin
      entry[fill] <= incoming;
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      held_valid[i] = (i < int'(count));
      held_tag[i]   = entry[i].tag;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // The port is held off during reset. Before the first reset edge the queue
  // count is unknown and would present a queued address that was never written.
  assign ram_we    = rst_n && (pop || bypass);
  assign ram_en    = rst_n && (rd_en || ram_we);
  assign ram_addr  = rd_en ? rd_addr : (pop ? entry[0].addr : wr_addr);
  assign ram_wdata = pop ? entry[0].data : wr_data;

  eu_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rd_data)
  );

endmodule
