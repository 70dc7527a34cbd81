// =============================================================================
// eu_out_clean.sv : clean bypass claim and slot reader
// =============================================================================

module eu_out_clean
  import eu_pkg::*;
#(
    parameter int QUEUE_DEPTH = MAX_SLOTS,
    parameter int BUF_DEPTH   = 6
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Clean verdict and its context one cycle later
    input  logic                              cand_valid,
    input  logic                [  JOB_W-1:0] cand_job,
    input  logic                [ SLOT_W-1:0] cand_slot,
    input  dest_e                             cand_dest,
    input  logic                [  TAG_W-1:0] cand_tag,
    input  logic                [RETRY_W-1:0] cand_retries,
    // Gate claim
    output logic                              claim_valid,
    output logic                [  JOB_W-1:0] claim_job,
    input  logic                              claim_won,
    // Notice of the claim and release of a lost slot
    output logic                              note_valid,
    output logic                [  JOB_W-1:0] note_job,
    output logic                              note_lost,
    output logic                              rel_valid,
    output logic                [ SLOT_W-1:0] rel_slot,
    // Slot store
           eu_slot_rd_if.reader               clean_rd,
    // Clean host beats
    output logic                              beat_valid,
    input  logic                              beat_ready,
    output logic                [ BEAT_W-1:0] beat_data,
    output logic                [  TAG_W-1:0] beat_tag,
    output logic                [RETRY_W-1:0] beat_retries,
    output logic                              beat_last,
    output logic                              next_waiting
);

  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
  } read_t;

  typedef struct packed {
    logic               last;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
  } flight_t;

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
    logic               last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Verdict stage, claim on a host destination
  // ---------------------------------------------------------------------------
  logic              verdict_valid;
  logic [ JOB_W-1:0] verdict_job;
  logic [SLOT_W-1:0] verdict_slot;
  logic              host_claim;
  logic              host_won;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
    end else begin
      verdict_valid <= cand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      verdict_job  <= cand_job;
      verdict_slot <= cand_slot;
    end
  end

  assign host_claim  = verdict_valid && (cand_dest == DEST_HOST);
  assign host_won    = host_claim && claim_won;
  assign claim_valid = host_claim;
  assign claim_job   = verdict_job;
  assign note_valid  = host_claim;
  assign note_job    = verdict_job;
  assign note_lost   = !claim_won;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_slot  <= '0;
    end else begin
      rel_valid <= host_claim && !claim_won;
      rel_slot  <= verdict_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Won claims wait here while the reader is busy
  // ---------------------------------------------------------------------------
  read_t won_read;
  read_t queue_head;
  logic  queue_valid;
  logic  queue_push;
  logic  queue_pop;
  logic  queue_in_ready;

  assign won_read = '{slot: verdict_slot, tag: cand_tag, retries: cand_retries};

  eu_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push && queue_in_ready),
      .in_ready (queue_in_ready),
      .in_data  (won_read),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      // The reader needs no fill level
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Reader, one beat a cycle while the beat buffer has room
  // ---------------------------------------------------------------------------
  logic                     read_active;
  logic                     read_active_next;
  read_t                    read_cur;
  logic    [BEAT_IDX_W-1:0] read_beat;
  logic                     read_meta;
  logic                     read_req;
  logic                     read_fire;
  logic                     read_done;
  logic                     read_next;
  int                       held_next;
  flight_t                  flight_in;
  flight_t                  flight_head;
  logic    [ BUF_CNT_W-1:0] flight_count;
  logic    [ BUF_CNT_W-1:0] buf_count;
  // The credit keeps the reads in flight within the buffer depth, so the
  // context queue and the beat buffer never refuse a beat and their flags are
  // left to the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                     buf_in_ready;
  logic                     flight_in_ready;
  logic                     flight_valid;
  // verilator lint_on UNUSEDSIGNAL

  assign clean_rd.req   = read_req;
  assign clean_rd.slot  = read_cur.slot;
  assign clean_rd.plane = PLANE_HARD;
  assign clean_rd.beat  = read_beat;
  assign clean_rd.last  = read_meta;
  assign clean_rd.rel   = read_meta;

  assign read_fire  = read_req && clean_rd.gnt;
  assign read_done  = read_fire && read_meta;
  assign read_next  = !read_active || read_done;
  assign queue_pop  = read_next && queue_valid;
  assign queue_push = host_won && !(read_next && !queue_valid);

  // The request and the beat 64 flag are loaded one cycle ahead, so the slot
  // store sees them from flops. A returned beat moves from the flight count to
  // the buffer count and leaves their sum unchanged.
  assign read_active_next = read_next ? (queue_valid || host_won) : read_active;
  assign held_next = int'(flight_count) + int'(buf_count) + int'(read_fire) -
      int'(beat_valid && beat_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_req    <= 1'b0;
      read_beat   <= '0;
      read_meta   <= 1'b0;
      read_cur    <= '0;
    end else begin
      read_active <= read_active_next;
      read_req    <= read_active_next && (held_next < BUF_DEPTH);
      if (read_next) begin
        read_beat <= '0;
        read_meta <= 1'b0;
        read_cur  <= queue_valid ? queue_head : won_read;
      end else if (read_fire) begin
        read_beat <= read_beat + 1'b1;
        read_meta <= (read_beat == META_IDX - 1'b1);
      end
    end
  end

  // Beat context waits here for its data, which returns in request order
  assign flight_in = '{
          last: read_meta,
          tag: read_cur.tag,
          retries: read_cur.retries
      };

  eu_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(BUF_DEPTH)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_fire),
      .in_ready (flight_in_ready),
      .in_data  (flight_in),
      .out_valid(flight_valid),
      .out_ready(clean_rd.rvalid),
      .out_data (flight_head),
      .count    (flight_count)
  );

  // ---------------------------------------------------------------------------
  // Beat buffer, CRC fields and column 129 removed from beat 64
  // ---------------------------------------------------------------------------
  beat_t arrived;
  beat_t buf_head;

  always_comb begin
    arrived.data    = clean_rd.rdata;
    arrived.tag     = flight_head.tag;
    arrived.retries = flight_head.retries;
    arrived.last    = flight_head.last;
    if (arrived.last) begin
      arrived.data[BEAT_W-1:META_W] = '0;
    end
  end

  eu_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (clean_rd.rvalid),
      .in_ready (buf_in_ready),
      .in_data  (arrived),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (buf_head),
      .count    (buf_count)
  );

  // A further claimed completion behind the one at the buffer head. Its
  // reading starts only after the head's last beat was read.
  assign next_waiting = read_active || queue_valid || host_won;

  assign beat_data    = buf_head.data;
  assign beat_tag     = buf_head.tag;
  assign beat_retries = buf_head.retries;
  assign beat_last    = buf_head.last;

endmodule
