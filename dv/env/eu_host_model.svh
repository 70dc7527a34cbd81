// =============================================================================
// eu_host_model.svh : host DMA sink that reassembles completions by TID
// =============================================================================

class eu_host_model;
  virtual eu_tb_host_if vif;
  eu_scoreboard         board;
  eu_flow               ready_flow       = new(FLOW_FULL);

  eu_completion         open[int];
  longint               first_seen[int];
  longint               completions;
  bit                   resetting;

  // Stability of a beat not yet taken
  bit                   waiting;
  eu_beat_t             held_data;
  int                   held_tid;
  int                   held_user;
  bit                   held_last;

  function void flush();
    open.delete();
    first_seen.delete();
    waiting = 0;
  endfunction

  function bit idle();
    return open.size() == 0;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (resetting) begin
        flush();
        vif.tready <= ready_flow.next();
        continue;
      end
      sample ();
      vif.tready <= ready_flow.next();
    end
  endtask

  function void sample ();
    int tid = int'(vif.tid);

    if (waiting) begin
      eu_check::check(vif.tvalid === 1'b1, "host_tvalid held until host_tready");
      eu_check::check(
          vif.tdata == held_data && tid == held_tid && int'(vif.tuser) == held_user
                       && vif.tlast == held_last,
          "host beat held until host_tready");
    end

    if (vif.tvalid === 1'b1 && !open.exists(tid) && !first_seen.exists(tid))
      first_seen[tid] = eu_check::now();

    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      eu_completion item;
      if (!open.exists(tid)) begin
        item = new();
        item.tid = tid;
        item.first_valid = first_seen.exists(tid) ? first_seen[tid] : eu_check::now();
        open[tid] = item;
        first_seen.delete(tid);
        eu_check::check(open.size() <= 2, $sformatf("%0d host completions open", open.size()));
      end
      item = open[tid];
      item.beats.push_back(vif.tdata);
      if (vif.tlast !== 1'b1) begin
        eu_check::check(vif.tuser == '0, $sformatf("host_tuser zero before TLAST (tid %0d)", tid));
      end else begin
        item.status     = eu_pkg::eu_status_t'(vif.tuser);
        item.last_cycle = eu_check::now();
        open.delete(tid);
        completions++;
        board.on_completion(item);
      end
    end

    waiting   = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
    held_data = vif.tdata;
    held_tid  = tid;
    held_user = int'(vif.tuser);
    held_last = vif.tlast;
  endfunction
endclass
