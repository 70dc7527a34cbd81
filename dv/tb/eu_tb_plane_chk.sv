// =============================================================================
// eu_tb_plane_chk.sv : sensing planes follow their hard plane
// =============================================================================

module eu_tb_plane_chk
  import eu_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             desc_valid,
    input logic             desc_ready,
    input logic [JOB_W-1:0] desc_job,
    input logic             desc_sensings,
    input logic             rd_tvalid,
    input logic             rd_tready,
    input logic [JOB_W-1:0] rd_tuser_job,
    input logic [      1:0] rd_tuser_plane,
    input logic             rd_tlast
);

  // ---------------------------------------------------------------------------
  // Reads with sensings in flight and the plane owed next
  // ---------------------------------------------------------------------------
  logic [MAX_JOBS-1:0] soft_open;
  logic                in_plane;
  logic [   JOB_W-1:0] plane_job;
  logic [         1:0] plane_index;
  logic                owed;
  logic [   JOB_W-1:0] owed_job;
  logic [         1:0] owed_plane;
  logic                beat;
  logic                plane_start;

  assign beat        = rd_tvalid && rd_tready;
  assign plane_start = beat && !in_plane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_open   <= '0;
      in_plane    <= 1'b0;
      plane_job   <= '0;
      plane_index <= '0;
      owed        <= 1'b0;
      owed_job    <= '0;
      owed_plane  <= '0;
    end else begin
      if (beat) begin
        in_plane    <= !rd_tlast;
        plane_job   <= rd_tuser_job;
        plane_index <= rd_tuser_plane;
      end

      if (beat && rd_tlast && soft_open[rd_tuser_job]) begin
        if (rd_tuser_plane == PLANE_HARD && !owed) begin
          owed       <= 1'b1;
          owed_job   <= rd_tuser_job;
          owed_plane <= PLANE_SOFT_HI;
        end else if (owed && rd_tuser_job == owed_job && rd_tuser_plane == PLANE_SOFT_HI) begin
          owed_plane <= PLANE_SOFT_LO;
        end else if (owed && rd_tuser_job == owed_job && rd_tuser_plane == PLANE_SOFT_LO) begin
          owed                    <= 1'b0;
          soft_open[rd_tuser_job] <= 1'b0;
        end
      end

      // Set after the clear so that a job number reused at once stays open
      if (desc_valid && desc_ready && desc_sensings) soft_open[desc_job] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  plane_1_after_plane_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      plane_start && owed && owed_plane == PLANE_SOFT_HI |->
      rd_tuser_job == owed_job && rd_tuser_plane == PLANE_SOFT_HI)
  else $error("plane %0d of job %0d started where plane 1 of job %0d was owed", rd_tuser_plane,
              rd_tuser_job, owed_job);

  plane_2_after_plane_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      plane_start && owed && owed_plane == PLANE_SOFT_LO |->
      rd_tuser_job == owed_job && rd_tuser_plane == PLANE_SOFT_LO)
  else $error("plane %0d of job %0d started where plane 2 of job %0d was owed", rd_tuser_plane,
              rd_tuser_job, owed_job);

  plane_fields_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && in_plane |-> rd_tuser_job == plane_job && rd_tuser_plane == plane_index)
  else $error("job or plane changed inside a plane of job %0d", plane_job);

  hard_plane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(plane_start && soft_open[rd_tuser_job] && !owed && rd_tuser_plane != PLANE_HARD))
  else $error("sensing plane %0d of job %0d ahead of its hard plane", rd_tuser_plane,
              rd_tuser_job);

endmodule
