// =============================================================================
// eu_bulk_core.sv : bulk port owner, request mux and return queue
// =============================================================================

module eu_bulk_core
  import eu_pkg::*;
#(
    parameter int N        = 2,
    parameter int OPEN_MAX = SLOT_RD_LAT + 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                [     N-1:0] req,
    input  eu_slot_req_t        [     N-1:0] request,
    output logic                [     N-1:0] gnt,
    output logic                [     N-1:0] rvalid,
    output logic                [BEAT_W-1:0] rdata,
           eu_slot_rd_if.reader              store
);

  localparam int IDX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

  logic   [                 N-1:0][    SLOT_W-1:0] slot;
  plane_e [                 N-1:0]                 plane;
  logic   [                 N-1:0][BEAT_IDX_W-1:0] beat;
  logic   [                 N-1:0]                 last;
  logic   [                 N-1:0]                 rel;
  logic   [                 N-1:0]                 sel;
  logic   [             IDX_W-1:0]                 sel_idx;
  logic                                            any;
  logic                                            fire;
  logic   [             IDX_W-1:0]                 return_idx;
  // The return queue holds at most the reads open on the port, and its flags
  // are left to the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                            return_ready;
  logic                                            return_valid;
  logic   [$clog2(OPEN_MAX+1)-1:0]                 return_count;
  // verilator lint_on UNUSEDSIGNAL

  // Request fields and grants
  for (genvar i = 0; i < N; i++) begin : g_client
    assign slot[i]  = request[i].slot;
    assign plane[i] = request[i].plane;
    assign beat[i]  = request[i].beat;
    assign last[i]  = request[i].last;
    assign rel[i]   = request[i].rel;
    assign gnt[i]   = fire && sel[i];
  end

  // ---------------------------------------------------------------------------
  // Owner for a whole transfer, up to the read marked last
  // ---------------------------------------------------------------------------
  eu_owner_lock #(
      .N(N)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .release_now(fire && store.last),
      .sel        (sel),
      .sel_idx    (sel_idx),
      .any        (any)
  );

  assign store.req   = any;
  assign store.slot  = slot[sel_idx];
  assign store.plane = plane[sel_idx];
  assign store.beat  = beat[sel_idx];
  assign store.last  = last[sel_idx];
  assign store.rel   = rel[sel_idx];
  assign fire        = store.req && store.gnt;

  // ---------------------------------------------------------------------------
  // Read data back in request order, registered
  // ---------------------------------------------------------------------------
  eu_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(OPEN_MAX)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire),
      .in_ready (return_ready),
      .in_data  (sel_idx),
      .out_valid(return_valid),
      .out_ready(store.rvalid),
      .out_data (return_idx),
      .count    (return_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        rvalid[i] <= store.rvalid && (int'(return_idx) == i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store.rvalid) begin
      rdata <= store.rdata;
    end
  end

endmodule
