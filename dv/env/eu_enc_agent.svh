// =============================================================================
// eu_enc_agent.svh : encoder stream driver, monitor and checker
// =============================================================================

class eu_enc_job;
  int       tid;
  eu_beat_t beats      [$];
  eu_cw_t   expected;
  bit       bad_length;
endclass

class eu_enc_agent;
  virtual eu_tb_enc_if vif;
  eu_flow              in_flow            = new(FLOW_FULL);
  eu_flow              out_flow           = new(FLOW_FULL);

  eu_enc_job           pending       [$];
  eu_enc_job           expected[int];
  eu_page              captured[int];
  eu_enc_job           current;
  int                  beat_index;
  bit                  presenting;
  eu_beat_t            out_beats     [$];
  int                  out_tid;
  longint              done_count;
  bit                  resetting;

  // Stability of an output beat not yet taken
  bit                  waiting;
  eu_beat_t            held_data;
  int                  held_tid;
  bit                  held_user;
  bit                  held_last;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Queue a write of `length` beats; the codeword is expected from the first 65
  function void send(const ref eu_host_t host, input int tid, input int length = 65);
    eu_enc_job job = new();
    eu_host_t  padded;
    job.tid        = tid;
    job.bad_length = length != eu_pkg::HOST_BEATS;
    for (int b = 0; b < length; b++) job.beats.push_back(b < 65 ? host[b] : {16{$urandom()}});
    foreach (padded[b]) padded[b] = b < length ? host[b] : '0;
    padded[64][511:224] = '0;
    eu_ref_code::encode(padded, job.expected);
    pending.push_back(job);
    expected[tid] = job;
  endfunction

  function bit idle();
    return pending.size() == 0 && current == null && expected.size() == 0;
  endfunction

  function void flush();
    pending.delete();
    expected.delete();
    out_beats.delete();
    current    = null;
    presenting = 0;
    waiting    = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  task run();
    vif.in_tvalid  <= 1'b0;
    vif.in_tdata   <= '0;
    vif.in_tid     <= '0;
    vif.in_tlast   <= 1'b0;
    vif.out_tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (resetting) begin
        flush();
        vif.in_tvalid <= 1'b0;
        continue;
      end
      drive();
      monitor();
      vif.out_tready <= out_flow.next();
    end
  endtask

  function void drive();
    if (presenting && vif.in_tvalid === 1'b1 && vif.in_tready === 1'b1) begin
      presenting = 0;
      beat_index++;
      if (beat_index == current.beats.size()) current = null;
    end
    if (presenting) return;
    if (current == null && pending.size() > 0) begin
      current    = pending.pop_front();
      beat_index = 0;
    end
    if (current != null && in_flow.next()) begin
      vif.in_tvalid <= 1'b1;
      vif.in_tdata  <= current.beats[beat_index];
      vif.in_tid    <= current.tid[15:0];
      vif.in_tlast  <= beat_index == current.beats.size() - 1;
      presenting = 1;
    end else begin
      vif.in_tvalid <= 1'b0;
    end
  endfunction

  function void monitor();
    if (waiting) begin
      eu_check::check(vif.out_tvalid === 1'b1, "enc_out_tvalid held until enc_out_tready");
      eu_check::check(
          vif.out_tdata == held_data && int'(vif.out_tid) == held_tid
                       && vif.out_tuser == held_user && vif.out_tlast == held_last,
          "encoder beat held until enc_out_tready");
    end
    waiting   = vif.out_tvalid === 1'b1 && vif.out_tready !== 1'b1;
    held_data = vif.out_tdata;
    held_tid  = int'(vif.out_tid);
    held_user = vif.out_tuser;
    held_last = vif.out_tlast;

    if (vif.out_tvalid !== 1'b1 || vif.out_tready !== 1'b1) return;
    if (out_beats.size() == 0) out_tid = int'(vif.out_tid);
    eu_check::check(int'(vif.out_tid) == out_tid, "enc_out_tid constant over a codeword");
    out_beats.push_back(vif.out_tdata);
    if (vif.out_tlast !== 1'b1) begin
      eu_check::check(vif.out_tuser !== 1'b1, "enc_out_tuser only on the last beat");
      if (out_beats.size() > eu_pkg::CW_BEATS) begin
        eu_check::fail($sformatf("encoder output tid %0d runs past 73 beats", out_tid));
        out_beats.delete();
      end
      return;
    end
    finish(vif.out_tuser);
  endfunction

  function void finish(bit user);
    eu_enc_job job;
    eu_cw_t    cw;
    int        wrong = 0;
    done_count++;
    eu_check::check(out_beats.size() == eu_pkg::CW_BEATS, $sformatf(
                    "encoder output tid %0d has %0d beats", out_tid, out_beats.size()));
    if (!expected.exists(out_tid)) begin
      eu_check::fail($sformatf("encoder output for unknown tid %0d", out_tid));
      out_beats.delete();
      return;
    end
    job = expected[out_tid];
    expected.delete(out_tid);
    foreach (cw[b]) cw[b] = b < out_beats.size() ? out_beats[b] : '0;
    foreach (cw[b]) if (cw[b] != job.expected[b]) wrong++;
    eu_check::check(wrong == 0, $sformatf(
                    "encoder tid %0d codeword equals the model (%0d beats differ)", out_tid, wrong
                    ));
    eu_check::check(
        user == job.bad_length, $sformatf(
        "encoder tid %0d enc_out_tuser %0b for length error %0b", out_tid, user, job.bad_length));
    captured[out_tid]      = new();
    captured[out_tid].data = cw;
    out_beats.delete();
  endfunction
endclass
