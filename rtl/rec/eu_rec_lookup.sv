// =============================================================================
// eu_rec_lookup.sv : record cache set arrays and tag compare
// =============================================================================

module eu_rec_lookup
  import eu_pkg::*;
  import eu_rec_pkg::*;
#(
    parameter int SETS  = 512,
    parameter int MSHRS = 16,
    parameter int SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // P1 read and P2 compare
    input logic             p1_valid,
    input logic [SET_W-1:0] p1_set,
    input logic             p2_valid,
    input logic [SET_W-1:0] p2_set,
    input logic [ROW_W-1:0] p2_row,
    input logic             p2_client,
    input logic [MSHRS-1:0] cam_match,

    // P3 writes
    input logic                    tag_we,
    input tag_t       [  WAYS-1:0] tag_wdata,
    input logic                    rec_we,
    input eu_record_t [  WAYS-1:0] rec_wdata,
    input logic                    plru_we,
    input logic       [PLRU_W-1:0] plru_wdata,
    input logic       [ SET_W-1:0] p3_set,

    // Registered compare for P3
    output look_t              p3_look,
    output logic  [PLRU_W-1:0] p3_plru,
    output logic  [ MSHRS-1:0] p3_cam,

    output logic init_busy
);

  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);

  tag_t       [  WAYS-1:0] rd_tags;
  eu_record_t [  WAYS-1:0] rd_recs;
  logic       [ SET_W-1:0] init_set;
  logic                    tag_write;
  logic       [ SET_W-1:0] tag_waddr;
  tag_t       [  WAYS-1:0] tag_wword;
  logic                    plru_write;
  logic       [ SET_W-1:0] plru_waddr;
  logic       [PLRU_W-1:0] plru_wword;

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------
  // The sweep owns the tag and LRU write ports until every set is clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_set  <= '0;
    end else if (init_busy) begin
      init_set  <= init_set + 1'b1;
      init_busy <= (init_set != LAST_SET);
    end
  end

  always_comb begin
    tag_write  = tag_we;
    tag_waddr  = p3_set;
    tag_wword  = tag_wdata;
    plru_write = plru_we;
    plru_waddr = p3_set;
    plru_wword = plru_wdata;
    if (init_busy) begin
      tag_write  = 1'b1;
      tag_waddr  = init_set;
      tag_wword  = '0;
      plru_write = 1'b1;
      plru_waddr = init_set;
      plru_wword = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Set arrays
  // ---------------------------------------------------------------------------
  eu_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(WAYS * TAG_BITS)
  ) u_tags (
      .clk  (clk),
      .re   (p1_valid),
      .raddr(p1_set),
      .rdata(rd_tags),
      .we   (tag_write),
      .waddr(tag_waddr),
      .wdata(tag_wword)
  );

  eu_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(WAYS * REC_W)
  ) u_records (
      .clk  (clk),
      .re   (p1_valid),
      .raddr(p1_set),
      .rdata(rd_recs),
      .we   (rec_we),
      .waddr(p3_set),
      .wdata(rec_wdata)
  );

  // The LRU bits are read in P2, a cycle after the tags, because they are
  // first needed for the victim in P3
  eu_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(PLRU_W)
  ) u_plru (
      .clk  (clk),
      .re   (p2_valid),
      .raddr(p2_set),
      .rdata(p3_plru),
      .we   (plru_write),
      .waddr(plru_waddr),
      .wdata(plru_wword)
  );

  // ---------------------------------------------------------------------------
  // P2: tag compare, victim choice and MSHR search
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    logic [ WAYS-1:0] hit_vec;
    logic [ WAYS-1:0] dirty_vec;
    logic             invalid_any;
    logic [WAY_W-1:0] invalid_way;
    logic [      1:0] dirty_count;

    hit_vec     = '0;
    dirty_vec   = '0;
    invalid_any = 1'b0;
    invalid_way = '0;
    dirty_count = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      hit_vec[w]   = rd_tags[w].valid && (rd_tags[w].row == p2_row);
      dirty_vec[w] = rd_tags[w].valid && rd_tags[w].dirty;
      if (!rd_tags[w].valid) begin
        invalid_any = 1'b1;
        invalid_way = WAY_W'(unsigned'(w));
      end
    end

    p3_look.hit       <= p2_client && (|hit_vec);
    p3_look.hit_way   <= '0;
    p3_look.dirty_way <= '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        p3_look.hit_way <= WAY_W'(unsigned'(w));
      end
      if (dirty_vec[w]) begin
        p3_look.dirty_way <= WAY_W'(unsigned'(w));
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      if (dirty_vec[w] && (dirty_count != 2'd2)) begin
        dirty_count = dirty_count + 2'd1;
      end
    end
    p3_look.dirty_any   <= |dirty_vec;
    p3_look.dirty_more  <= (dirty_count == 2'd2);
    p3_look.invalid_any <= invalid_any;
    p3_look.invalid_way <= invalid_way;
    p3_look.tags        <= rd_tags;
    p3_look.recs        <= rd_recs;
    p3_cam              <= cam_match;
  end

endmodule
