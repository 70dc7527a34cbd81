// =============================================================================
// eu_out_member.sv : released member sections to eu_xor
// =============================================================================

module eu_out_member
  import eu_pkg::*;
#(
    parameter int NUM_SECTIONS = 4,
    parameter int BUF_DEPTH    = 4
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    // Released member sections
    input  logic                                                       section_valid,
    input  logic                 [           $clog2(NUM_SECTIONS)-1:0] section_id,
    input  logic                 [                          JOB_W-1:0] section_job,
    input  logic                 [                          TAG_W-1:0] section_tag,
    // Host reader request
    input  logic                                                       host_req,
    input  logic                 [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] host_raddr,
    output logic                                                       host_gnt,
    // Result buffer read port
    output logic                                                       buf_re,
    output logic                 [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] buf_raddr,
    input  logic                 [                         BEAT_W-1:0] buf_rdata,
    // Section free after its last beat is taken
    output logic                                                       free_valid,
    output logic                 [           $clog2(NUM_SECTIONS)-1:0] free_section,
           eu_member_beat_if.src                                       member
);

  localparam int SEC_W = $clog2(NUM_SECTIONS);
  localparam int ADDR_W = $clog2(NUM_SECTIONS * HOST_BEATS);
  localparam logic [ADDR_W-1:0] SECTION_BEATS = ADDR_W'(HOST_BEATS);
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);

  typedef struct packed {
    logic [SEC_W-1:0] section;
    logic [JOB_W-1:0] job;
    logic [JOB_W-1:0] parent;
    logic [ACC_W-1:0] acc;
  } section_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    section_t          owner;
    logic              last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Release queue
  // ---------------------------------------------------------------------------
  // The zero field of the tag is not read
  // verilator lint_off UNUSEDSIGNAL
  eu_member_tag_t member_tag;
  // verilator lint_on UNUSEDSIGNAL
  section_t       section_in;
  section_t       section_head;
  logic           section_head_valid;
  logic           section_pop;
  logic           section_in_ready;

  assign member_tag = eu_member_tag_t'(section_tag);
  assign section_in = '{
          section: section_id,
          job: section_job,
          parent: member_tag.parent,
          acc: member_tag.acc
      };

  eu_fifo #(
      .WIDTH($bits(section_t)),
      .DEPTH(NUM_SECTIONS)
  ) u_section_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (section_valid && section_in_ready),
      .in_ready (section_in_ready),
      .in_data  (section_in),
      .out_valid(section_head_valid),
      .out_ready(section_pop),
      .out_data (section_head),
      // The reader needs no fill level
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  logic                      read_active;
  section_t                  read_cur;
  logic     [BEAT_IDX_W-1:0] read_beat;
  logic                      read_req;
  logic                      read_gnt;
  logic     [    ADDR_W-1:0] read_addr;
  logic                      issued_valid;
  logic                      issued_last;
  section_t                  issued_owner;
  logic     [ BUF_CNT_W-1:0] buf_count;

  // The credit alone keeps room for every issued beat, which keeps
  // member.ready out of the read request.
  assign read_req    = read_active && ((int'(issued_valid) + int'(buf_count)) < BUF_DEPTH);
  assign read_addr   = ADDR_W'(read_cur.section) * SECTION_BEATS + ADDR_W'(read_beat);
  assign section_pop = !read_active && section_head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_beat   <= '0;
      read_cur    <= '0;
    end else if (section_pop) begin
      read_active <= 1'b1;
      read_beat   <= '0;
      read_cur    <= section_head;
    end else if (read_gnt) begin
      read_beat <= read_beat + 1'b1;
      if (read_beat == META_IDX) begin
        read_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_valid <= 1'b0;
      issued_last  <= 1'b0;
      issued_owner <= '0;
    end else begin
      issued_valid <= read_gnt;
      issued_last  <= (read_beat == META_IDX);
      issued_owner <= read_cur;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port share
  // ---------------------------------------------------------------------------
  // The two readers alternate while both request, so a member section delays
  // a host section by at most its own 65 reads.
  logic member_turn;

  assign host_gnt  = host_req && !(read_req && member_turn);
  assign read_gnt  = read_req && !(host_req && !member_turn);
  assign buf_re    = host_gnt || read_gnt;
  assign buf_raddr = read_gnt ? read_addr : host_raddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_turn <= 1'b0;
    end else if (host_req && read_req) begin
      member_turn <= !member_turn;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer, column 129 removed from beat 64
  // ---------------------------------------------------------------------------
  // The buffer head is a register, so every member output leaves a flop
  beat_t arrived;
  beat_t buf_head;
  // The credit keeps the buffer from filling, so in_ready is left to the
  // checker.
  // verilator lint_off UNUSEDSIGNAL
  logic  buf_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    arrived.data  = buf_rdata;
    arrived.owner = issued_owner;
    arrived.last  = issued_last;
    if (issued_last) begin
      arrived.data[BEAT_W-1:Z] = '0;
    end
  end

  eu_fifo_head #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issued_valid),
      .in_ready  (buf_in_ready),
      .in_data   (arrived),
      .out_valid (member.valid),
      .out_ready (member.ready),
      .out_data  (buf_head),
      .count     (buf_count),
      // verilator lint_off PINCONNECTEMPTY
      .next_valid(),
      .next_data ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign member.job    = buf_head.owner.job;
  assign member.parent = buf_head.owner.parent;
  assign member.acc    = buf_head.owner.acc;
  assign member.data   = buf_head.data;
  assign member.last   = buf_head.last;

  assign free_valid    = member.valid && member.ready && member.last;
  assign free_section  = buf_head.owner.section;

endmodule
