// =============================================================================
// eu_ingress_bank.sv : slot store bank with a write queue
// =============================================================================

module eu_ingress_bank #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = eu_pkg::BEAT_W,
    parameter  int TAG_W  = 6,
    parameter  int QUEUE  = 2,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(QUEUE + 1),
    localparam int PTR_W  = (QUEUE > 1) ? $clog2(QUEUE) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rd_en,
    input  logic                         rd_addr_sel,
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
  logic   [ADDR_W-1:0] head_addr;
  logic   [ WIDTH-1:0] head_data;
  logic                queued;
  logic                pop;
  logic                bypass;
  logic                push;
  logic   [ PTR_W-1:0] wr_ptr;
  logic   [ PTR_W-1:0] rd_ptr;
  logic                ram_en;
  logic                ram_we;
  logic   [ADDR_W-1:0] ram_addr;
  logic   [ WIDTH-1:0] ram_wdata;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (int'(ptr) == QUEUE - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue control, a read takes the bank and the queue waits
  // ---------------------------------------------------------------------------
  // The queue is a ring, and the incoming beat is always written at the tail
  // even when it goes straight to the RAM, so that the read enable, which
  // arrives late from the read ports, steers only the pointers and the RAM
  // pins and never the data registers.
  assign incoming  = '{tag: wr_tag, addr: wr_addr, data: wr_data};
  assign head_addr = entry[rd_ptr].addr;
  assign head_data = entry[rd_ptr].data;
  assign queued    = (count != '0);
  assign pop       = queued && !rd_en;
  assign bypass    = !queued && !rd_en && wr_valid;
  assign push      = wr_valid && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count  <= '0;
      wr_ptr <= '0;
      rd_ptr <= '0;
    end else begin
      count <= count - CNT_W'(pop) + CNT_W'(push);
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      entry[wr_ptr] <= incoming;
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      int offset;
      offset        = (i >= int'(rd_ptr)) ? i - int'(rd_ptr) : i + QUEUE - int'(rd_ptr);
      held_valid[i] = (offset < int'(count));
      held_tag[i]   = entry[i].tag;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // The port is held off during reset. Before the first reset edge the queue
  // count is unknown and would present a queued address that was never written.
  // rd_addr_sel carries the same value as rd_en. The address select has its
  // own copy, so that the enable that gates the write strobe, the late net of
  // the read grant, drives few loads.
  assign ram_we    = rst_n && !rd_en && (queued || wr_valid);
  assign ram_en    = rst_n && (rd_en || queued || wr_valid);
  assign ram_addr  = rd_addr_sel ? rd_addr : (queued ? head_addr : wr_addr);
  assign ram_wdata = queued ? head_data : wr_data;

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
