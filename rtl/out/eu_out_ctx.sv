// =============================================================================
// eu_out_ctx.sv : completion context store with two read ports
// =============================================================================

module eu_out_ctx
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int PORTS    = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             wr_valid,
    // The small build uses only the low bits of job numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [  JOB_W-1:0]              wr_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dest_e                            wr_dest,
    input  logic  [  TAG_W-1:0]              wr_tag,
    input  logic  [RETRY_W-1:0]              wr_retries,
    input  logic  [  PORTS-1:0]              rd_valid,
    input  logic  [  PORTS-1:0][  JOB_W-1:0] rd_job,
    output dest_e [  PORTS-1:0]              rd_dest,
    output logic  [  PORTS-1:0][  TAG_W-1:0] rd_tag,
    output logic  [  PORTS-1:0][RETRY_W-1:0] rd_retries
);

  localparam int ADDR_W = $clog2(NUM_JOBS);

  typedef struct packed {
    dest_e              dest;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  entry_t wr_entry;

  assign wr_entry = '{dest: wr_dest, tag: wr_tag, retries: wr_retries};

  // ---------------------------------------------------------------------------
  // One RAM copy a read port, written together
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic   collide;
    logic   fwd_sel;
    entry_t fwd_entry;
    entry_t ram_entry;
    entry_t entry;

    // A read of the job written in the same cycle takes the new context from
    // a bypass register, because the RAM forbids that access pair.
    assign collide = wr_valid && rd_valid[port] && (wr_job[ADDR_W-1:0] == rd_job[port][ADDR_W-1:0]);

    eu_ram_1r1w #(
        .DEPTH(NUM_JOBS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk  (clk),
        .re   (rd_valid[port] && !collide),
        .raddr(rd_job[port][ADDR_W-1:0]),
        .rdata(ram_entry),
        .we   (wr_valid),
        .waddr(wr_job[ADDR_W-1:0]),
        .wdata(wr_entry)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fwd_sel <= 1'b0;
      end else if (rd_valid[port]) begin
        fwd_sel <= collide;
      end
    end

    always_ff @(posedge clk) begin
      if (collide) begin
        fwd_entry <= wr_entry;
      end
    end

    assign entry            = fwd_sel ? fwd_entry : ram_entry;
    assign rd_dest[port]    = entry.dest;
    assign rd_tag[port]     = entry.tag;
    assign rd_retries[port] = entry.retries;
  end

endmodule
