// =============================================================================
// tb_bf_timing.sv : decode cycles and read returns of one eu_bf
// =============================================================================

module tb_bf_timing
  import eu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              job_valid,
    input logic              job_ready,
    input logic [ JOB_W-1:0] job_id,
    input logic [SLOT_W-1:0] job_slot,
    input logic              rd_req,
    input logic              rd_gnt,
    input logic [SLOT_W-1:0] rd_slot,
    input logic              rd_rvalid,
    input logic [BEAT_W-1:0] rd_rdata,
    input logic              res_valid,
    input logic              res_ready,
    input logic              res_hdr,
    input logic [ JOB_W-1:0] res_job,
    input logic              res_last
);
  // Cycles of a decode
  localparam longint AFTER_LOAD     = 17;
  localparam longint AFTER_PREVIOUS = 12;
  localparam longint LIMIT_WAIT     = BF_LAG - 1;
  localparam longint AFTER_RESULT   = 1;

  int                  index;
  longint              cycle;
  int                  slot_job     [MAX_SLOTS];
  int                  slot_beats   [MAX_SLOTS];
  logic   [SLOT_W-1:0] open_reads   [$];
  longint              due          [int];
  longint              previous_due;
  longint              last_taken;
  bit                  header_open;

  // The result of a decode is due AFTER_LOAD cycles after the last beat of its
  // codeword is returned, or AFTER_PREVIOUS cycles after the result of the
  // decode before it was due, whichever is later, plus one cycle a step. A
  // decode that ends at its limit waits LIMIT_WAIT more cycles for the flips of
  // its last steps to reach the syndrome.
  function automatic void loaded(int job);
    longint start = cycle + AFTER_LOAD;
    longint run;
    if (previous_due + AFTER_PREVIOUS > start) start = previous_due + AFTER_PREVIOUS;
    if (!tb_bf_timing_pkg::steps.exists(job)) begin
      tb_bf_timing_pkg::check(1'b0, cycle, $sformatf(
                              "instance %0d loaded job %0d with no model decode", index, job));
      return;
    end
    tb_bf_timing_pkg::loaded_at[job]  = cycle;
    tb_bf_timing_pkg::started_by[job] = start;
    run = tb_bf_timing_pkg::steps[job];
    if (tb_bf_timing_pkg::at_limit[job]) run += LIMIT_WAIT;
    due[job] = start + run;
    previous_due = due[job];
  endfunction

  // A header waits for the last beat of the result before it to be taken
  function automatic void header(int job);
    longint expected;
    bit     held;
    string  note;
    if (!due.exists(job)) begin
      tb_bf_timing_pkg::check(1'b0, cycle, $sformatf(
                              "instance %0d header of job %0d before its codeword was loaded",
                              index, job));
      return;
    end
    expected = due[job];
    held     = last_taken + AFTER_RESULT > expected;
    if (held) expected = last_taken + AFTER_RESULT;
    note = "";
    if (tb_bf_timing_pkg::at_limit[job]) note = ", at the limit";
    if (held) note = {note, ", behind the previous result"};
    tb_bf_timing_pkg::check(cycle == expected, cycle, $sformatf(
                            "instance %0d job %0d header at cycle %0d, expected %0d (%0d steps%s)",
                            index, job, cycle, expected, tb_bf_timing_pkg::steps[job], note));
    tb_bf_timing_pkg::checked++;
    if (held) tb_bf_timing_pkg::behind[index]++;
    else tb_bf_timing_pkg::on_time[index]++;
    due.delete(job);
  endfunction

  initial begin
    index = tb_bf_timing_pkg::add_instance();
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        open_reads.delete();
        due.delete();
        previous_due = -AFTER_PREVIOUS;
        last_taken   = -AFTER_RESULT;
        header_open  = 1'b0;
        continue;
      end

      // Load beats, returned in the order the reads were taken
      if (rd_rvalid) begin
        tb_bf_timing_pkg::instance_return(index, rd_rdata);
        if (open_reads.size() == 0) begin
          tb_bf_timing_pkg::check(1'b0, cycle, $sformatf(
                                  "instance %0d read data with no read open", index));
        end else begin
          automatic logic [SLOT_W-1:0] slot = open_reads.pop_front();
          slot_beats[slot]++;
          if (slot_beats[slot] == CW_BEATS) loaded(slot_job[slot]);
        end
      end
      if (rd_req && rd_gnt) open_reads.push_back(rd_slot);
      if (job_valid && job_ready) begin
        slot_job[job_slot]   = int'(job_id);
        slot_beats[job_slot] = 0;
      end

      // First cycle of each header
      if (res_valid && res_hdr && !header_open) begin
        header_open = 1'b1;
        header(int'(res_job));
      end
      if (res_valid && res_ready && res_hdr) header_open = 1'b0;
      if (res_valid && res_ready && res_last) last_taken = cycle;
    end
  end

endmodule
