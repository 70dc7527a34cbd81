// =============================================================================
// eu_xor_data.sv : accumulator RAMs, member data and result stream
// =============================================================================

module eu_xor_data
  import eu_pkg::*;
#(
    parameter int NUM_ACC     = 2,
    parameter int CLEAN_DEPTH = 8,
    parameter int ACC_IDX_W   = (NUM_ACC > 1) ? $clog2(NUM_ACC) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                 [  NUM_ACC-1:0]            acc_run,
    input  logic                 [  NUM_ACC-1:0]            acc_keep,
    input  logic                 [  NUM_ACC-1:0]            acc_clear,
    input  logic                 [  NUM_ACC-1:0][JOB_W-1:0] acc_owner,
    input  logic                                            clean_valid,
    output logic                                            clean_ready,
    input  logic                 [ACC_IDX_W-1:0]            clean_acc,
    input  logic                 [   SLOT_W-1:0]            clean_slot,
    input  logic                                            clean_counted,
    input  logic                                            stream_valid,
    input  logic                 [ACC_IDX_W-1:0]            stream_acc,
    input  logic                 [    JOB_W-1:0]            stream_job,
    input  logic                                            stream_flip,
    output logic                                            stream_done,
    output logic                 [ACC_IDX_W-1:0]            stream_done_acc,
    output logic                                            drain_valid,
    output logic                 [ACC_IDX_W-1:0]            drain_acc,
    output logic                                            drain_clean,
           eu_member_beat_if.dst                            member_beat,
           eu_slot_rd_if.reader                             bulk_rd,
           eu_dec_res_if.src                                res
);

  // Reads open between a grant here and its data: two in the slice of the
  // bulk sharer, SLOT_RD_LAT + 2 at the store and one in the return register
  localparam int TAG_DEPTH = SLOT_RD_LAT + 5;
  localparam logic [BEAT_IDX_W-1:0] LAST_OUT_BEAT = BEAT_IDX_W'(HOST_BEATS - 1);

  typedef struct packed {
    logic [ACC_IDX_W-1:0] acc;
    logic [SLOT_W-1:0]    slot;
    logic                 counted;
  } clean_t;

  typedef struct packed {
    logic [ACC_IDX_W-1:0]  acc;
    logic                  last;
    logic                  counted;
    logic [BEAT_IDX_W-1:0] beat;
  } tag_t;

  typedef struct packed {
    logic                  valid;
    logic [ACC_IDX_W-1:0]  acc;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  keep;
    logic                  drain;
    logic                  clean;
    logic [BEAT_W-1:0]     data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  clean_t                                             clean_in;
  clean_t                                             clean_head;
  logic                                               clean_head_valid;
  logic                                               clean_pop;
  // The clean queue holds at most the members allowed in flight, and its
  // count is left to the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic   [$clog2(CLEAN_DEPTH+1)-1:0]                 clean_count;
  // verilator lint_on UNUSEDSIGNAL
  logic   [           BEAT_IDX_W-1:0]                 read_beat;
  logic                                               read_fire;

  tag_t                                               tag_in;
  tag_t                                               tag_head;
  // Reads issue only on a grant and every grant returns data, so the tag
  // queue never fills and its flags are left to the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                                               tag_in_ready;
  logic                                               tag_head_valid;
  logic   [  $clog2(TAG_DEPTH+1)-1:0]                 tag_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                                               member_fire;
  tag_t                                               held_tag;
  logic   [               BEAT_W-1:0]                 held_data;
  logic                                               held_valid;
  tag_t                                               clean_tag;
  logic   [               BEAT_W-1:0]                 clean_data;
  logic                                               clean_take;
  logic   [           BEAT_IDX_W-1:0]                 member_index;
  logic   [            ACC_IDX_W-1:0]                 member_acc;
  logic                                               member_counted;

  beat_t                                              beat_in;
  beat_t                                              stage_a;
  beat_t                                              stage_b;
  logic                                               stage_a_written;
  logic                                               stage_b_written;
  logic                                               rmw_read;
  logic                                               collision;
  logic   [               BEAT_W-1:0]                 old_data;
  logic   [               BEAT_W-1:0]                 new_data;
  logic                                               last_write;
  logic   [            ACC_IDX_W-1:0]                 last_acc;
  logic   [           BEAT_IDX_W-1:0]                 last_beat;
  logic   [               BEAT_W-1:0]                 last_data;
  logic   [              NUM_ACC-1:0][HOST_BEATS-1:0] written;

  logic   [              NUM_ACC-1:0]                 ram_re;
  logic   [              NUM_ACC-1:0][BEAT_IDX_W-1:0] ram_raddr;
  logic   [              NUM_ACC-1:0][    BEAT_W-1:0] ram_rdata;
  logic   [              NUM_ACC-1:0]                 ram_we;

  logic                                               stream_ready;
  logic                                               stream_take;
  logic                                               stream_active;
  logic   [            ACC_IDX_W-1:0]                 stream_idx;
  logic   [                JOB_W-1:0]                 stream_owner;
  logic                                               stream_fix;
  logic   [           BEAT_IDX_W-1:0]                 stream_beat;
  logic                                               stream_read;
  logic   [            ACC_IDX_W-1:0]                 inflight_acc;
  logic                                               inflight_last;
  logic   [               BEAT_W-1:0]                 stream_data;
  // A rebuild always succeeds with no iterations, so the link carries
  // constants for these fields.
  // verilator lint_off UNUSEDSIGNAL
  logic                                               stream_ok;
  logic   [               ITER_W-1:0]                 stream_iterations;
  logic   [               CORR_W-1:0]                 stream_corrected;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Clean members: beats 0 to 64 of the hard plane, slot released at the last
  // ---------------------------------------------------------------------------
  assign clean_in.acc     = clean_acc;
  assign clean_in.slot    = clean_slot;
  assign clean_in.counted = clean_counted;

  eu_fifo #(
      .WIDTH($bits(clean_t)),
      .DEPTH(CLEAN_DEPTH)
  ) u_clean_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (clean_valid),
      .in_ready (clean_ready),
      .in_data  (clean_in),
      .out_valid(clean_head_valid),
      .out_ready(clean_pop),
      .out_data (clean_head),
      .count    (clean_count)
  );

  assign bulk_rd.req   = clean_head_valid;
  assign bulk_rd.slot  = clean_head.slot;
  assign bulk_rd.plane = PLANE_HARD;
  assign bulk_rd.beat  = read_beat;
  assign bulk_rd.last  = (read_beat == LAST_OUT_BEAT);
  assign bulk_rd.rel   = bulk_rd.last;
  assign read_fire     = bulk_rd.req && bulk_rd.gnt;
  assign clean_pop     = read_fire && bulk_rd.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beat <= '0;
    end else if (read_fire) begin
      read_beat <= bulk_rd.last ? '0 : read_beat + 1'b1;
    end
  end

  assign tag_in.acc     = clean_head.acc;
  assign tag_in.last    = bulk_rd.last;
  assign tag_in.counted = clean_head.counted;
  assign tag_in.beat    = read_beat;

  eu_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_fire),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_head_valid),
      .out_ready(bulk_rd.rvalid),
      .out_data (tag_head),
      .count    (tag_count)
  );

  // ---------------------------------------------------------------------------
  // Released members: sections from eu_out, one after another
  // ---------------------------------------------------------------------------
  // Slot data cannot wait. A beat that returns beside a member beat is held
  // for one cycle, and member beats wait while one is held, which keeps
  // rvalid off the ready output.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= bulk_rd.rvalid && (held_valid || member_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (bulk_rd.rvalid) begin
      held_tag  <= tag_head;
      held_data <= bulk_rd.rdata;
    end
  end

  assign clean_take = held_valid || (bulk_rd.rvalid && !member_fire);
  assign clean_tag = held_valid ? held_tag : tag_head;
  assign clean_data = held_valid ? held_data : bulk_rd.rdata;

  assign member_beat.ready = !held_valid;
  assign member_fire = member_beat.valid && member_beat.ready;
  assign member_acc = ACC_IDX_W'(member_beat.acc);
  assign member_counted    = (int'(member_beat.acc) < NUM_ACC) && acc_run[member_acc] &&
      (acc_owner[member_acc] == member_beat.parent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_index <= '0;
    end else if (member_fire) begin
      member_index <= member_beat.last ? '0 : member_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat selection, upper half of beat 64 cleared
  // ---------------------------------------------------------------------------
  always_comb begin
    beat_in = '0;
    if (clean_take) begin
      beat_in.valid = 1'b1;
      beat_in.acc   = clean_tag.acc;
      beat_in.beat  = clean_tag.beat;
      beat_in.keep  = clean_tag.counted && acc_keep[clean_tag.acc];
      beat_in.drain = clean_tag.counted && clean_tag.last;
      beat_in.clean = 1'b1;
      beat_in.data  = clean_data;
    end else if (member_fire) begin
      beat_in.valid = 1'b1;
      beat_in.acc   = member_acc;
      beat_in.beat  = member_index;
      beat_in.keep  = member_counted && acc_keep[member_acc];
      beat_in.drain = member_counted && member_beat.last;
      beat_in.clean = 1'b0;
      beat_in.data  = member_beat.data;
    end
    if (beat_in.beat == LAST_OUT_BEAT) begin
      beat_in.data[BEAT_W-1:Z] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write: read in stage A, XOR and write in stage B
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_a.valid   <= 1'b0;
      stage_b.valid   <= 1'b0;
      stage_b_written <= 1'b0;
      last_write      <= 1'b0;
    end else begin
      stage_a.valid   <= beat_in.valid;
      stage_b.valid   <= stage_a.valid;
      stage_b_written <= stage_a_written;
      last_write      <= stage_b.valid && stage_b.keep;
    end
  end

  always_ff @(posedge clk) begin
    stage_a.acc   <= beat_in.acc;
    stage_a.beat  <= beat_in.beat;
    stage_a.keep  <= beat_in.keep;
    stage_a.drain <= beat_in.drain;
    stage_a.clean <= beat_in.clean;
    stage_a.data  <= beat_in.data;
    stage_b.acc   <= stage_a.acc;
    stage_b.beat  <= stage_a.beat;
    stage_b.keep  <= stage_a.keep;
    stage_b.drain <= stage_a.drain;
    stage_b.clean <= stage_a.clean;
    stage_b.data  <= stage_a.data;
    last_acc      <= stage_b.acc;
    last_beat     <= stage_b.beat;
    last_data     <= new_data;
  end

  // The first member of a beat is stored, later ones are XORed in
  assign stage_a_written = written[stage_a.acc][stage_a.beat];
  assign collision = stage_b.valid && stage_b.keep && stage_b.acc == stage_a.acc &&
      stage_b.beat == stage_a.beat;
  assign rmw_read = stage_a.valid && stage_a.keep && stage_a_written && !collision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (acc_clear[a]) begin
          written[a] <= '0;
        end
      end
      if (stage_a.valid && stage_a.keep) begin
        written[stage_a.acc][stage_a.beat] <= 1'b1;
      end
    end
  end

  // A beat written in the cycle of its read is not read from the RAM, because
  // the RAM leaves that case undefined. It is forwarded from the write.
  always_comb begin
    if (last_write && last_acc == stage_b.acc && last_beat == stage_b.beat) begin
      old_data = last_data;
    end else begin
      old_data = ram_rdata[stage_b.acc];
    end
    new_data = stage_b_written ? (old_data ^ stage_b.data) : stage_b.data;
  end

  assign drain_valid = stage_b.valid && stage_b.drain;
  assign drain_acc   = stage_b.acc;
  assign drain_clean = stage_b.clean;

  // ---------------------------------------------------------------------------
  // Accumulator RAMs, 65 beats each
  // ---------------------------------------------------------------------------
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_ram
    assign ram_re[a] = (rmw_read && int'(stage_a.acc) == a) ||
        (stream_read && int'(stream_idx) == a);
    assign ram_raddr[a] = (stream_read && int'(stream_idx) == a) ? stream_beat : stage_a.beat;
    assign ram_we[a] = stage_b.valid && stage_b.keep && int'(stage_b.acc) == a;

    // The ports are held off during reset, because the stage flags are
    // unknown until the first reset edge.
    eu_ram_1r1w #(
        .DEPTH(HOST_BEATS),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk  (clk),
        .re   (rst_n && ram_re[a]),
        .raddr(ram_raddr[a]),
        .rdata(ram_rdata[a]),
        .we   (rst_n && ram_we[a]),
        .waddr(stage_b.beat),
        .wdata(new_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Result stream: header, then the 65 rebuilt beats
  // ---------------------------------------------------------------------------
  assign stream_ready = !stream_active;
  assign stream_take  = stream_valid && stream_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_idx   <= '0;
      stream_owner <= '0;
      stream_fix   <= 1'b0;
      inflight_acc <= '0;
    end else begin
      if (stream_read) begin
        inflight_acc <= stream_idx;
      end
      if (stream_take) begin
        stream_idx   <= stream_acc;
        stream_owner <= stream_job;
        stream_fix   <= stream_flip;
      end
    end
  end

  // The RAM is free once its last beat has been read
  assign stream_done_acc = stream_idx;

  always_comb begin
    stream_data = ram_rdata[inflight_acc];
    if (inflight_last && stream_fix) begin
      stream_data[CRC_A_LSB+:CRC_W] = stream_data[CRC_A_LSB+:CRC_W] ^ eu_code_pkg::CRC_K;
      stream_data[CRC_B_LSB+:CRC_W] = stream_data[CRC_B_LSB+:CRC_W] ^ eu_code_pkg::CRC_K;
    end
  end

  eu_res_out u_res_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (stream_take),
      .hdr_job       (stream_owner),
      .hdr_ok        (1'b1),
      .hdr_iterations('0),
      .hdr_corrected ('0),
      .active        (stream_active),
      .read          (stream_read),
      .beat          (stream_beat),
      .done          (stream_done),
      .rdata_last    (inflight_last),
      .rdata         (stream_data),
      .res_valid     (res.valid),
      .res_ready     (res.ready),
      .res_hdr       (res.hdr),
      .res_job       (res.job),
      .res_ok        (stream_ok),
      .res_iterations(stream_iterations),
      .res_corrected (stream_corrected),
      .res_data      (res.data),
      .res_last      (res.last)
  );

  assign res.ok         = 1'b1;
  assign res.path       = PATH_REBUILD;
  assign res.iterations = '0;
  assign res.corrected  = '0;

endmodule
