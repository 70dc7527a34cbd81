// =============================================================================
// eu_llr.sv : soft codes to channel LLR beats for the min-sum decoders
// =============================================================================

module eu_llr
  import eu_pkg::*;
#(
    parameter int NUM_MS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input eu_llr_tables_t       tables,
          eu_ms_dispatch_if.dst dispatch,
          eu_slot_rd_if.reader  bulk_rd,
          eu_llr_if.src         llr     [NUM_MS]
);

  localparam int MS_IDX_W = ($clog2(NUM_MS) > 0) ? $clog2(NUM_MS) : 1;
  localparam int DISPATCH_W = JOB_W + SLOT_W + LLR_SEL_W;
  localparam int CODE_W = 3 * BEAT_W;
  localparam int DISPATCH_DEPTH = 2;
  localparam int CODE_DEPTH = 2;
  localparam int BEATS_HELD = CODE_DEPTH + 1;
  localparam int DISPATCH_CNT_W = $clog2(DISPATCH_DEPTH + 1);
  localparam logic [DISPATCH_CNT_W-1:0] DISPATCH_FULL = DISPATCH_CNT_W'(DISPATCH_DEPTH);
  localparam int HALF_LANES = BEAT_W / 2;
  localparam logic [BEAT_IDX_W-1:0] LAST_IDX = BEAT_IDX_W'(LAST_BEAT);
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};

  typedef logic [LLR_CODES-1:0][LLR_W-1:0] llr_table_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // FIFO counts, the code FIFO in_ready and the read state are observed only
  // by eu_llr_chk. The held-beat limit in eu_llr_read keeps the code FIFO
  // from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(DISPATCH_DEPTH+1)-1:0]            dispatch_count;
  logic       [    $clog2(CODE_DEPTH+1)-1:0]            code_count;
  logic                                                 code_in_ready;
  logic                                                 dispatch_in_ready;
  logic                                                 reading;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                 dispatch_room;
  logic                                                 dispatch_push;

  logic                                                 head_valid;
  logic       [              DISPATCH_W-1:0]            head;
  logic       [                   JOB_W-1:0]            head_job;
  logic       [                  SLOT_W-1:0]            head_slot;
  logic       [               LLR_SEL_W-1:0]            head_sel;

  logic       [                  NUM_MS-1:0]            idle;
  logic       [                  NUM_MS-1:0]            ms_ready;
  logic       [                  NUM_MS-1:0]            target_pick;
  logic       [                MS_IDX_W-1:0]            target_pick_idx;
  logic                                                 start;
  logic                                                 active;
  logic       [                   JOB_W-1:0]            job;
  logic       [                MS_IDX_W-1:0]            target;
  llr_table_t                                           table_q;
  llr_table_t                                           table_pick;

  logic                                                 code_valid;
  logic       [                  CODE_W-1:0]            code_planes;
  logic                                                 code_out_valid;
  logic       [                  CODE_W-1:0]            code_out;
  logic                                                 code_pop;

  logic                                                 out_valid;
  logic                                                 out_ready;
  logic       [              BEAT_IDX_W-1:0]            out_beat;
  logic       [              BEAT_IDX_W-1:0]            next_beat;
  logic       [                  BEAT_W-1:0][LLR_W-1:0] out_llr;
  logic                                                 out_fire;
  logic                                                 out_last;

  // ---------------------------------------------------------------------------
  // Soft dispatches, in arrival order
  // ---------------------------------------------------------------------------
  // The port is ready only while the FIFO has room. Taking a dispatch into a
  // full FIFO in the cycle of a pop would carry the decoder idle flags through
  // the start decision to dispatch.ready.
  assign dispatch_room  = (dispatch_count != DISPATCH_FULL);
  assign dispatch_push  = dispatch.valid && dispatch_room;
  assign dispatch.ready = dispatch_room;

  eu_fifo #(
      .WIDTH(DISPATCH_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dispatch_push),
      .in_ready (dispatch_in_ready),
      .in_data  ({dispatch.job, dispatch.slot, dispatch.llr_sel}),
      .out_valid(head_valid),
      .out_ready(start),
      .out_data (head),
      .count    (dispatch_count)
  );

  assign {head_job, head_slot, head_sel} = head;

  // ---------------------------------------------------------------------------
  // Start on the lowest idle decoder once the previous stream is out
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_MS; i++) begin : g_link_in
    assign idle[i]     = llr[i].idle;
    assign ms_ready[i] = llr[i].ready;
  end

  assign target_pick = idle & (~idle + 1'b1);
  assign start       = head_valid && !active && (idle != '0);

  always_comb begin
    target_pick_idx = '0;
    for (int i = 0; i < NUM_MS; i++) begin
      if (target_pick[i]) begin
        target_pick_idx = target_pick_idx | MS_IDX_W'(unsigned'(i));
      end
    end
  end

  // An entry of -16 is used as -15 so that every LLR has a magnitude of 15 at most
  always_comb begin
    table_pick = tables[head_sel];
    for (int code = 0; code < LLR_CODES; code++) begin
      if (table_pick[code] == LLR_MIN) begin
        table_pick[code] = LLR_MIN + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      job    <= '0;
      target <= '0;
    end else if (start) begin
      active <= 1'b1;
      job    <= head_job;
      target <= target_pick_idx;
    end else if (out_fire && out_last) begin
      active <= 1'b0;
    end
  end

  // The table is copied when the stream starts, so later writes reach only
  // the codewords that start after them.
  always_ff @(posedge clk) begin
    if (start) begin
      table_q <= table_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Plane reads
  // ---------------------------------------------------------------------------
  eu_llr_read #(
      .BEATS_HELD(BEATS_HELD)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_slot (head_slot),
      .reading    (reading),
      .bulk_rd    (bulk_rd),
      .code_valid (code_valid),
      .code_planes(code_planes),
      .beat_done  (out_fire)
  );

  eu_fifo #(
      .WIDTH(CODE_W),
      .DEPTH(CODE_DEPTH)
  ) u_code_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (code_valid),
      .in_ready (code_in_ready),
      .in_data  (code_planes),
      .out_valid(code_out_valid),
      .out_ready(code_pop),
      .out_data (code_out),
      .count    (code_count)
  );

  // ---------------------------------------------------------------------------
  // Table lookup into the output register
  // ---------------------------------------------------------------------------
  assign out_ready = ms_ready[target];
  assign out_fire  = out_valid && out_ready;
  assign out_last  = (out_beat == LAST_IDX);
  assign code_pop  = code_out_valid && (!out_valid || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= '0;
      next_beat <= '0;
    end else begin
      if (start) begin
        next_beat <= '0;
      end else if (code_pop) begin
        next_beat <= next_beat + 1'b1;
      end
      if (code_pop) begin
        out_valid <= 1'b1;
        out_beat  <= next_beat;
      end else if (out_fire) begin
        out_valid <= 1'b0;
      end
    end
  end

  // Lanes Z to 2Z - 1 of the last beat carry LLR zero
  always_ff @(posedge clk) begin
    if (code_pop) begin
      for (int lane = 0; lane < BEAT_W; lane++) begin
        if ((next_beat == LAST_IDX) && (lane >= HALF_LANES)) begin
          out_llr[lane] <= '0;
        end else begin
          out_llr[lane] <= table_q[{
            code_out[2*BEAT_W+lane], code_out[BEAT_W+lane], code_out[lane]
          }];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Links to the decoders
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_MS; i++) begin : g_link_out
    assign llr[i].valid = out_valid && (int'(target) == i);
    assign llr[i].job   = job;
    assign llr[i].beat  = out_beat;
    assign llr[i].last  = out_last;
    assign llr[i].llr   = out_llr;
  end

endmodule
