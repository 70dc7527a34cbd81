// =============================================================================
// eu_out_fill.sv : decoded sections and status beats for the host
// =============================================================================

module eu_out_fill
  import eu_pkg::*;
#(
    parameter int NUM_SECTIONS = 4,
    parameter int STATUS_DEPTH = 4,
    parameter int BUF_DEPTH    = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Released sections
    input  logic                                             section_valid,
    input  logic       [           $clog2(NUM_SECTIONS)-1:0] section_id,
    input  logic       [                          TAG_W-1:0] section_tag,
    input  eu_status_t                                       section_status,
    // Status-only completions
    input  logic                                             status_valid,
    input  logic       [                          TAG_W-1:0] status_tag,
    input  eu_status_t                                       status_status,
    output logic       [         $clog2(STATUS_DEPTH+1)-1:0] status_count_next,
    // Result buffer read port, shared with the member reader
    output logic                                             buf_req,
    input  logic                                             buf_gnt,
    output logic       [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] buf_raddr,
    input  logic       [                         BEAT_W-1:0] buf_rdata,
    // Section free after its last read
    output logic                                             free_valid,
    output logic       [           $clog2(NUM_SECTIONS)-1:0] free_section,
    // Host beats
    output logic                                             beat_valid,
    input  logic                                             beat_ready,
    output logic       [                         BEAT_W-1:0] beat_data,
    output logic       [                          TAG_W-1:0] beat_tag,
    output eu_status_t                                       beat_status,
    output logic                                             beat_last
);

  localparam int SEC_W = $clog2(NUM_SECTIONS);
  localparam int ADDR_W = $clog2(NUM_SECTIONS * HOST_BEATS);
  localparam logic [ADDR_W-1:0] SECTION_BEATS = ADDR_W'(HOST_BEATS);
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int STATUS_CNT_W = $clog2(STATUS_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] META_IDX = BEAT_IDX_W'(META_BEAT);

  typedef struct packed {
    logic [SEC_W-1:0] section;
    logic [TAG_W-1:0] tag;
    eu_status_t       status;
  } section_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    eu_status_t       status;
  } status_t;

  typedef struct packed {
    logic             valid;
    logic             status_only;
    logic             last;
    logic [TAG_W-1:0] tag;
    eu_status_t       status;
  } issue_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [TAG_W-1:0]  tag;
    eu_status_t        status;
    logic              last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Completion queues
  // ---------------------------------------------------------------------------
  section_t section_in;
  section_t section_head;
  logic     section_head_valid;
  logic     section_pop;

  logic     section_in_ready;
  status_t  status_in;
  status_t  status_head;
  logic     status_head_valid;
  logic     status_pop;
  logic     status_in_ready;
  logic     [STATUS_CNT_W-1:0] status_count;

  assign section_in = '{section: section_id, tag: section_tag, status: section_status};
  assign status_in  = '{tag: status_tag, status: status_status};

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
      // verilator lint_off PINCONNECTEMPTY
      // The issue logic needs no fill level
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  eu_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_DEPTH)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_valid && status_in_ready),
      .in_ready (status_in_ready),
      .in_data  (status_in),
      .out_valid(status_head_valid),
      .out_ready(status_pop),
      .out_data (status_head),
      .count    (status_count)
  );

  // ---------------------------------------------------------------------------
  // Issue, alternating between the queues
  // ---------------------------------------------------------------------------
  logic                      read_active;
  section_t                  read_cur;
  logic     [BEAT_IDX_W-1:0] read_beat;
  logic                      prefer_status;
  logic                      credit;
  logic                      read_issue;
  logic                      status_issue;
  logic                      section_load;
  logic     [ BUF_CNT_W-1:0] buf_count;
  logic                      buf_in_ready;
  issue_t                    issued;

  assign credit = ((int'(issued.valid) + int'(buf_count)) < BUF_DEPTH) && buf_in_ready;
  assign buf_req = read_active && credit;
  assign read_issue = buf_req && buf_gnt;
  assign section_load = !read_active && section_head_valid && !(prefer_status && status_head_valid);
  assign status_issue = !read_active && status_head_valid && credit &&
      !(section_head_valid && !prefer_status);
  assign section_pop = section_load;
  assign status_pop = status_issue;
  assign status_count_next = status_count + STATUS_CNT_W'(status_valid && status_in_ready) -
      STATUS_CNT_W'(status_pop);

  assign buf_raddr = ADDR_W'(read_cur.section) * SECTION_BEATS + ADDR_W'(read_beat);
  assign free_valid = read_issue && (read_beat == META_IDX);
  assign free_section = read_cur.section;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active   <= 1'b0;
      read_beat     <= '0;
      read_cur      <= '0;
      prefer_status <= 1'b0;
    end else begin
      if (section_load) begin
        read_active   <= 1'b1;
        read_beat     <= '0;
        read_cur      <= section_head;
        prefer_status <= 1'b1;
      end else if (read_issue) begin
        read_beat <= read_beat + 1'b1;
        if (read_beat == META_IDX) begin
          read_active <= 1'b0;
        end
      end
      if (status_issue) begin
        prefer_status <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued.valid       <= read_issue || status_issue;
      issued.status_only <= status_issue;
      issued.last        <= status_issue || (read_beat == META_IDX);
      issued.tag         <= status_issue ? status_head.tag : read_cur.tag;
      issued.status      <= status_issue ? status_head.status : read_cur.status;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer, CRC fields removed from beat 64, status on the last beat only
  // ---------------------------------------------------------------------------
  beat_t arrived;
  beat_t buf_head;

  always_comb begin
    arrived.data   = issued.status_only ? '0 : buf_rdata;
    arrived.tag    = issued.tag;
    arrived.status = issued.last ? issued.status : '0;
    arrived.last   = issued.last;
    if (issued.last) begin
      arrived.data[BEAT_W-1:META_W] = '0;
    end
  end

  eu_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issued.valid),
      .in_ready (buf_in_ready),
      .in_data  (arrived),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (buf_head),
      .count    (buf_count)
  );

  assign beat_data   = buf_head.data;
  assign beat_tag    = buf_head.tag;
  assign beat_status = buf_head.status;
  assign beat_last   = buf_head.last;

endmodule
