// =============================================================================
// eu_rec_walk.sv : flush walker of the record cache
// =============================================================================

module eu_rec_walk
  import eu_pkg::*;
#(
    parameter int SET_W = 9
) (
    input logic clk,
    input logic rst_n,

    // Flush request taken from a port
    input logic             start,
    input logic             start_port,
    input logic [JOB_W-1:0] start_id,

    // Cursor control from the pipeline
    input logic             step,
    input logic             rewind,
    input logic [SET_W-1:0] rewind_set,
    input logic             p1_walk,
    input logic             p2_walk,
    input logic             p3_walk,
    input logic             writebacks_pending,

    output logic             busy,
    output logic             walking,
    output logic             walk_valid,
    output logic [SET_W-1:0] walk_set,

    // Flush answer
    output logic             done,
    output logic             done_port,
    output logic [JOB_W-1:0] done_id
);

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_RUN   = 2'd1,
    WALK_DRAIN = 2'd2
  } walk_e;

  walk_e           state;
  logic  [SET_W:0] cursor;
  logic            last_issued;

  // ---------------------------------------------------------------------------
  // Cursor and state
  // ---------------------------------------------------------------------------
  // A set with more than one dirty way sends the cursor back to it, because
  // each walker operation writes back one way with one MSHR. The cursor only
  // moves back, so that a second rewind in flight cannot skip the first.
  assign last_issued = (state == WALK_RUN) && cursor[SET_W] && !p1_walk && !p2_walk && !p3_walk;
  assign done        = (state == WALK_DRAIN) && !writebacks_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= WALK_IDLE;
      cursor    <= '0;
      done_port <= 1'b0;
      done_id   <= '0;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (start) begin
            state     <= WALK_RUN;
            cursor    <= '0;
            done_port <= start_port;
            done_id   <= start_id;
          end
        end
        WALK_RUN: begin
          if (rewind && ({1'b0, rewind_set} < cursor)) begin
            cursor <= {1'b0, rewind_set};
          end else if (step) begin
            cursor <= cursor + 1'b1;
          end
          if (last_issued) begin
            state <= WALK_DRAIN;
          end
        end
        default: begin
          if (done) begin
            state <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign busy       = (state != WALK_IDLE);
  assign walking    = (state == WALK_RUN);
  assign walk_valid = walking && !cursor[SET_W];
  assign walk_set   = cursor[SET_W-1:0];

endmodule
