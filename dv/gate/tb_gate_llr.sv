// =============================================================================
// tb_gate_llr.sv : eu_llr netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_llr;
  import eu_pkg::*;

  localparam int NUM_MS = 2;
  localparam int IDLE_CYCLES = 20;
  localparam int READ_LATENCY = 5;
  localparam int STREAM_WAIT = 2_000;
  localparam int WATCHDOG = 6_000;
  localparam int MAX_OPEN = 16;

  `include "eu_gate_unit.svh"

  localparam int JOB = 21;
  localparam int SLOT = 13;
  localparam int TABLE = 37;

  // ---------------------------------------------------------------------------
  // Bench signals
  // ---------------------------------------------------------------------------
  eu_llr_tables_t                             tables;

  logic                                       dsp_valid;
  logic                                       dsp_ready;
  logic           [               JOB_W-1:0] dsp_job;
  logic           [              SLOT_W-1:0] dsp_slot;
  logic           [           LLR_SEL_W-1:0] dsp_llr_sel;

  logic                                       rd_req;
  logic           [              SLOT_W-1:0] rd_slot;
  plane_e                                     rd_plane;
  logic           [          BEAT_IDX_W-1:0] rd_beat;
  logic                                       rd_last;
  logic                                       rd_rel;
  logic                                       rd_gnt;
  logic                                       rd_rvalid;
  logic           [              BEAT_W-1:0] rd_rdata;

  logic           [              NUM_MS-1:0] llr_valid;
  logic           [              NUM_MS-1:0] llr_ready;
  logic           [               JOB_W-1:0] llr_job      [NUM_MS];
  logic           [          BEAT_IDX_W-1:0] llr_beat     [NUM_MS];
  logic           [              NUM_MS-1:0] llr_last;
  logic           [BEAT_W-1:0][LLR_W-1:0] llr_data     [NUM_MS];
  logic           [              NUM_MS-1:0] llr_idle;

  // ---------------------------------------------------------------------------
  // Routed netlist
  // ---------------------------------------------------------------------------
  eu_llr u_llr (
      .clk                (clk),
      .rst_n              (rst_n),
      .tables             (tables),
      .\dispatch.valid    (dsp_valid),
      .\dispatch.ready    (dsp_ready),
      .\dispatch.job      (dsp_job),
      .\dispatch.slot     (dsp_slot),
      .\dispatch.llr_sel  (dsp_llr_sel),
      .\bulk_rd.req       (rd_req),
      .\bulk_rd.slot      (rd_slot),
      .\bulk_rd.plane     (rd_plane),
      .\bulk_rd.beat      (rd_beat),
      .\bulk_rd.last      (rd_last),
      .\bulk_rd.rel       (rd_rel),
      .\bulk_rd.gnt       (rd_gnt),
      .\bulk_rd.rvalid    (rd_rvalid),
      .\bulk_rd.rdata     (rd_rdata),
      .\llr[0].valid      (llr_valid[0]),
      .\llr[0].ready      (llr_ready[0]),
      .\llr[0].job        (llr_job[0]),
      .\llr[0].beat       (llr_beat[0]),
      .\llr[0].last       (llr_last[0]),
      .\llr[0].llr        (llr_data[0]),
      .\llr[0].idle       (llr_idle[0]),
      .\llr[1].valid      (llr_valid[1]),
      .\llr[1].ready      (llr_ready[1]),
      .\llr[1].job        (llr_job[1]),
      .\llr[1].beat       (llr_beat[1]),
      .\llr[1].last       (llr_last[1]),
      .\llr[1].llr        (llr_data[1]),
      .\llr[1].idle       (llr_idle[1])
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check_known(input string phase);
    check_x(!$isunknown(dsp_ready) && !$isunknown(rd_req) && !$isunknown(llr_valid), $sformatf(
          "%s: dispatch ready %b, bulk_rd.req %b, llr valids %b",
          phase,
          dsp_ready,
          rd_req,
          llr_valid
          ));
    if (rd_req === 1'b1) begin
      check_x(!$isunknown(rd_slot) && !$isunknown(rd_plane) && !$isunknown(rd_beat) && !$isunknown(
            rd_last) && !$isunknown(rd_rel), {phase, ": bulk read fields unknown"});
    end
    for (int m = 0; m < NUM_MS; m++) begin
      if (llr_valid[m] === 1'b1) begin
        check_x(!$isunknown(llr_job[m]) && !$isunknown(llr_beat[m]) && !$isunknown(llr_last[m]),
              $sformatf("%s: LLR beat fields of port %0d unknown", phase, m));
      end
    end
  endtask

  // Plane data of the store, a fixed function of slot, plane and beat
  function automatic logic [BEAT_W-1:0] plane_data(input logic [SLOT_W-1:0] slot, input plane_e plane,
                                                   input logic [BEAT_IDX_W-1:0] beat);
    logic [BEAT_W-1:0] data;
    logic [31:0] word;
    for (int w = 0; w < BEAT_W; w += 32) begin
      word = {slot, 2'(plane), beat, 8'(w / 32), 9'd0} * 32'd2654435761;
      data[w+:32] = word ^ (word >> 13);
    end
    return data;
  endfunction

  // Table entries from -15 to +15, never -16
  function automatic logic [LLR_W-1:0] table_entry(input int t, input int code);
    return LLR_W'(((t * 7 + code * 5) % 31) - 15);
  endfunction

  // Flat, because Icarus takes no part-select of a multi-dimensional packed array
  function automatic logic [$bits(eu_llr_tables_t)-1:0] all_tables();
    logic [$bits(eu_llr_tables_t)-1:0] value;
    for (int t = 0; t < LLR_TABLES; t++) begin
      for (int c = 0; c < LLR_CODES; c++) begin
        value[(t*LLR_CODES+c)*LLR_W+:LLR_W] = table_entry(t, c);
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot store model
  // ---------------------------------------------------------------------------
  // Grants every read and returns it READ_LATENCY cycles later, in order. The
  // model drives at the falling edge, so a take seen there happens at the next
  // rising edge.
  int                    reads;
  int                    releases;
  int                    open_count;
  int                    due        [MAX_OPEN];
  logic [BEAT_W-1:0]     open_data  [MAX_OPEN];
  int                    plane_reads[3];

  always @(negedge clk) begin
    if (watch) begin
      rd_rvalid = 1'b0;
      if ((open_count != 0) && (cycle >= due[0])) begin
        rd_rvalid = 1'b1;
        rd_rdata  = open_data[0];
        for (int i = 1; i < MAX_OPEN; i++) begin
          due[i-1]       = due[i];
          open_data[i-1] = open_data[i];
        end
        open_count = open_count - 1;
      end
      if ((rd_req === 1'b1) && (rd_gnt === 1'b1)) begin
        check(rd_slot == SLOT_W'(SLOT), $sformatf("read of slot %0d", rd_slot));
        check(rd_plane != plane_e'(2'd3), "read of plane 3");
        check(open_count < MAX_OPEN, "more reads open than the model holds");
        if (open_count < MAX_OPEN) begin
          due[open_count]       = cycle + READ_LATENCY;
          open_data[open_count] = plane_data(rd_slot, rd_plane, rd_beat);
          open_count            = open_count + 1;
        end
        if (rd_plane != plane_e'(2'd3)) begin
          plane_reads[rd_plane] = plane_reads[rd_plane] + 1;
        end
        reads    = reads + 1;
        releases = releases + int'(rd_rel === 1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LLR stream check
  // ---------------------------------------------------------------------------
  // Every lane against the table and the soft code of its three plane bits
  int beats_seen;
  int lasts_seen;
  int lane_errors;
  int stream_port;

  always @(negedge clk) begin
    if (watch) begin
      for (int m = 0; m < NUM_MS; m++) begin
        if ((llr_valid[m] === 1'b1) && (llr_ready[m] === 1'b1)) begin
          logic [BEAT_W-1:0] hard;
          logic [BEAT_W-1:0] high;
          logic [BEAT_W-1:0] low;
          logic [LLR_W-1:0]  expected;
          check(llr_job[m] == JOB_W'(JOB), $sformatf("LLR beat for job %0d", llr_job[m]));
          check(llr_beat[m] == BEAT_IDX_W'(beats_seen), $sformatf(
                "LLR beat %0d, expected %0d", llr_beat[m], beats_seen));
          check(llr_last[m] == (beats_seen == LAST_BEAT), $sformatf(
                "last %b on LLR beat %0d", llr_last[m], beats_seen));
          if (stream_port < 0) begin
            stream_port = m;
          end
          check(stream_port == m, $sformatf("stream moved from port %0d to %0d", stream_port, m));
          hard = plane_data(SLOT_W'(SLOT), PLANE_HARD, BEAT_IDX_W'(beats_seen));
          high = plane_data(SLOT_W'(SLOT), PLANE_SOFT_HI, BEAT_IDX_W'(beats_seen));
          low  = plane_data(SLOT_W'(SLOT), PLANE_SOFT_LO, BEAT_IDX_W'(beats_seen));
          for (int lane = 0; lane < BEAT_W; lane++) begin
            if ((beats_seen == LAST_BEAT) && (lane >= Z)) begin
              expected = '0;
            end else begin
              expected = table_entry(TABLE, int'({low[lane], high[lane], hard[lane]}));
            end
            if (llr_data[m][lane] !== expected) begin
              lane_errors = lane_errors + 1;
              if (lane_errors <= 5) begin
                $display("beat %0d lane %0d: LLR %h, expected %h", beats_seen, lane,
                         llr_data[m][lane], expected);
              end
            end
          end
          beats_seen = beats_seen + 1;
          lasts_seen = lasts_seen + int'(llr_last[m] === 1'b1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset values and idle outputs
  // ---------------------------------------------------------------------------
  task automatic drive_unknown();
    tables      = 'x;
    dsp_valid   = 1'bx;
    dsp_job     = 'x;
    dsp_slot    = 'x;
    dsp_llr_sel = 'x;
    rd_gnt      = 1'bx;
    rd_rvalid   = 1'bx;
    rd_rdata    = 'x;
    llr_ready   = 'x;
    llr_idle    = 'x;
  endtask

  task automatic drive_reset();
    tables      <= all_tables();
    dsp_valid   <= 1'b0;
    dsp_job     <= '0;
    dsp_slot    <= '0;
    dsp_llr_sel <= '0;
    rd_gnt      <= 1'b0;
    rd_rvalid   <= 1'b0;
    rd_rdata    <= '0;
    llr_ready   <= '0;
    llr_idle    <= '1;
  endtask

  task automatic check_idle();
    check((rd_req === 1'b0) && (llr_valid === '0), "activity after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int waited;

    reads       = 0;
    releases    = 0;
    open_count  = 0;
    beats_seen  = 0;
    lasts_seen  = 0;
    lane_errors = 0;
    stream_port = -1;
    for (int p = 0; p < 3; p++) begin
      plane_reads[p] = 0;
    end

    reset();
    idle_after_reset();

    // One dispatch, its three planes read and streamed as LLRs
    watch = 1'b1;
    @(negedge clk);
    rd_gnt      = 1'b1;
    llr_ready   = '1;
    dsp_valid   = 1'b1;
    dsp_job     = JOB_W'(JOB);
    dsp_slot    = SLOT_W'(SLOT);
    dsp_llr_sel = LLR_SEL_W'(TABLE);
    @(posedge clk);
    while (dsp_ready !== 1'b1) begin
      @(posedge clk);
    end
    @(negedge clk);
    dsp_valid = 1'b0;

    waited = 0;
    while ((lasts_seen == 0) && (waited < STREAM_WAIT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (IDLE_CYCLES) @(posedge clk);
    check(beats_seen == CW_BEATS, $sformatf("%0d LLR beats", beats_seen));
    check(lasts_seen == 1, $sformatf("%0d last beats", lasts_seen));
    check(lane_errors == 0, $sformatf("%0d lanes differ from the table", lane_errors));
    check((plane_reads[0] == CW_BEATS) && (plane_reads[1] == CW_BEATS) && (plane_reads[2] ==
          CW_BEATS), $sformatf(
          "plane reads %0d, %0d, %0d", plane_reads[0], plane_reads[1], plane_reads[2]));
    check(open_count == 0, $sformatf("%0d reads not returned", open_count));

    $display("%0d bulk reads, %0d of them releasing the slot, %0d LLR beats", reads, releases,
             beats_seen);
    finish_bench();
  end

endmodule
