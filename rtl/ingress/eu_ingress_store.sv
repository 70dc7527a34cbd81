// =============================================================================
// eu_ingress_store.sv : hard and soft slot store with two read ports
// =============================================================================

module eu_ingress_store
  import eu_pkg::*;
#(
    parameter  int NORMAL_SLOTS  = 48,
    parameter  int SOFT_SLOTS    = 8,
    parameter  int REBUILD_SLOTS = 8,
    localparam int HARD_SLOTS    = NORMAL_SLOTS + SOFT_SLOTS + REBUILD_SLOTS,
    localparam int HARD_BANKS    = 4,
    localparam int SOFT_BANKS    = 2,
    localparam int SOFT_STORES   = 2,
    localparam int HARD_BANK_W   = $clog2(HARD_BANKS)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Beat write from the decision stage, and the beat it is deciding
    input  logic                                                 wr_valid,
    input  plane_e                                               wr_plane,
    input  logic               [     SLOT_W-1:0]                 wr_slot,
    input  logic               [ BEAT_IDX_W-1:0]                 wr_beat,
    input  logic               [     BEAT_W-1:0]                 wr_data,
    input  logic                                                 staged_valid,
    input  plane_e                                               staged_plane,
    input  logic               [HARD_BANK_W-1:0]                 staged_bank,
    output logic               [ HARD_BANKS-1:0]                 hard_space,
    output logic               [SOFT_STORES-1:0][SOFT_BANKS-1:0] soft_space,
    // Plane complete, and slots that became free
    input  logic                                                 done_valid,
    input  plane_e                                               done_plane,
    input  logic               [     SLOT_W-1:0]                 done_slot,
    input  logic               [ HARD_SLOTS-1:0]                 freed,
    // Read ports
           eu_slot_rd_if.store                                   clean_rd,
           eu_slot_rd_if.store                                   bulk_rd,
    output logic                                                 clean_rel,
    output logic               [     SLOT_W-1:0]                 clean_rel_slot,
    output logic                                                 bulk_rel,
    output logic               [     SLOT_W-1:0]                 bulk_rel_slot
);

  localparam int QUEUE = 2;
  localparam int CNT_W = $clog2(QUEUE + 1);
  localparam int SOFT_BASE = NORMAL_SLOTS;
  localparam int HARD_ROWS = (CW_BEATS + HARD_BANKS - 1) / HARD_BANKS;
  localparam int SOFT_ROWS = (CW_BEATS + SOFT_BANKS - 1) / SOFT_BANKS;
  localparam int HARD_DEPTH = HARD_SLOTS * HARD_ROWS;
  localparam int SOFT_DEPTH = SOFT_SLOTS * SOFT_ROWS;
  localparam int HARD_ADDR_W = $clog2(HARD_DEPTH);
  localparam int SOFT_ADDR_W = $clog2(SOFT_DEPTH);
  localparam int SOFT_IDX_W = (SOFT_SLOTS > 1) ? $clog2(SOFT_SLOTS) : 1;
  localparam int HARD_IDX_W = $clog2(HARD_SLOTS);
  localparam int HARD_ROW_W = BEAT_IDX_W - HARD_BANK_W;
  localparam int SOFT_ROW_W = BEAT_IDX_W - 1;
  localparam logic [CNT_W-1:0] QUEUE_FULL = CNT_W'(QUEUE);
  localparam logic [HARD_ADDR_W-1:0] HARD_STRIDE = HARD_ADDR_W'(HARD_SLOTS);
  localparam logic [SOFT_ADDR_W-1:0] SOFT_STRIDE = SOFT_ADDR_W'(SOFT_SLOTS);
  localparam logic [SLOT_W-1:0] SOFT_FIRST = SLOT_W'(SOFT_BASE);

  // ---------------------------------------------------------------------------
  // Address and slot helpers
  // ---------------------------------------------------------------------------
  // Rows are placed slot-minor, so that with a power-of-two slot count the
  // address is the row and slot side by side and the read port adds no
  // arithmetic before the macro pins
  function automatic logic [HARD_ADDR_W-1:0] hard_addr(logic [SLOT_W-1:0] slot,
                                                       logic [HARD_ROW_W-1:0] row);
    return HARD_ADDR_W'(row) * HARD_STRIDE + HARD_ADDR_W'(slot);
  endfunction

  function automatic logic [SOFT_ADDR_W-1:0] soft_addr(logic [SOFT_IDX_W-1:0] index,
                                                       logic [SOFT_ROW_W-1:0] row);
    return SOFT_ADDR_W'(row) * SOFT_STRIDE + SOFT_ADDR_W'(index);
  endfunction

  // An index into the vector, so that synthesis builds a mux tree rather than
  // a compare chain on the late slot input
  function automatic logic pick_hard(logic [HARD_SLOTS-1:0] vec, logic [SLOT_W-1:0] slot);
    return (int'(slot) < HARD_SLOTS) && vec[HARD_IDX_W'(slot)];
  endfunction

  function automatic logic soft_slot(logic [SLOT_W-1:0] slot);
    return (int'(slot) >= SOFT_BASE) && (int'(slot) < SOFT_BASE + SOFT_SLOTS);
  endfunction

  function automatic logic [SOFT_IDX_W-1:0] soft_index(logic [SLOT_W-1:0] slot);
    return SOFT_IDX_W'(slot - SOFT_FIRST);
  endfunction

  function automatic int store_of(plane_e plane);
    return (plane == PLANE_SOFT_LO) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Request slices, one a port
  // ---------------------------------------------------------------------------
  eu_slot_req_t clean_in;
  eu_slot_req_t bulk_in;
  eu_slot_req_t clean_head;
  eu_slot_req_t bulk_head;
  logic         clean_head_valid;
  logic         bulk_head_valid;
  logic         clean_issue;
  logic         bulk_issue;

  // A request is taken into a skid slice and read from there, so the grant
  // is the registered ready of the slice and no port input reaches an output
  assign clean_in = '{
          slot: clean_rd.slot,
          plane: clean_rd.plane,
          beat: clean_rd.beat,
          last: clean_rd.last,
          rel: clean_rd.rel
      };
  assign bulk_in = '{
          slot: bulk_rd.slot,
          plane: bulk_rd.plane,
          beat: bulk_rd.beat,
          last: bulk_rd.last,
          rel: bulk_rd.rel
      };

  eu_skid #(
      .WIDTH($bits(eu_slot_req_t))
  ) u_clean_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (clean_rd.req),
      .in_ready (clean_rd.gnt),
      .in_data  (clean_in),
      .out_valid(clean_head_valid),
      .out_ready(clean_issue),
      .out_data (clean_head)
  );

  eu_skid #(
      .WIDTH($bits(eu_slot_req_t))
  ) u_bulk_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bulk_rd.req),
      .in_ready (bulk_rd.gnt),
      .in_data  (bulk_in),
      .out_valid(bulk_head_valid),
      .out_ready(bulk_issue),
      .out_data (bulk_head)
  );

  // ---------------------------------------------------------------------------
  // Read issue from the slice heads, the clean port first
  // ---------------------------------------------------------------------------
  logic [ HARD_SLOTS-1:0]                 readable;
  logic [SOFT_STORES-1:0][SOFT_SLOTS-1:0] soft_readable;
  logic [HARD_BANK_W-1:0]                 clean_bank;
  logic [HARD_BANK_W-1:0]                 bulk_bank;
  logic                                   clean_hard;
  logic                                   clean_ok;
  logic                                   bulk_ok;
  logic                                   bulk_yields;
  logic                                   bulk_hard;
  logic                                   bulk_soft;
  logic                                   bulk_hard_issue;
  logic                                   bulk_soft_issue;
  logic [ SOFT_IDX_W-1:0]                 bulk_index;
  logic                                   bulk_store;
  logic [HARD_ADDR_W-1:0]                 clean_addr;
  logic [HARD_ADDR_W-1:0]                 bulk_addr;
  logic [SOFT_ADDR_W-1:0]                 bulk_soft_addr;

  assign clean_bank = clean_head.beat[HARD_BANK_W-1:0];
  assign bulk_bank = bulk_head.beat[HARD_BANK_W-1:0];
  assign bulk_index = soft_index(bulk_head.slot);
  assign bulk_store = (bulk_head.plane == PLANE_SOFT_LO);
  assign bulk_hard = (bulk_head.plane == PLANE_HARD);
  assign bulk_soft = (bulk_head.plane == PLANE_SOFT_HI) || (bulk_head.plane == PLANE_SOFT_LO);

  // The bulk port yields a bank to a clean request whether or not that
  // request is issued, so the bank choice waits only on the two readable
  // lookups, which run side by side. A clean request to a plane that is not
  // readable leaves the bank to its write queue.
  assign clean_hard = clean_head_valid && (clean_head.plane == PLANE_HARD);
  assign clean_ok = pick_hard(readable, clean_head.slot);
  assign bulk_ok = pick_hard(readable, bulk_head.slot);
  assign bulk_yields = clean_hard && (clean_bank == bulk_bank);

  assign clean_issue = clean_hard && clean_ok;
  assign bulk_hard_issue = bulk_head_valid && bulk_hard && bulk_ok && !bulk_yields;
  assign bulk_soft_issue = bulk_head_valid && bulk_soft && soft_slot(
      bulk_head.slot
  ) && soft_readable[bulk_store][bulk_index];
  assign bulk_issue = bulk_hard_issue || bulk_soft_issue;

  assign clean_addr = hard_addr(clean_head.slot, clean_head.beat[BEAT_IDX_W-1:HARD_BANK_W]);
  assign bulk_addr = hard_addr(bulk_head.slot, bulk_head.beat[BEAT_IDX_W-1:HARD_BANK_W]);
  assign bulk_soft_addr = soft_addr(bulk_index, bulk_head.beat[BEAT_IDX_W-1:1]);

  assign clean_rel = clean_issue && clean_head.last && clean_head.rel;
  assign clean_rel_slot = clean_head.slot;
  assign bulk_rel = bulk_issue && bulk_head.last && bulk_head.rel;
  assign bulk_rel_slot = bulk_head.slot;

  // ---------------------------------------------------------------------------
  // Hard banks, beat b in bank b mod 4
  // ---------------------------------------------------------------------------
  logic [ HARD_BANKS-1:0][BEAT_W-1:0]             hard_rdata;
  logic [ HARD_BANKS-1:0][ CNT_W-1:0]             hard_count;
  logic [ HARD_BANKS-1:0][ QUEUE-1:0]             hard_held;
  logic [ HARD_BANKS-1:0][ QUEUE-1:0][SLOT_W-1:0] hard_tag;
  logic                                           hard_write;
  logic                                           hard_staged;
  logic [HARD_ADDR_W-1:0]                         wr_hard_addr;

  assign hard_write   = wr_valid && (wr_plane == PLANE_HARD);
  assign hard_staged  = staged_valid && (staged_plane == PLANE_HARD);
  assign wr_hard_addr = hard_addr(wr_slot, wr_beat[BEAT_IDX_W-1:HARD_BANK_W]);

  for (genvar b = 0; b < HARD_BANKS; b++) begin : g_hard
    logic clean_asks;
    logic bulk_asks;
    logic read_here;
    logic write_here;
    logic staged_here;

    assign clean_asks  = clean_hard && (int'(clean_bank) == b);
    assign read_here   = (clean_asks && clean_ok) || (bulk_asks && bulk_ok);
    assign bulk_asks   = bulk_head_valid && bulk_hard && !bulk_yields && (int'(bulk_bank) == b);
    assign write_here  = hard_write && (int'(wr_beat[HARD_BANK_W-1:0]) == b);
    assign staged_here = hard_staged && (int'(staged_bank) == b);

    eu_ingress_bank #(
        .DEPTH(HARD_DEPTH),
        .WIDTH(BEAT_W),
        .TAG_W(SLOT_W),
        .QUEUE(QUEUE)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd_en      (read_here),
        .rd_addr_sel(read_here),
        .rd_addr    (clean_asks ? clean_addr : bulk_addr),
        .rd_data    (hard_rdata[b]),
        .wr_valid   (write_here),
        .wr_addr    (wr_hard_addr),
        .wr_data    (wr_data),
        .wr_tag     (wr_slot),
        .count      (hard_count[b]),
        .held_valid (hard_held[b]),
        .held_tag   (hard_tag[b])
    );

    // The beat being decided is counted whether or not it is kept, so the
    // input ready depends on registers only
    assign hard_space[b] = (hard_count[b] + CNT_W'(staged_here)) < QUEUE_FULL;
  end

  // ---------------------------------------------------------------------------
  // Soft stores, one a sensing plane, beat b in bank b mod 2
  // ---------------------------------------------------------------------------
  logic [SOFT_STORES-1:0][SOFT_BANKS-1:0][BEAT_W-1:0]                 soft_rdata;
  logic [SOFT_STORES-1:0][SOFT_BANKS-1:0][ QUEUE-1:0]                 soft_held;
  logic [SOFT_STORES-1:0][SOFT_BANKS-1:0][ QUEUE-1:0][SOFT_IDX_W-1:0] soft_tag;
  logic [ SOFT_IDX_W-1:0]                                             wr_index;
  logic [SOFT_ADDR_W-1:0]                                             wr_soft_addr;

  assign wr_index     = soft_index(wr_slot);
  assign wr_soft_addr = soft_addr(wr_index, wr_beat[BEAT_IDX_W-1:1]);

  for (genvar t = 0; t < SOFT_STORES; t++) begin : g_soft_store
    for (genvar b = 0; b < SOFT_BANKS; b++) begin : g_bank
      logic             read_here;
      logic             write_here;
      logic             staged_here;
      logic [CNT_W-1:0] count;

      assign read_here = bulk_soft_issue && (int'(bulk_store) == t) && (int'(bulk_head.beat[0]) == b);
      assign write_here = wr_valid && (wr_plane != PLANE_HARD) && (store_of(
          wr_plane
      ) == t) && (int'(wr_beat[0]) == b);
      assign staged_here = staged_valid && (staged_plane != PLANE_HARD) && (store_of(
          staged_plane
      ) == t) && (int'(staged_bank[0]) == b);

      eu_ingress_bank #(
          .DEPTH(SOFT_DEPTH),
          .WIDTH(BEAT_W),
          .TAG_W(SOFT_IDX_W),
          .QUEUE(QUEUE)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .rd_en      (read_here),
          .rd_addr_sel(read_here),
          .rd_addr    (bulk_soft_addr),
          .rd_data    (soft_rdata[t][b]),
          .wr_valid   (write_here),
          .wr_addr    (wr_soft_addr),
          .wr_data    (wr_data),
          .wr_tag     (wr_index),
          .count      (count),
          .held_valid (soft_held[t][b]),
          .held_tag   (soft_tag[t][b])
      );

      assign soft_space[t][b] = (count + CNT_W'(staged_here)) < QUEUE_FULL;
    end
  end

  // ---------------------------------------------------------------------------
  // Readable planes: complete and no beat left in a write queue
  // ---------------------------------------------------------------------------
  logic [ HARD_SLOTS-1:0]                 hard_queued;
  logic [ HARD_SLOTS-1:0]                 complete;
  logic [SOFT_STORES-1:0][SOFT_SLOTS-1:0] soft_queued;
  logic [SOFT_STORES-1:0][SOFT_SLOTS-1:0] soft_complete;
  logic [SOFT_STORES-1:0][SOFT_SLOTS-1:0] soft_freed;

  always_comb begin
    hard_queued = '0;
    for (int b = 0; b < HARD_BANKS; b++) begin
      for (int i = 0; i < QUEUE; i++) begin
        for (int s = 0; s < HARD_SLOTS; s++) begin
          if (hard_held[b][i] && (int'(hard_tag[b][i]) == s)) begin
            hard_queued[s] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    soft_queued = '0;
    for (int t = 0; t < SOFT_STORES; t++) begin
      for (int b = 0; b < SOFT_BANKS; b++) begin
        for (int i = 0; i < QUEUE; i++) begin
          for (int k = 0; k < SOFT_SLOTS; k++) begin
            if (soft_held[t][b][i] && (int'(soft_tag[t][b][i]) == k)) begin
              soft_queued[t][k] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < SOFT_STORES; t++) begin
      soft_freed[t] = freed[SOFT_BASE+:SOFT_SLOTS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete      <= '0;
      readable      <= '0;
      soft_complete <= '0;
      soft_readable <= '0;
    end else begin
      for (int s = 0; s < HARD_SLOTS; s++) begin
        if (freed[s]) begin
          complete[s] <= 1'b0;
        end else if (done_valid && (done_plane == PLANE_HARD) && (int'(done_slot) == s)) begin
          complete[s] <= 1'b1;
        end
      end
      readable <= complete & ~hard_queued & ~freed;
      for (int t = 0; t < SOFT_STORES; t++) begin
        for (int k = 0; k < SOFT_SLOTS; k++) begin
          if (soft_freed[t][k]) begin
            soft_complete[t][k] <= 1'b0;
          end else if (done_valid && (done_plane != PLANE_HARD) && (store_of(
                  done_plane
              ) == t) && (int'(done_slot) == SOFT_BASE + k)) begin
            soft_complete[t][k] <= 1'b1;
          end
        end
      end
      soft_readable <= soft_complete & ~soft_queued & ~soft_freed;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, SLOT_RD_LAT cycles after the issue
  // ---------------------------------------------------------------------------
  logic                   clean_valid_q;
  logic [HARD_BANK_W-1:0] clean_bank_q;
  logic                   bulk_valid_q;
  logic                   bulk_soft_q;
  logic                   bulk_store_q;
  logic [HARD_BANK_W-1:0] bulk_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_valid_q   <= 1'b0;
      bulk_valid_q    <= 1'b0;
      clean_rd.rvalid <= 1'b0;
      bulk_rd.rvalid  <= 1'b0;
    end else begin
      clean_valid_q   <= clean_issue;
      bulk_valid_q    <= bulk_issue;
      clean_rd.rvalid <= clean_valid_q;
      bulk_rd.rvalid  <= bulk_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    clean_bank_q <= clean_bank;
    bulk_bank_q  <= bulk_bank;
    bulk_soft_q  <= bulk_soft;
    bulk_store_q <= bulk_store;
    if (clean_valid_q) begin
      clean_rd.rdata <= hard_rdata[clean_bank_q];
    end
    if (bulk_valid_q) begin
      bulk_rd.rdata <= bulk_soft_q ? soft_rdata[bulk_store_q][bulk_bank_q[0]]
                                   : hard_rdata[bulk_bank_q];
    end
  end

endmodule
