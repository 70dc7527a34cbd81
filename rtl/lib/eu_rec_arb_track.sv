// =============================================================================
// eu_rec_arb_track.sv : answers owed and waits of two record clients
// =============================================================================

module eu_rec_arb_track
  import eu_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic    [1:0]      req_valid,
    input  logic    [1:0]      req_fire,
    input  rec_op_e [1:0]      req_op,
    input  logic    [1:0]      rsp_valid,
    input  rec_op_e [1:0]      rsp_op,
    output logic    [1:0]      rsp_owed,
    output logic    [1:0][1:0] waits
);

  localparam int OWED_W = JOB_W + 2;

  // Operations that eu_rec answers: reads and flushes
  function automatic logic answered(rec_op_e op);
    return (op == REC_LOOKUP) || (op == REC_FW_READ) || (op == REC_FLUSH);
  endfunction

  function automatic int kind(rec_op_e op);
    return (op == REC_FLUSH) ? 1 : 0;
  endfunction

  logic [1:0][1:0][OWED_W-1:0] owed;

  // A response is owed when its client has an answered operation of its kind
  // outstanding, reads and flushes counted apart
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      rsp_owed[c] = answered(rsp_op[c]) && (owed[c][kind(rsp_op[c])] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 2; k++) begin
          owed[c][k] <=
              owed[c][k] + OWED_W'(req_fire[c] && answered(req_op[c]) && (kind(req_op[c]) == k)) -
              OWED_W'(rsp_valid[c] && (kind(rsp_op[c]) == k));
        end
      end
    end
  end

  // Requests of the other client taken while one waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waits <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (!req_valid[c] || req_fire[c]) begin
          waits[c] <= '0;
        end else if (req_fire[1-c] && (waits[c] != 2'd3)) begin
          waits[c] <= waits[c] + 1'b1;
        end
      end
    end
  end

endmodule
