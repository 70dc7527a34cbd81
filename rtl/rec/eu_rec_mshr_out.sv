// =============================================================================
// eu_rec_mshr_out.sv : AXI4 bursts in flight, one a ID
// =============================================================================

module eu_rec_mshr_out
  import eu_pkg::*;
#(
    parameter int MSHRS = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                req_done,
    input  logic [AXI_ID_W-1:0] req_id,
    input  logic                resp,
    input  logic [AXI_ID_W-1:0] resp_id,
    output logic [   MSHRS-1:0] in_flight
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (req_done && int'(req_id) == i) begin
          in_flight[i] <= 1'b1;
        end else if (resp && int'(resp_id) == i) begin
          in_flight[i] <= 1'b0;
        end
      end
    end
  end

endmodule
