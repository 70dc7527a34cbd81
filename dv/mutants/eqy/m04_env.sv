// =============================================================================
// m04_env.sv : eu_out_dec with a well-formed result stream
// =============================================================================

module eu_out_dec_equiv
  import eu_pkg::*;
#(
    parameter int NUM_SECTIONS = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     dec_valid,
    input  logic               [        JOB_W-1:0]   dec_job,
    input  logic                                     dec_ok,
    input  path_e                                    dec_path,
    input  logic               [       ITER_W-1:0]   dec_iterations,
    input  logic               [       CORR_W-1:0]   dec_corrected,
    input  logic               [       BEAT_W-1:0]   dec_data,
    input  logic                                     dec_last,
    input  logic                                     note_room,
    input  logic               [        TAG_W-1:0]   ctx_tag,
    input  logic               [      RETRY_W-1:0]   ctx_retries,
    input  dest_e                                    ctx_dest,
    input  logic                                     claim_won,
    input  logic                                     host_free_valid,
    input  logic               [$clog2(NUM_SECTIONS)-1:0] host_free_section,
    input  logic                                     member_free_valid,
    input  logic               [$clog2(NUM_SECTIONS)-1:0] member_free_section,
    output logic                                     seen_ready,
    output logic               [                1:0] seen_note_reserved,
    output logic                                     seen_ctx_rd_valid,
    output logic               [        JOB_W-1:0]   seen_ctx_rd_job,
    output logic                                     seen_claim_valid,
    output logic               [        JOB_W-1:0]   seen_claim_job,
    output logic                                     seen_note_valid,
    output logic               [        JOB_W-1:0]   seen_note_job,
    output note_result_e                             seen_note_result,
    output logic               [       ITER_W-1:0]   seen_note_iterations,
    output logic                                     seen_hdr_held,
    output logic                                     seen_release_valid,
    output logic                                     seen_release_member,
    output logic               [        JOB_W-1:0]   seen_release_job,
    output logic               [$clog2(NUM_SECTIONS)-1:0] seen_release_section,
    output logic               [        TAG_W-1:0]   seen_release_tag,
    output eu_status_t                               seen_release_status,
    output logic                                     seen_buf_we,
    output logic [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] seen_buf_waddr,
    output logic               [       BEAT_W-1:0]   seen_buf_wdata,
    output logic                                     seen_miscorrection,
    output logic                                     seen_dec_fail,
    output logic               [                2:0] seen_sections_free
);

  logic                                       expect_data;
  logic                                       dec_hdr;
  logic                                       beat_last;
  logic [                1:0]                 note_reserved;
  logic                                       ctx_rd_valid;
  logic [        JOB_W-1:0]                   ctx_rd_job;
  logic                                       claim_valid;
  logic [        JOB_W-1:0]                   claim_job;
  logic                                       note_valid;
  logic [        JOB_W-1:0]                   note_job;
  note_result_e                               note_result;
  logic [       ITER_W-1:0]                   note_iterations;
  logic                                       hdr_held;
  logic                                       release_valid;
  logic                                       release_member;
  logic [        JOB_W-1:0]                   release_job;
  logic [$clog2(NUM_SECTIONS)-1:0]            release_section;
  logic [        TAG_W-1:0]                   release_tag;
  eu_status_t                                 release_status;
  logic                                       buf_we;
  logic [$clog2(NUM_SECTIONS*HOST_BEATS)-1:0] buf_waddr;
  logic [       BEAT_W-1:0]                   buf_wdata;
  logic                                       miscorrection;
  logic                                       dec_fail;
  logic [                2:0]                 sections_free;

  eu_dec_res_if dec ();

  // ---------------------------------------------------------------------------
  // Result stream as a decoder sends it
  // ---------------------------------------------------------------------------
  // A header opens every result and a failure header is its own last beat,
  // the data beats of a good result following up to the one marked last.
  assign dec_hdr   = !expect_data;
  assign beat_last = dec_hdr ? !dec_ok : dec_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_data <= 1'b0;
    end else if (dec_valid && dec.ready) begin
      expect_data <= !beat_last;
    end
  end

  assign dec.valid      = dec_valid;
  assign dec.hdr        = dec_hdr;
  assign dec.job        = dec_job;
  assign dec.ok         = dec_ok;
  assign dec.path       = dec_path;
  assign dec.iterations = dec_iterations;
  assign dec.corrected  = dec_corrected;
  assign dec.data       = dec_data;
  assign dec.last       = beat_last;

  eu_out_dec #(
      .NUM_SECTIONS(NUM_SECTIONS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec                (dec),
      .note_room          (note_room),
      .note_reserved      (note_reserved),
      .ctx_rd_valid       (ctx_rd_valid),
      .ctx_rd_job         (ctx_rd_job),
      .ctx_tag            (ctx_tag),
      .ctx_retries        (ctx_retries),
      .ctx_dest           (ctx_dest),
      .claim_valid        (claim_valid),
      .claim_job          (claim_job),
      .claim_won          (claim_won),
      .note_valid         (note_valid),
      .note_job           (note_job),
      .note_result        (note_result),
      .note_iterations    (note_iterations),
      .hdr_held           (hdr_held),
      .release_valid      (release_valid),
      .release_member     (release_member),
      .release_job        (release_job),
      .release_section    (release_section),
      .release_tag        (release_tag),
      .release_status     (release_status),
      .host_free_valid    (host_free_valid),
      .host_free_section  (host_free_section),
      .member_free_valid  (member_free_valid),
      .member_free_section(member_free_section),
      .buf_we             (buf_we),
      .buf_waddr          (buf_waddr),
      .buf_wdata          (buf_wdata),
      .miscorrection      (miscorrection),
      .dec_fail           (dec_fail),
      .sections_free      (sections_free)
  );

  // ---------------------------------------------------------------------------
  // Outputs as eu_out reads them, each field only while its valid is high
  // ---------------------------------------------------------------------------
  always_comb begin
    seen_ready           = dec.ready;
    seen_note_reserved   = note_reserved;
    seen_ctx_rd_valid    = ctx_rd_valid;
    seen_ctx_rd_job      = ctx_rd_valid ? ctx_rd_job : '0;
    seen_claim_valid     = claim_valid;
    seen_claim_job       = claim_valid ? claim_job : '0;
    seen_note_valid      = note_valid;
    seen_note_job        = note_valid ? note_job : '0;
    seen_note_result     = note_valid ? note_result : note_result_e'(0);
    seen_note_iterations = note_valid ? note_iterations : '0;
    seen_hdr_held        = hdr_held;
    seen_release_valid   = release_valid;
    seen_release_member  = release_valid && release_member;
    seen_release_job     = release_valid ? release_job : '0;
    seen_release_section = release_valid ? release_section : '0;
    seen_release_tag     = release_valid ? release_tag : '0;
    seen_release_status  = release_valid ? release_status : '0;
    seen_buf_we          = buf_we;
    seen_buf_waddr       = buf_we ? buf_waddr : '0;
    seen_buf_wdata       = buf_we ? buf_wdata : '0;
    seen_miscorrection   = miscorrection;
    seen_dec_fail        = dec_fail;
    seen_sections_free   = sections_free;
  end

endmodule
