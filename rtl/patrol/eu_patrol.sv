// =============================================================================
// eu_patrol.sv : patrol cursors over the firmware block list
// =============================================================================

module eu_patrol
  import eu_pkg::*;
#(
    parameter int NUM_CURSORS = 8,
    parameter int NUM_DIES    = 64
) (
    input  logic               clk,
    input  logic               rst_n,
    input  eu_patrol_cfg_t     cfg,
           eu_patrol_if.patrol seq,
           eu_rec_if.client    rec,
    output eu_patrol_evt_t     evt,
    output eu_patrol_stat_t    stat
);

  localparam int SEL_W = ($clog2(NUM_CURSORS) > 0) ? $clog2(NUM_CURSORS) : 1;
  localparam int LEN_W = LIST_IDX_W + 1;

  localparam logic [LEN_W-1:0] LIST_FULL = LEN_W'(PATROL_LIST);
  localparam logic [PAGE_W:0] PAGES_MAX = (PAGE_W + 1)'(1 << PAGE_W);
  localparam logic [ERRCNT_W-1:0] COUNT_MAX = '1;
  localparam logic [CWI_W-1:0] LAST_CW = '1;

  typedef enum logic [1:0] {
    CURSOR_FREE  = 2'd0,
    CURSOR_READY = 2'd1,
    CURSOR_HELD  = 2'd2,
    CURSOR_WAIT  = 2'd3
  } cursor_e;

  typedef struct packed {
    cursor_e             state;
    logic                write;
    logic [DIE_W-1:0]    die;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   last_page;
    logic [PAGE_W-1:0]   page;
    logic [CWI_W-1:0]    cw;
    logic                marked;
    logic [ERRCNT_W-1:0] count;
  } cursor_t;

  function automatic logic die_bit(logic [MAX_DIES-1:0] bits, logic [DIE_W-1:0] die);
    return (int'(die) < NUM_DIES) && bits[die];
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  cursor_t          [NUM_CURSORS-1:0]                  cursor;

  logic                                                busy;
  logic                                                running;
  logic             [      LEN_W-1:0]                  next;
  logic             [           15:0]                  passes;
  logic             [      LEN_W-1:0]                  length;
  logic                                                entries_left;
  logic                                                all_free;
  logic                                                pass_end;

  logic                                                take;
  logic             [      SEL_W-1:0]                  take_idx;
  eu_patrol_entry_t                                    take_entry;
  logic             [     PAGE_W-1:0]                  take_last_page;

  logic                                                rpt_valid;
  logic             [      SEL_W-1:0]                  rpt_idx;
  patrol_result_e                                      rpt_result;

  logic             [   MAX_DIES-1:0]                  die_claim;
  logic             [   MAX_DIES-1:0]                  claim_set;
  logic             [   MAX_DIES-1:0]                  claim_clear;

  logic             [NUM_CURSORS-1:0]                  eligible;
  logic             [NUM_CURSORS-1:0]                  eligible_gnt;
  logic             [   MAX_DIES-1:0][NUM_CURSORS-1:0] on_die;
  logic             [      SEL_W-1:0]                  eligible_idx;
  logic                                                eligible_any;
  logic                                                req_held;
  logic             [      SEL_W-1:0]                  req_idx;
  logic                                                req_fire;
  logic                                                req_take;
  logic                                                req_refuse;
  logic                                                load;

  logic             [NUM_CURSORS-1:0]                  writers;
  logic             [      SEL_W-1:0]                  writer_idx;
  logic                                                writer_any;
  logic                                                rec_held;
  logic             [   ERRCNT_W-1:0]                  rec_count;
  logic                                                rec_fire;
  logic                                                rec_load;

  // The write grant is used by index, and patrol gets no responses
  // verilator lint_off UNUSEDSIGNAL
  logic             [NUM_CURSORS-1:0]                  writer_gnt;
  logic                                                rsp_unused;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  assign length       = (cfg.length > LIST_FULL) ? LIST_FULL : cfg.length;
  assign entries_left = running && (next < length);

  always_comb begin
    all_free = 1'b1;
    for (int c = 0; c < NUM_CURSORS; c++) begin
      all_free &= (cursor[c].state == CURSOR_FREE) && !cursor[c].write;
    end
  end

  assign pass_end = busy && !entries_left && all_free && !rec_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      running <= 1'b0;
      next    <= '0;
      passes  <= '0;
    end else begin
      if (!busy) begin
        if (cfg.start) begin
          busy    <= 1'b1;
          running <= 1'b1;
          next    <= '0;
        end
      end else if (pass_end) begin
        busy    <= 1'b0;
        running <= 1'b0;
        next    <= length;
        passes  <= passes + 1'b1;
      end else if (cfg.stop) begin
        running <= 1'b0;
      end
      if (take) begin
        next <= next + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry take
  // ---------------------------------------------------------------------------
  // The lowest free cursor takes the next entry, one entry a cycle
  always_comb begin
    take     = 1'b0;
    take_idx = '0;
    for (int c = NUM_CURSORS - 1; c >= 0; c--) begin
      if ((cursor[c].state == CURSOR_FREE) && !cursor[c].write) begin
        take     = entries_left;
        take_idx = SEL_W'(unsigned'(c));
      end
    end
  end

  assign take_entry = cfg.list[next[LIST_IDX_W-1:0]];

  always_comb begin
    if (cfg.pages == '0) begin
      take_last_page = '0;
    end else if (cfg.pages > PAGES_MAX) begin
      take_last_page = '1;
    end else begin
      take_last_page = PAGE_W'(cfg.pages - 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Results are registered before they touch the cursors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpt_valid  <= 1'b0;
      rpt_idx    <= '0;
      rpt_result <= PATROL_CLEAN;
    end else begin
      rpt_valid  <= seq.rpt_valid;
      rpt_idx    <= SEL_W'(seq.rpt_cursor);
      rpt_result <= seq.rpt_result;
    end
  end

  // ---------------------------------------------------------------------------
  // Request select
  // ---------------------------------------------------------------------------
  // A die is claimed from the select until the result of its read arrives,
  // so a second cursor of the same die never gets in between. DIE_IDLE only
  // steers the select, and eu_seq refuses a request whose die is busy.
  always_comb begin
    for (int c = 0; c < NUM_CURSORS; c++) begin
      eligible[c] = running && (cursor[c].state == CURSOR_READY) &&
          die_bit(seq.die_idle, cursor[c].die) && !die_claim[cursor[c].die];
    end
  end

  eu_rr_arb #(
      .N(NUM_CURSORS)
  ) u_req_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .take   (load),
      .gnt    (eligible_gnt),
      .gnt_idx(eligible_idx),
      .any    (eligible_any)
  );

  // The request register is held until eu_seq takes or refuses it
  assign seq.req_valid = req_held;
  assign req_fire      = req_held && seq.req_ready;
  assign req_take      = req_fire && !seq.req_refused;
  assign req_refuse    = req_fire && seq.req_refused;
  assign load          = eligible_any && (!req_held || req_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held <= 1'b0;
      req_idx  <= '0;
    end else begin
      if (load) begin
        req_held <= 1'b1;
        req_idx  <= eligible_idx;
      end else if (req_fire) begin
        req_held <= 1'b0;
      end
    end
  end

  assign seq.req_cursor = CURSOR_W'(req_idx);
  assign seq.req_die    = cursor[req_idx].die;
  assign seq.req_block  = cursor[req_idx].block;
  assign seq.req_page   = cursor[req_idx].page;
  assign seq.req_cw     = cursor[req_idx].cw;

  // ---------------------------------------------------------------------------
  // Die claims
  // ---------------------------------------------------------------------------
  // The claim of a new request is formed from the one-hot grant, to keep the
  // die decode off the path from die_idle
  always_comb begin
    for (int d = 0; d < MAX_DIES; d++) begin
      for (int c = 0; c < NUM_CURSORS; c++) begin
        on_die[d][c] = (int'(cursor[c].die) == d);
      end
    end
  end

  always_comb begin
    claim_clear = '0;
    for (int d = 0; d < MAX_DIES; d++) begin
      claim_set[d] = load && ((eligible_gnt & on_die[d]) != '0);
    end
    if (req_refuse) begin
      claim_clear[cursor[req_idx].die] = 1'b1;
    end
    if (rpt_valid) begin
      claim_clear[cursor[rpt_idx].die] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      die_claim <= '0;
    end else begin
      die_claim <= (die_claim & ~claim_clear) | claim_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CURSORS; c++) begin
      writers[c] = cursor[c].write;
    end
  end

  eu_rr_arb #(
      .N(NUM_CURSORS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (writers),
      .take   (rec_load),
      .gnt    (writer_gnt),
      .gnt_idx(writer_idx),
      .any    (writer_any)
  );

  assign rec_fire = rec.req_valid && rec.req_ready;
  assign rec_load = writer_any && (!rec_held || rec_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_held <= 1'b0;
    end else if (rec_load) begin
      rec_held <= 1'b1;
    end else if (rec_fire) begin
      rec_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.req_die   <= '0;
      rec.req_block <= '0;
      rec_count     <= '0;
    end else if (rec_load) begin
      rec.req_die   <= cursor[writer_idx].die;
      rec.req_block <= cursor[writer_idx].block;
      rec_count     <= cursor[writer_idx].count;
    end
  end

  // eu_rec answers no patrol result write, so the response fields are unused
  assign rsp_unused = rec.rsp_valid || (rec.rsp_id != '0) || (rec.rsp_op != REC_LOOKUP) ||
      (rec.rsp_record != '0) || rec.rsp_err;

  always_comb begin
    rec.req_valid              = rec_held;
    rec.req_op                 = REC_SET_PATROL;
    rec.req_id                 = '0;
    rec.req_record             = '0;
    rec.req_record.error_pages = rec_count;
    rec.req_record.detected    = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Cursors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CURSORS; c++) begin
        cursor[c]       <= '0;
        cursor[c].state <= CURSOR_FREE;
      end
    end else begin
      for (int c = 0; c < NUM_CURSORS; c++) begin
        logic marked_now;
        logic page_end;
        marked_now = cursor[c].marked || (rpt_result == PATROL_ERRORS);
        page_end   = (cursor[c].cw == LAST_CW);

        // Take, passing over an entry whose die is not in this build
        if (take && (take_idx == SEL_W'(unsigned'(c)))) begin
          cursor[c].state     <= (int'(take_entry.die) < NUM_DIES) ? CURSOR_READY : CURSOR_FREE;
          cursor[c].die       <= take_entry.die;
          cursor[c].block     <= take_entry.block;
          cursor[c].last_page <= take_last_page;
          cursor[c].page      <= '0;
          cursor[c].cw        <= '0;
          cursor[c].marked    <= 1'b0;
          cursor[c].count     <= '0;
        end

        // Stopped pass
        if ((cursor[c].state == CURSOR_READY) && !running) begin
          cursor[c].state <= CURSOR_FREE;
        end

        // Request register
        if (load && (eligible_idx == SEL_W'(unsigned'(c)))) begin
          cursor[c].state <= CURSOR_HELD;
        end else if (req_held && (req_idx == SEL_W'(unsigned'(c)))) begin
          if (req_take) begin
            cursor[c].state <= CURSOR_WAIT;
          end else if (req_refuse) begin
            cursor[c].state <= running ? CURSOR_READY : CURSOR_FREE;
          end
        end

        // Result
        if (rpt_valid && (rpt_idx == SEL_W'(unsigned'(c)))) begin
          case (rpt_result)
            PATROL_CLEAN, PATROL_ERRORS: begin
              if (page_end) begin
                cursor[c].marked <= 1'b0;
                cursor[c].page   <= cursor[c].page + 1'b1;
                if (marked_now && (cursor[c].count != COUNT_MAX)) begin
                  cursor[c].count <= cursor[c].count + 1'b1;
                end
              end else begin
                cursor[c].marked <= marked_now;
              end
              cursor[c].cw <= cursor[c].cw + 1'b1;
              if (page_end && (cursor[c].page == cursor[c].last_page)) begin
                cursor[c].state <= CURSOR_FREE;
                cursor[c].write <= 1'b1;
              end else begin
                cursor[c].state <= running ? CURSOR_READY : CURSOR_FREE;
              end
            end
            PATROL_LOST: cursor[c].state <= running ? CURSOR_READY : CURSOR_FREE;
            default:     cursor[c].state <= CURSOR_FREE;
          endcase
        end

        // Record register
        if (rec_load && (writer_idx == SEL_W'(unsigned'(c)))) begin
          cursor[c].write <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.read       <= req_take;
      evt.block_done <= rec_fire;
      evt.pass_done  <= pass_end;
    end
  end

  assign stat.busy   = busy;
  assign stat.next   = next;
  assign stat.passes = passes;

endmodule
