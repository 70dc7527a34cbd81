// =============================================================================
// eu_req_driver.svh : host read request driver
// =============================================================================

class eu_req_driver;
  virtual eu_tb_req_if vif;
  eu_scoreboard        board;
  eu_case_file         cases;
  eu_flow              flow           = new(FLOW_FULL);

  eu_job               pending   [$];
  eu_job               current;
  bit                  resetting;
  longint              accepted;

  function void flush();
    pending.delete();
    current = null;
  endfunction

  function bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  function void drive_idle();
    vif.valid        <= 1'b0;
    vif.tag          <= '0;
    vif.die          <= '0;
    vif.block        <= '0;
    vif.page         <= '0;
    vif.cw           <= '0;
    vif.ptype        <= '0;
    vif.stripe_en    <= 1'b0;
    vif.stripe_group <= '0;
    vif.deadline     <= '0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (resetting) begin
        flush();
        drive_idle();
        continue;
      end
      step();
    end
  endtask

  function void step();
    if (current != null && vif.valid === 1'b1 && vif.ready === 1'b1) begin
      current.accept_cycle = eu_check::now();
      board.on_accept(current);
      if (cases != null) cases.request(current);
      accepted++;
      current = null;
    end
    if (current != null) return;

    // Requests to one codeword are serialized so that descriptors map back to one request
    if (pending.size() > 0 && !board.busy(pending[0].key()) && flow.next()) begin
      current = pending.pop_front();
      vif.valid        <= 1'b1;
      vif.tag          <= current.tag[15:0];
      vif.die          <= current.die[5:0];
      vif.block        <= current.block[15:0];
      vif.page         <= current.page[11:0];
      vif.cw           <= current.cw[1:0];
      vif.ptype        <= current.ptype[1:0];
      vif.stripe_en    <= current.stripe_en;
      vif.stripe_group <= current.stripe_group[3:0];
      vif.deadline     <= current.deadline[31:0];
    end else begin
      vif.valid <= 1'b0;
    end
  endfunction
endclass
