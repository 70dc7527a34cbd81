// =============================================================================
// eu_unit_store.svh : slot store read-port model of the unit testbenches
// =============================================================================

`ifndef EU_UNIT_STORE_SVH
`define EU_UNIT_STORE_SVH

// Slot store read port with a registered random ready and data in request
// order. A read taken at one edge is answered SLOT_RD_LAT + 1 edges later, or
// up to two edges more at a ready rate below 100 %, and at most STORE_OPEN
// reads are open, as at the store. The bench gives the beat of the read taken
// at an edge and may add a statement run at every taken read. A bench that
// must keep the model inside one of its own processes, to hold the order of
// its random draws, places the port and calls the step at every rising edge.
//
// The queues and cycle count change by blocking writes at the rising edge, so
// a read taken and one answered at that edge are seen in order.
`define EU_UNIT_STORE_PORT(port) \
  localparam int STORE_OPEN = SLOT_RD_LAT + 2; \
 \
  logic              gnt_roll; \
  logic              rvalid_q; \
  logic [BEAT_W-1:0] rdata_q; \
  logic [BEAT_W-1:0] store_data     [$]; \
  int                store_due      [$]; \
  int                store_cycle; \
  int                store_last_due; \
 \
  assign port.gnt    = gnt_roll; \
  assign port.rvalid = rvalid_q; \
  assign port.rdata  = rdata_q;

// One rising edge of the model
`define EU_UNIT_STORE_STEP(rst_n, port, gnt_pct, beat_data, taken = ) \
  begin \
    int due; \
    if (!(rst_n)) begin \
      store_data.delete(); \
      store_due.delete(); \
      store_cycle    = 0; \
      store_last_due = 0; \
      rvalid_q <= 1'b0; \
      gnt_roll <= 1'b0; \
    end else begin \
      store_cycle++; \
      if (port.req && port.gnt) begin \
        due = store_cycle + SLOT_RD_LAT + (((gnt_pct) < 100) ? $urandom_range(2) : 0); \
        if (due <= store_last_due) due = store_last_due + 1; \
        store_last_due = due; \
        store_data.push_back(beat_data); \
        store_due.push_back(due); \
        taken \
      end \
      if (store_due.size() != 0 && store_due[0] <= store_cycle) begin \
        rvalid_q <= 1'b1; \
        rdata_q  <= store_data.pop_front(); \
        void'(store_due.pop_front()); \
        gnt_roll <= ($urandom_range(99) < (gnt_pct)) && (store_data.size() + 2 <= STORE_OPEN); \
      end else begin \
        rvalid_q <= 1'b0; \
        gnt_roll <= ($urandom_range(99) < (gnt_pct)) && (store_data.size() + 1 <= STORE_OPEN); \
      end \
    end \
  end

// Model clocked by its own process
`define EU_UNIT_STORE(clk, rst_n, port, gnt_pct, beat_data, taken = ) \
  `EU_UNIT_STORE_PORT(port) \
 \
  always @(posedge clk) `EU_UNIT_STORE_STEP(rst_n, port, gnt_pct, beat_data, taken)

`endif
