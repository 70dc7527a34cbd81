// =============================================================================
// eu_apb_driver.svh : APB4 master for register access
// =============================================================================

class eu_apb_driver;
  virtual eu_tb_apb_if vif;
  eu_case_file         cases;
  bit            [2:0] prot;

  function void drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // One transfer; PREADY must be high in the access phase
  task transfer(bit write, int addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                output bit error);
    @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr[15:0];
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    prot = 3'($urandom_range(7));
    vif.pprot   <= prot;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    eu_check::check(vif.pready === 1'b1, $sformatf(
                    "PREADY in the access phase of %s %h", write ? "write" : "read", addr));
    rdata = vif.prdata;
    error = vif.pslverr === 1'b1;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(int addr, bit [31:0] data, bit expect_error = 0, bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    bit        error;
    transfer(1'b1, addr, data, strb, unused, error);
    if (cases != null) cases.apb_write(addr, data, strb, prot, expect_error);
    eu_check::check(error == expect_error, $sformatf(
                    "APB write %h PSLVERR %0b, expected %0b", addr, error, expect_error));
  endtask

  task read(int addr, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    transfer(1'b0, addr, '0, 4'h0, data, error);
    if (cases != null) cases.apb_read(addr, prot, expect_error);
    eu_check::check(error == expect_error, $sformatf(
                    "APB read %h PSLVERR %0b, expected %0b", addr, error, expect_error));
  endtask
endclass
