// =============================================================================
// eu_llr_read.sv : three-plane bulk reads into soft code beats
// =============================================================================

module eu_llr_read
  import eu_pkg::*;
#(
    parameter  int BEATS_HELD = 3,
    localparam int HELD_W     = $clog2(BEATS_HELD + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Codeword to read
    input  logic                               start,
    input  logic                [  SLOT_W-1:0] start_slot,
    output logic                               reading,
    // Bulk port of the slot store
           eu_slot_rd_if.reader                bulk_rd,
    // Planes of one beat, plane 0 in the low lanes
    output logic                               code_valid,
    output logic                [3*BEAT_W-1:0] code_planes,
    // Beat handed to the decoder
    input  logic                               beat_done
);

  localparam logic [BEAT_IDX_W-1:0] LAST_IDX = BEAT_IDX_W'(LAST_BEAT);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(BEATS_HELD);

  logic   [    SLOT_W-1:0] slot;
  logic   [BEAT_IDX_W-1:0] beat;
  plane_e                  plane;
  logic                    final_read;
  logic                    fire;
  logic                    closes_beat;
  logic   [    HELD_W-1:0] held;
  plane_e                  return_plane;
  logic   [    BEAT_W-1:0] hard_q;
  logic   [    BEAT_W-1:0] high_q;

  // ---------------------------------------------------------------------------
  // Requests, beat b of planes 0, 1 and 2 in turn
  // ---------------------------------------------------------------------------
  // The last plane of a beat is read only while a place is free for the beat
  // downstream, because read data cannot be stalled. Data returns in request
  // order, so the first two planes of the next beat cannot overtake it, and
  // holding back the last plane rather than the first keeps the bulk port at
  // full rate over the longer return path.
  assign final_read    = (beat == LAST_IDX) && (plane == PLANE_SOFT_LO);
  assign closes_beat   = (plane == PLANE_SOFT_LO);
  assign bulk_rd.req   = reading && (!closes_beat || (held < HELD_MAX));
  assign bulk_rd.slot  = slot;
  assign bulk_rd.plane = plane;
  assign bulk_rd.beat  = beat;
  assign bulk_rd.last  = final_read;
  assign bulk_rd.rel   = final_read;
  assign fire          = bulk_rd.req && bulk_rd.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      slot    <= '0;
      beat    <= '0;
      plane   <= PLANE_HARD;
    end else if (start) begin
      reading <= 1'b1;
      slot    <= start_slot;
      beat    <= '0;
      plane   <= PLANE_HARD;
    end else if (fire) begin
      case (plane)
        PLANE_HARD:    plane <= PLANE_SOFT_HI;
        PLANE_SOFT_HI: plane <= PLANE_SOFT_LO;
        default: begin
          plane <= PLANE_HARD;
          beat  <= beat + 1'b1;
        end
      endcase
      if (final_read) begin
        reading <= 1'b0;
      end
    end
  end

  // Beats with every plane read and not yet handed to the decoder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (fire && closes_beat && !beat_done) begin
      held <= held + 1'b1;
    end else if (beat_done && !(fire && closes_beat)) begin
      held <= held - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, in request order
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_plane <= PLANE_HARD;
    end else if (bulk_rd.rvalid) begin
      case (return_plane)
        PLANE_HARD:    return_plane <= PLANE_SOFT_HI;
        PLANE_SOFT_HI: return_plane <= PLANE_SOFT_LO;
        default:       return_plane <= PLANE_HARD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (bulk_rd.rvalid && (return_plane == PLANE_HARD)) begin
      hard_q <= bulk_rd.rdata;
    end
    if (bulk_rd.rvalid && (return_plane == PLANE_SOFT_HI)) begin
      high_q <= bulk_rd.rdata;
    end
  end

  assign code_valid  = bulk_rd.rvalid && (return_plane == PLANE_SOFT_LO);
  assign code_planes = {bulk_rd.rdata, high_q, hard_q};

endmodule
