// =============================================================================
// eu_rec_accept.sv : record request ports, arbitration and set hazards
// =============================================================================

module eu_rec_accept
  import eu_pkg::*;
#(
    parameter  int SET_W   = 9,
    parameter  int ROW_W   = DIE_W + BLOCK_W,
    parameter  int MSHRS   = 16,
    parameter  int WAITERS = 16,
    parameter  int MCNT_W  = $clog2(MSHRS + 1),
    parameter  int WCNT_W  = $clog2(WAITERS + 1),
    localparam int SOURCES = 3,
    localparam int SRC_W   = $clog2(SOURCES)
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // Request side of the sequencer (0) and firmware (1) ports
    input  logic       [        4:0]              block_width,
    input  logic       [BLOCK_W-1:0]              block_mask,
    input  logic       [        1:0]              req_valid,
    output logic       [        1:0]              req_ready,
    input  rec_op_e    [        1:0]              req_op,
    input  logic       [        1:0][  JOB_W-1:0] req_id,
    input  logic       [        1:0][  DIE_W-1:0] req_die,
    input  logic       [        1:0][BLOCK_W-1:0] req_block,
    input  eu_record_t [        1:0]              req_record,
    output logic                                  ports_busy,

    // Flush walker and fills
    input logic             walk_valid,
    input logic             walk_idle,
    input logic [SET_W-1:0] walk_set,
    input logic             fill_valid,
    input logic [SET_W-1:0] fill_set,

    // Operations in P1 to P3
    input logic             p1_valid,
    input logic [SET_W-1:0] p1_set,
    input logic             p1_fill,
    input logic             p1_lookup,
    input logic             p2_valid,
    input logic [SET_W-1:0] p2_set,
    input logic             p2_fill,
    input logic             p2_lookup,
    input logic             p3_valid,
    input logic             p3_fill,
    input logic             p3_lookup,

    input logic [MCNT_W-1:0] mshr_free_last,
    input logic              mshr_alloc_last,
    input logic [WCNT_W-1:0] wait_free_last,
    input logic              wait_alloc_last,

    // Choice of P0
    output logic                   fill_go,
    output logic       [SRC_W-1:0] src_idx,
    output logic                   take_lookup,
    output logic                   walk_step,
    output logic                   flush_accept,
    output logic                   accept,
    output rec_op_e                chosen_op,
    output logic       [JOB_W-1:0] chosen_id,
    output logic       [ROW_W-1:0] chosen_row,
    output logic       [SET_W-1:0] chosen_set,
    output eu_record_t             chosen_record
);

  localparam int SRC_SEQ = 0;
  localparam int SRC_FW = 1;
  localparam int SRC_WALK = 2;

  localparam logic [SRC_W-1:0] WALK_IDX = SRC_W'(SRC_WALK);
  localparam int PORT_W = $bits(rec_op_e) + JOB_W + DIE_W + BLOCK_W + $bits(eu_record_t);

  typedef struct packed {
    rec_op_e          op;
    logic [JOB_W-1:0] id;
    logic [ROW_W-1:0] row;
    logic [SET_W-1:0] set;
    eu_record_t       record;
  } req_t;

  // Table row {die, block[block_bits-1:0]}, with the width already limited to
  // the field and its mask made from it
  function automatic logic [ROW_W-1:0] table_row(logic [DIE_W-1:0] die, logic [BLOCK_W-1:0] block,
                                                 logic [4:0] width, logic [BLOCK_W-1:0] mask);
    return (ROW_W'(die) << width) | ROW_W'(block & mask);
  endfunction

  // Set index folds every row bit in
  function automatic logic [SET_W-1:0] set_of(logic [ROW_W-1:0] row);
    logic [SET_W-1:0] set;
    set = '0;
    for (int i = 0; i < ROW_W; i += SET_W) begin
      set = set ^ SET_W'(row >> i);
    end
    return set;
  endfunction

  logic [        1:0]             in_valid;
  logic [        1:0]             in_ready;
  req_t [        1:0]             in_req;
  logic [        1:0]             in_lookup;
  logic [        1:0]             in_flush;

  logic [SOURCES-1:0]             src_valid;
  logic [SOURCES-1:0]             src_go;
  logic [SOURCES-1:0]             src_gnt;
  logic                           src_any;
  logic [  SET_W-1:0]             src_set          [SOURCES];
  logic                           src_flush        [SOURCES];
  logic                           src_lookup       [SOURCES];
  logic                           fill_set_free;
  logic                           take_src;

  logic [        2:0]             reserved_mshrs;
  logic [        2:0]             reserved_waiters;
  logic                           mshr_room;
  logic                           wait_room;

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------
  // Each port ends in a slice, so that its ready comes from a register. A
  // head is held behind an older one of the other port on its set, so that
  // the operations on a block take effect in port handshake order.
  logic [        1:0][PORT_W-1:0] port_word;
  logic [        1:0][PORT_W-1:0] head_word;
  logic [        1:0][       1:0] behind;
  logic [        1:0]             order_hold;

  for (genvar p = 0; p < 2; p++) begin : g_port
    assign port_word[p] = {req_op[p], req_id[p], req_die[p], req_block[p], req_record[p]};
  end

  eu_slice_pair #(
      .WIDTH(PORT_W)
  ) u_ports (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  (port_word),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (head_word),
      .behind   (behind)
  );

  assign ports_busy = |in_valid;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rec_op_e                  op;
      logic       [  JOB_W-1:0] id;
      logic       [  DIE_W-1:0] die;
      logic       [BLOCK_W-1:0] block;
      eu_record_t               record;
      {op, id, die, block, record} = head_word[p];
      in_req[p].op                 = op;
      in_req[p].id                 = id;
      in_req[p].row                = table_row(die, block, block_width, block_mask);
      in_req[p].set                = set_of(in_req[p].row);
      in_req[p].record             = record;
      in_flush[p]                  = (op == REC_FLUSH);
      in_lookup[p]                 = (op == REC_LOOKUP) || (op == REC_FW_READ);
    end
  end

  // Only the head of the other slice can be compared, so a head behind two
  // older words waits until the first has left. A flush waits for every older
  // operation, so that they reach the cache before its walk starts.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      order_hold[p] = (behind[p] == 2'd2) || ((behind[p] == 2'd1) && (in_flush[p] ||
          (!in_flush[1-p] && (in_req[1-p].set == in_req[p].set))));
    end
  end

  // ---------------------------------------------------------------------------
  // Set hazard and resource check
  // ---------------------------------------------------------------------------
  // An operation waits while an older one on its set is in P1 or P2, because
  // the P3 write of that one would land with or after its own array read at
  // the end of P1, and its MSHR search in P2 could miss the allocation. An
  // older operation in P3 writes before the read and needs no wait. A client
  // or walker operation reserves one MSHR, and a lookup one waiter, so that
  // P3 never has to stall.
  function automatic logic set_busy(logic [SET_W-1:0] set);
    return (p1_valid && (p1_set == set)) || (p2_valid && (p2_set == set));
  endfunction

  // The free counts are those of the previous cycle, so the allocation made
  // in that cycle is reserved as well. A free made since is seen a cycle late.
  assign reserved_mshrs = 3'(p1_valid && !p1_fill) + 3'(p2_valid && !p2_fill) +
      3'(p3_valid && !p3_fill) + 3'(mshr_alloc_last);
  assign reserved_waiters = 3'(p1_valid && p1_lookup) + 3'(p2_valid && p2_lookup) +
      3'(p3_valid && p3_lookup) + 3'(wait_alloc_last);
  assign mshr_room = mshr_free_last > MCNT_W'(reserved_mshrs);
  assign wait_room = wait_free_last > WCNT_W'(reserved_waiters);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      src_set[s]    = in_req[s].set;
      src_flush[s]  = in_flush[s];
      src_lookup[s] = in_lookup[s];
      src_valid[s]  = in_valid[s] && !order_hold[s];
    end
    src_set[SRC_WALK]    = walk_set;
    src_flush[SRC_WALK]  = 1'b0;
    src_lookup[SRC_WALK] = 1'b0;
    src_valid[SRC_WALK]  = walk_valid;

    for (int s = 0; s < SOURCES; s++) begin
      if (src_flush[s]) begin
        src_go[s] = src_valid[s] && walk_idle;
      end else begin
        src_go[s] = src_valid[s] && !set_busy(src_set[s]) && mshr_room &&
            (!src_lookup[s] || wait_room);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  // Fills go ahead of the ports and the walker. A fill that waits on the set
  // hold stalls them as well, at most until P1 and P2 drain, so that the port
  // readies do not wait for the set compare of the fill.
  assign fill_set_free = !set_busy(fill_set);
  assign fill_go       = !init_busy && fill_valid && fill_set_free;
  assign take_src      = !init_busy && !fill_valid && src_any;

  eu_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (init_busy ? '0 : src_go),
      .take   (take_src),
      .gnt    (src_gnt),
      .gnt_idx(src_idx),
      .any    (src_any)
  );

  assign in_ready[0]   = take_src && src_gnt[SRC_SEQ];
  assign in_ready[1]   = take_src && src_gnt[SRC_FW];
  assign walk_step     = take_src && src_gnt[SRC_WALK];
  assign flush_accept  = take_src && (src_idx != WALK_IDX) && src_flush[src_idx];
  assign accept        = fill_go || (take_src && !flush_accept);

  // ---------------------------------------------------------------------------
  // Granted request
  // ---------------------------------------------------------------------------
  assign take_lookup   = src_lookup[src_idx];
  assign chosen_op     = in_req[src_idx[0]].op;
  assign chosen_id     = in_req[src_idx[0]].id;
  assign chosen_row    = in_req[src_idx[0]].row;
  assign chosen_set    = in_req[src_idx[0]].set;
  assign chosen_record = in_req[src_idx[0]].record;

endmodule
