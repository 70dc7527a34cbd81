// =============================================================================
// eu_out_dec.sv : decoder results into the guarded result buffer
// =============================================================================

module eu_out_dec
  import eu_pkg::*;
#(
    parameter int NUM_SECTIONS = 4
) (
    input logic clk,
    input logic rst_n,
    eu_dec_res_if.dst dec,
    // Room in the notice queue for one more result
    input logic note_room,
    output logic [1:0] note_reserved,
    output logic [1:0] reserved_next,
    // Context of the result's job, one cycle after the read
    output logic ctx_rd_valid,
    output logic [JOB_W-1:0] ctx_rd_job,
    input logic [TAG_W-1:0] ctx_tag,
    input logic [RETRY_W-1:0] ctx_retries,
    input dest_e ctx_dest,
    // Gate claim
    output logic claim_valid,
    output logic [JOB_W-1:0] claim_job,
    input logic claim_won,
    // Decode notice
    output logic note_valid,
    output logic [JOB_W-1:0] note_job,
    output note_result_e note_result,
    output logic [ITER_W-1:0] note_iterations,
    // Header waiting for notice room or a section
    output logic hdr_held,
    // Released section for the host or for eu_xor
    output logic release_valid,
    output logic release_member,
    output logic [JOB_W-1:0] release_job,
    output logic [$clog2(NUM_SECTIONS)-1:0] release_section,
    output logic [TAG_W-1:0] release_tag,
    output eu_status_t release_status,
    // Sections freed by the host and member readers
    input logic host_free_valid,
    input logic [$clog2(NUM_SECTIONS)-1:0] host_free_section,
    input logic member_free_valid,
    input logic [$clog2(NUM_SECTIONS)-1:0] member_free_section,
    // Result buffer write port
    output logic buf_we,
    output logic [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] buf_waddr,
    output logic [BEAT_W-1:0] buf_wdata,
    // Events and free sections
    output logic miscorrection,
    output logic rebuild_guard,
    output logic dec_fail,
    output logic [2:0] sections_free
);

  localparam int SEC_W = $clog2(NUM_SECTIONS);
  localparam int ADDR_W = $clog2(NUM_SECTIONS * HOST_BEATS);
  localparam logic [ADDR_W-1:0] SECTION_BEATS = ADDR_W'(HOST_BEATS);

  typedef struct packed {
    logic               check;
    logic [SEC_W-1:0]   section;
    logic [JOB_W-1:0]   job;
    path_e              path;
    logic [ITER_W-1:0]  iterations;
    logic [CORR_W-1:0]  corrected;
    logic [TAG_W-1:0]   tag;
    logic [RETRY_W-1:0] retries;
    logic               member;
  } finish_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic              ok;
    path_e             path;
    logic [ITER_W-1:0] iterations;
    logic [CORR_W-1:0] corrected;
  } header_t;

  // ---------------------------------------------------------------------------
  // Section allocation
  // ---------------------------------------------------------------------------
  logic [NUM_SECTIONS-1:0] free_mask;
  logic [NUM_SECTIONS-1:0] alloc_mask;
  logic [       SEC_W-1:0] alloc_section;
  logic [NUM_SECTIONS-1:0] release_mask;
  logic [NUM_SECTIONS-1:0] return_mask;

  always_comb begin
    alloc_mask    = '0;
    alloc_section = '0;
    for (int sec = NUM_SECTIONS - 1; sec >= 0; sec--) begin
      if (free_mask[sec]) begin
        alloc_mask      = '0;
        alloc_mask[sec] = 1'b1;
        alloc_section   = SEC_W'(unsigned'(sec));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header register
  // ---------------------------------------------------------------------------
  // A header is taken into a register before the notice room and the free
  // sections are looked at, so that dec.ready depends on no input. The first
  // data beat of a good result therefore waits one cycle.
  header_t hdr;
  logic    hdr_fire;
  logic    resolve;

  assign resolve = hdr_held && note_room && (!hdr.ok || (free_mask != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_held <= 1'b0;
    end else if (hdr_fire) begin
      hdr_held <= 1'b1;
    end else if (resolve) begin
      hdr_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      hdr <= '{
          job: dec.job,
          ok: dec.ok,
          path: dec.path,
          iterations: dec.iterations,
          corrected: dec.corrected
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Data beats
  // ---------------------------------------------------------------------------
  logic                     in_data;
  logic    [BEAT_IDX_W-1:0] wr_beat;
  logic                     data_fire;
  logic                     alloc;
  finish_t                  cur;
  logic                     cur_fresh;
  finish_t                  cur_done;

  assign dec.ready    = in_data || !hdr_held || (resolve && !hdr.ok);
  assign hdr_fire     = dec.valid && dec.ready && dec.hdr;
  assign data_fire    = dec.valid && dec.ready && !dec.hdr;
  assign alloc        = resolve && hdr.ok;

  assign ctx_rd_valid = alloc;
  assign ctx_rd_job   = hdr.job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_data   <= 1'b0;
      wr_beat   <= '0;
      cur_fresh <= 1'b0;
      cur       <= '0;
    end else begin
      cur_fresh <= alloc;
      if (alloc) begin
        in_data        <= 1'b1;
        wr_beat        <= '0;
        cur.check      <= 1'b1;
        cur.section    <= alloc_section;
        cur.job        <= hdr.job;
        cur.path       <= hdr.path;
        cur.iterations <= hdr.iterations;
        cur.corrected  <= hdr.corrected;
      end else if (data_fire) begin
        wr_beat <= wr_beat + 1'b1;
        if (dec.last) begin
          in_data <= 1'b0;
        end
      end
      if (cur_fresh) begin
        cur.tag     <= ctx_tag;
        cur.retries <= ctx_retries;
        cur.member  <= (ctx_dest == DEST_MEMBER);
      end
    end
  end

  always_comb begin
    cur_done = cur;
    if (cur_fresh) begin
      cur_done.tag     = ctx_tag;
      cur_done.retries = ctx_retries;
      cur_done.member  = (ctx_dest == DEST_MEMBER);
    end
  end

  assign buf_we    = data_fire;
  assign buf_waddr = ADDR_W'(cur.section) * SECTION_BEATS + ADDR_W'(wr_beat);
  assign buf_wdata = dec.data;

  // ---------------------------------------------------------------------------
  // CRC guard
  // ---------------------------------------------------------------------------
  logic check_valid;
  logic check_pass;

  eu_out_crc u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (data_fire),
      .last       (dec.last),
      .beat       (wr_beat),
      .data       (dec.data),
      .check_valid(check_valid),
      .check_pass (check_pass)
  );

  // ---------------------------------------------------------------------------
  // Outcome two cycles after the last beat or a failure header leaves
  // ---------------------------------------------------------------------------
  logic    [1:0] finish_valid;
  finish_t [1:0] finish;
  finish_t       header_fail;
  logic          guard_pass;
  logic          settle;

  always_comb begin
    header_fail            = '0;
    header_fail.job        = hdr.job;
    header_fail.path       = hdr.path;
    header_fail.iterations = hdr.iterations;
    header_fail.corrected  = hdr.corrected;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_valid <= '0;
      finish       <= '0;
    end else begin
      finish_valid[0] <= (resolve && !hdr.ok) || (data_fire && dec.last);
      finish[0]       <= (resolve && !hdr.ok) ? header_fail : cur_done;
      finish_valid[1] <= finish_valid[0];
      finish[1]       <= finish[0];
    end
  end

  assign settle          = finish_valid[1];
  assign guard_pass      = finish[1].check && check_valid && check_pass;

  assign claim_valid     = settle && guard_pass;
  assign claim_job       = finish[1].job;

  assign note_valid      = settle;
  assign note_job        = finish[1].job;
  assign note_iterations = finish[1].iterations;

  always_comb begin
    if (!finish[1].check) begin
      note_result = NOTE_DEC_FAIL;
    end else if (!guard_pass) begin
      note_result = NOTE_GUARD_FAIL;
    end else if (claim_won) begin
      note_result = NOTE_DONE;
    end else begin
      note_result = NOTE_LOST;
    end
  end

  assign release_valid   = claim_valid && claim_won;
  assign release_member  = finish[1].member;
  assign release_job     = finish[1].job;
  assign release_section = finish[1].section;
  assign release_tag     = finish[1].tag;

  always_comb begin
    release_status            = '0;
    release_status.outcome    = OUTCOME_CORRECTED;
    release_status.path       = finish[1].path;
    release_status.retries    = finish[1].retries;
    release_status.iterations = finish[1].iterations;
    release_status.corrected  = finish[1].corrected;
  end

  // A rebuilt codeword that fails the guard has its own event, because no
  // decoder reported success for it
  assign miscorrection = settle && finish[1].check && !guard_pass && (finish[1].path != PATH_REBUILD);
  assign rebuild_guard = settle && finish[1].check && !guard_pass && (finish[1].path == PATH_REBUILD);
  assign dec_fail = settle && !finish[1].check;

  // ---------------------------------------------------------------------------
  // Free sections and notice reservations
  // ---------------------------------------------------------------------------
  always_comb begin
    release_mask = '0;
    return_mask  = '0;
    if (settle && finish[1].check && !(guard_pass && claim_won)) begin
      release_mask[finish[1].section] = 1'b1;
    end
    if (host_free_valid) begin
      return_mask[host_free_section] = 1'b1;
    end
    if (member_free_valid) begin
      return_mask[member_free_section] = 1'b1;
    end
  end

  logic [2:0] free_count;

  assign reserved_next = note_reserved + 2'(resolve) - 2'(settle);

  always_comb begin
    free_count = '0;
    for (int sec = 0; sec < NUM_SECTIONS; sec++) begin
      free_count = free_count + 3'(free_mask[sec]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask     <= '1;
      note_reserved <= '0;
      sections_free <= 3'(NUM_SECTIONS);
    end else begin
      free_mask     <= (free_mask & ~(alloc ? alloc_mask : '0)) | release_mask | return_mask;
      note_reserved <= reserved_next;
      sections_free <= free_count;
    end
  end

endmodule
