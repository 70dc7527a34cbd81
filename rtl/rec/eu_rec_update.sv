// =============================================================================
// eu_rec_update.sv : record cache P3 fill, write-back and array writes
// =============================================================================

module eu_rec_update
  import eu_pkg::*;
  import eu_rec_pkg::*;
#(
    parameter int MSHRS = 16,
    parameter int IDX_W = $clog2(MSHRS)
) (
    // Operation in P3
    input logic              p3_valid,
    input kind_e             p3_kind,
    input logic  [ROW_W-1:0] p3_row,
    input logic  [REC_W-1:0] p3_mask,
    input logic  [REC_W-1:0] p3_value,
    input logic  [IDX_W-1:0] p3_fill_idx,

    // Registered compare
    input look_t              p3_look,
    input logic  [PLRU_W-1:0] p3_plru,
    input logic  [ MSHRS-1:0] p3_cam,

    // MSHR file state
    input logic [MSHRS-1:0]            mshr_busy,
    input logic [IDX_W-1:0]            mshr_free_idx,
    input logic [MSHRS-1:0][REC_W-1:0] upd_mask,
    input logic [MSHRS-1:0][REC_W-1:0] upd_value,
    input logic [MSHRS-1:0][REC_W-1:0] fill_data,
    input logic [MSHRS-1:0]            fill_err,

    // MSHR commands
    output logic [IDX_W-1:0] cam_idx,
    output logic             alloc_read,
    output logic             alloc_wb,
    output logic [ROW_W-1:0] alloc_row,
    output logic [REC_W-1:0] alloc_record,
    output logic             merge,
    output logic             merge_write,
    output logic [REC_W-1:0] op_mask,
    output logic [REC_W-1:0] op_value,
    output logic             fill_done,
    output logic             fill_evict,
    output logic [ROW_W-1:0] evict_row,
    output logic [REC_W-1:0] evict_record,
    output logic             walk_rewind,

    // Waiter commands
    output logic             wait_alloc,
    output logic             wait_ready,
    output logic [IDX_W-1:0] wait_idx,
    output logic [REC_W-1:0] wait_mask,
    output logic [REC_W-1:0] wait_value,

    // Array writes
    output logic                    tag_we,
    output tag_t       [  WAYS-1:0] tag_wdata,
    output logic                    rec_we,
    output eu_record_t [  WAYS-1:0] rec_wdata,
    output logic                    plru_we,
    output logic       [PLRU_W-1:0] plru_wdata
);

  // Tree pseudo-LRU: bit 0 names the older half, bits 1 and 2 the older way
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] tree, logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = tree;
    if (way[1]) begin
      next[0] = 1'b0;
      next[2] = !way[0];
    end else begin
      next[0] = 1'b1;
      next[1] = !way[0];
    end
    return next;
  endfunction

  logic [MSHRS-1:0] cam_live;
  logic             cam_hit;
  logic [WAY_W-1:0] victim;
  logic [REC_W-1:0] fill_record;
  logic             fill_dirty;

  // ---------------------------------------------------------------------------
  // MSHR search and victim
  // ---------------------------------------------------------------------------
  // An MSHR that P2 found may have been freed by its B response since, so the
  // search result only counts for entries that are still busy.
  assign cam_live = p3_cam & mshr_busy;
  assign cam_hit  = |cam_live;
  assign victim   = p3_look.invalid_any ? p3_look.invalid_way : plru_victim(p3_plru);

  always_comb begin
    cam_idx = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (cam_live[i]) begin
        cam_idx = cam_idx | IDX_W'(unsigned'(i));
      end
    end
  end

  assign fill_record  = (fill_data[p3_fill_idx] & ~upd_mask[p3_fill_idx]) | upd_value[p3_fill_idx];
  assign fill_dirty   = (upd_mask[p3_fill_idx] != '0) || fill_err[p3_fill_idx];
  assign evict_row    = p3_look.tags[victim].row;
  assign evict_record = p3_look.recs[victim];

  // ---------------------------------------------------------------------------
  // MSHR and waiter commands
  // ---------------------------------------------------------------------------
  always_comb begin
    logic client;
    client = p3_valid && ((p3_kind == KIND_LOOKUP) || (p3_kind == KIND_WRITE));

    alloc_read = client && !p3_look.hit && !cam_hit;
    alloc_wb = p3_valid && (p3_kind == KIND_FLUSH) && p3_look.dirty_any;
    alloc_row = alloc_wb ? p3_look.tags[p3_look.dirty_way].row : p3_row;
    alloc_record = p3_look.recs[p3_look.dirty_way];
    merge = client && !p3_look.hit && cam_hit;
    merge_write = (p3_kind == KIND_WRITE);
    op_mask = (p3_kind == KIND_WRITE) ? p3_mask : '0;
    op_value = (p3_kind == KIND_WRITE) ? p3_value : '0;
    fill_done = p3_valid && (p3_kind == KIND_FILL);
    fill_evict = p3_look.tags[victim].valid && p3_look.tags[victim].dirty;
    walk_rewind = alloc_wb && p3_look.dirty_more;

    wait_alloc = p3_valid && (p3_kind == KIND_LOOKUP);
    wait_ready = p3_look.hit;
    wait_idx = cam_hit ? cam_idx : mshr_free_idx;
    wait_mask = cam_hit ? upd_mask[cam_idx] : '0;
    wait_value = p3_look.hit ? p3_look.recs[p3_look.hit_way] : (cam_hit ? upd_value[cam_idx] : '0);
  end

  // ---------------------------------------------------------------------------
  // Array writes
  // ---------------------------------------------------------------------------
  always_comb begin
    tag_wdata  = p3_look.tags;
    rec_wdata  = p3_look.recs;
    plru_wdata = p3_plru;
    tag_we     = 1'b0;
    rec_we     = 1'b0;
    plru_we    = 1'b0;
    if (p3_valid) begin
      case (p3_kind)
        KIND_LOOKUP: begin
          plru_we    = p3_look.hit;
          plru_wdata = plru_touch(p3_plru, p3_look.hit_way);
        end
        KIND_WRITE: begin
          tag_we = p3_look.hit;
          tag_wdata[p3_look.hit_way].dirty = 1'b1;
          rec_we = p3_look.hit;
          rec_wdata[p3_look.hit_way]       = (REC_W'(p3_look.recs[p3_look.hit_way]) & ~p3_mask) | p3_value;
          plru_we = p3_look.hit;
          plru_wdata = plru_touch(p3_plru, p3_look.hit_way);
        end
        KIND_FILL: begin
          tag_we            = 1'b1;
          tag_wdata[victim] = '{valid: 1'b1, dirty: fill_dirty, row: p3_row};
          rec_we            = 1'b1;
          rec_wdata[victim] = fill_record;
          plru_we           = 1'b1;
          plru_wdata        = plru_touch(p3_plru, victim);
        end
        default: begin
          tag_we                             = p3_look.dirty_any;
          tag_wdata[p3_look.dirty_way].valid = 1'b0;
          tag_wdata[p3_look.dirty_way].dirty = 1'b0;
        end
      endcase
    end
  end

endmodule
