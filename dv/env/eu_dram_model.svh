// =============================================================================
// eu_dram_model.svh : AXI4 slave holding the block record table
// =============================================================================

class eu_axi_txn;
  int           id;
  longint       addr;
  longint       ready_cycle;
  bit     [1:0] resp;
endclass

// One address, write or response handshake, for ordering checks
class eu_axi_event;
  string  kind;
  longint word;
  longint cycle;
  bit     [1:0] resp;
endclass

class eu_dram_model;
  virtual eu_tb_axi_if         vif;
  eu_env_cfg                   cfg;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  eu_flow                      ar_flow                         = new(FLOW_FULL);
  eu_flow                      aw_flow                         = new(FLOW_FULL);
  eu_flow                      w_flow                          = new(FLOW_FULL);
  eu_flow                      r_flow                          = new(FLOW_FULL);
  int                          latency_min                     = 20;
  int                          latency_max                     = 60;
  longint                      read_hold[longint];
  int                          read_errors[longint];
  int                          write_errors[longint];
  longint                      write_hold[longint];

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  bit                  [127:0] mem[longint];
  eu_axi_txn                   reads                 [16] [$];
  eu_axi_txn                   writes                [16] [$];
  eu_axi_txn                   aw_queue              [ $];
  bit                  [127:0] w_data                [ $];
  bit                  [ 15:0] w_strb                [ $];
  eu_axi_txn                   r_current;
  eu_axi_txn                   b_current;
  longint                      read_count;
  longint                      write_count;
  longint                      error_count;
  bit                          resetting;
  eu_axi_event                 events[$];

  function new(eu_env_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void flush();
    foreach (reads[i]) reads[i].delete();
    foreach (writes[i]) writes[i].delete();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    r_current = null;
    b_current = null;
  endfunction

  function bit idle();
    if (r_current != null || b_current != null || aw_queue.size() > 0 || w_data.size() > 0)
      return 0;
    foreach (reads[i]) if (reads[i].size() > 0) return 0;
    foreach (writes[i]) if (writes[i].size() > 0) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Record access for tests
  // ---------------------------------------------------------------------------
  function eu_pkg::eu_record_t record(int die, int block);
    longint addr = cfg.record_addr(die, block);
    longint word = addr >> 4;
    bit [127:0] data = mem.exists(word) ? mem[word] : '0;
    return eu_pkg::eu_record_t'(data[(addr[3:2])*32+:32]);
  endfunction

  function void set_record(int die, int block, eu_pkg::eu_record_t value);
    longint addr = cfg.record_addr(die, block);
    longint word = addr >> 4;
    bit [127:0] data = mem.exists(word) ? mem[word] : '0;
    data[(addr[3:2])*32+:32] = value;
    mem[word] = data;
  endfunction

  function void hold_record_read(int die, int block, longint until_cycle);
    read_hold[cfg.record_addr(die, block)>>4] = until_cycle;
  endfunction

  // B response of the next write-back of the block held until the cycle
  function void hold_record_write(int die, int block, longint until_cycle);
    write_hold[cfg.record_addr(die, block)>>4] = until_cycle;
  endfunction

  function void log_event(string kind, longint word, bit [1:0] resp = 2'b00);
    eu_axi_event item = new();
    item.kind  = kind;
    item.word  = word;
    item.cycle = eu_check::now();
    item.resp  = resp;
    events.push_back(item);
  endfunction

  function void fail_record_read(int die, int block, int count = 1);
    read_errors[cfg.record_addr(die, block)>>4] = count;
  endfunction

  function void fail_record_write(int die, int block, int count = 1);
    write_errors[cfg.record_addr(die, block)>>4] = count;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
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
      take_address();
      take_write();
      pair_writes();
      respond_read();
      respond_write();
      vif.arready <= ar_flow.next();
      vif.awready <= aw_flow.next();
      vif.wready  <= w_flow.next();
    end
  endtask

  function int latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  function void take_address();
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      eu_axi_txn txn = new();
      longint word;
      txn.id          = int'(vif.arid);
      txn.addr        = vif.araddr;
      word            = txn.addr >> 4;
      txn.ready_cycle = eu_check::now() + latency();
      if (read_hold.exists(word) && read_hold[word] > txn.ready_cycle) begin
        txn.ready_cycle = read_hold[word];
        read_hold.delete(word);
      end
      if (read_errors.exists(word) && read_errors[word] > 0) begin
        txn.resp = 2'b10;
        read_errors[word]--;
      end
      eu_check::check(vif.arlen == 0 && vif.arsize == 3'd4 && vif.arburst == 2'b01, $sformatf(
                      "read burst single 16-byte INCR (len %0d size %0d burst %0d)",
                      vif.arlen,
                      vif.arsize,
                      vif.arburst
                      ));
      eu_check::check(txn.addr[3:0] == 0, $sformatf("read address %h 16-byte aligned", txn.addr));
      reads[txn.id].push_back(txn);
      read_count++;
      log_event("AR", word, txn.resp);
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      eu_axi_txn txn = new();
      txn.id   = int'(vif.awid);
      txn.addr = vif.awaddr;
      eu_check::check(vif.awlen == 0 && vif.awsize == 3'd4 && vif.awburst == 2'b01, $sformatf(
                      "write burst single 16-byte INCR (len %0d size %0d burst %0d)",
                      vif.awlen,
                      vif.awsize,
                      vif.awburst
                      ));
      eu_check::check(txn.addr[3:0] == 0, $sformatf("write address %h 16-byte aligned", txn.addr));
      aw_queue.push_back(txn);
    end
  endfunction

  function void take_write();
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      eu_check::check(vif.wlast === 1'b1, "write data beat carries WLAST");
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
    end
  endfunction

  function void pair_writes();
    while (aw_queue.size() > 0 && w_data.size() > 0) begin
      eu_axi_txn         txn = aw_queue.pop_front();
      bit        [127:0] data = w_data.pop_front();
      bit        [ 15:0] strb = w_strb.pop_front();
      longint            word = txn.addr >> 4;
      bit        [127:0] value = mem.exists(word) ? mem[word] : '0;
      if (write_errors.exists(word) && write_errors[word] > 0) begin
        txn.resp = 2'b10;
        write_errors[word]--;
      end else begin
        for (int i = 0; i < 16; i++) if (strb[i]) value[i*8+:8] = data[i*8+:8];
        mem[word] = value;
      end
      txn.ready_cycle = eu_check::now() + latency();
      if (write_hold.exists(word) && write_hold[word] > txn.ready_cycle) begin
        txn.ready_cycle = write_hold[word];
        write_hold.delete(word);
      end
      writes[txn.id].push_back(txn);
      write_count++;
      log_event("W", word, txn.resp);
    end
  endfunction

  // Oldest ready head of a random ID, so responses reorder between IDs
  function eu_axi_txn pick(ref eu_axi_txn queues[16][$]);
    int ready_ids[$];
    for (int id = 0; id < 16; id++) begin
      if (queues[id].size() > 0 && queues[id][0].ready_cycle <= eu_check::now())
        ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return null;
    return queues[ready_ids[$urandom_range(ready_ids.size()-1)]].pop_front();
  endfunction

  function void respond_read();
    if (r_current != null && vif.rvalid === 1'b1 && vif.rready === 1'b1)
      log_event("R", r_current.addr >> 4, r_current.resp);
    if (r_current != null && vif.rvalid === 1'b1 && vif.rready === 1'b1) r_current = null;
    if (r_current == null && r_flow.next()) begin
      r_current = pick(reads);
      if (r_current != null) begin
        longint word = r_current.addr >> 4;
        if (r_current.resp != 0) error_count++;
        vif.rvalid <= 1'b1;
        vif.rid    <= r_current.id[3:0];
        vif.rdata  <= r_current.resp != 0 ? {4{32'hdead_beef}} : mem.exists(word) ? mem[word] : '0;
        vif.rresp  <= r_current.resp;
        vif.rlast  <= 1'b1;
      end
    end
    if (r_current == null) vif.rvalid <= 1'b0;
  endfunction

  function void respond_write();
    if (b_current != null && vif.bvalid === 1'b1 && vif.bready === 1'b1)
      log_event("B", b_current.addr >> 4, b_current.resp);
    if (b_current != null && vif.bvalid === 1'b1 && vif.bready === 1'b1) b_current = null;
    if (b_current == null) begin
      b_current = pick(writes);
      if (b_current != null) begin
        if (b_current.resp != 0) error_count++;
        vif.bvalid <= 1'b1;
        vif.bid    <= b_current.id[3:0];
        vif.bresp  <= b_current.resp;
      end
    end
    if (b_current == null) vif.bvalid <= 1'b0;
  endfunction
endclass
