// =============================================================================
// eu_fifo_ram.sv : RAM-backed FIFO with a two-entry output buffer
// =============================================================================

module eu_fifo_ram #(
    parameter int WIDTH        = 8,
    parameter int DEPTH        = 16,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  logic             push;
  logic             pop;
  logic             bypass;
  logic             ram_we;
  logic             ram_re;
  logic [WIDTH-1:0] ram_rdata;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic             pending;
  logic [      1:0] held;
  logic [      1:0] held_next;
  logic [      1:0] booked;
  logic             read_slot;
  logic             write_slot;
  logic [WIDTH-1:0] slot       [2];

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  assign out_valid  = (held != '0);
  assign in_ready   = (count != FULL_CNT) || out_ready;
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign out_data   = slot[0];

  // ---------------------------------------------------------------------------
  // Routing between the RAM and the buffer
  // ---------------------------------------------------------------------------
  // A push skips the RAM while the RAM is empty and the buffer has room behind
  // any word in flight. A read starts as soon as the buffer and the word in
  // flight drop below two, so the buffer never runs empty while the RAM holds
  // data and out_valid stays equal to a non-zero count.
  assign held_next  = held - 2'(pop);
  assign booked     = held_next + 2'(pending);
  assign bypass     = push && (ram_count == '0) && (booked != 2'd2);
  assign ram_we     = push && !bypass;
  assign ram_re     = (ram_count != '0) && (booked != 2'd2);
  assign read_slot  = held_next[0];
  assign write_slot = booked[0];

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
      pending   <= 1'b0;
      held      <= '0;
      count     <= '0;
    end else begin
      if (ram_we) begin
        wr_ptr <= (wr_ptr == LAST_PTR) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_re) begin
        rd_ptr <= (rd_ptr == LAST_PTR) ? '0 : rd_ptr + 1'b1;
      end
      ram_count <= ram_count + CNT_W'(ram_we) - CNT_W'(ram_re);
      pending   <= ram_re;
      held      <= booked + 2'(bypass);
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (pop) begin
      slot[0] <= slot[1];
    end
    if (pending) begin
      slot[read_slot] <= ram_rdata;
    end
    if (bypass) begin
      slot[write_slot] <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The RAM ports are held off during reset, because before the first reset
  // edge the control state is unknown and could present any address.
  eu_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_ram (
      .clk  (clk),
      .re   (rst_n && ram_re),
      .raddr(rd_ptr),
      .rdata(ram_rdata),
      .we   (rst_n && ram_we),
      .waddr(wr_ptr),
      .wdata(in_data)
  );

endmodule
