class pdl_apb_driver;
  virtual pdl_apb_if vif;
  semaphore          lock;
  int unsigned       timeout = 64;
  longint unsigned   transfers = 0;

  function new(virtual pdl_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase, then access phase until PREADY
  task transfer(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                output logic [ApbDataW-1:0] rdata, output bit slverr);
    int unsigned waited;
    lock.get();
    @(negedge vif.clk_i);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'b000;
    @(negedge vif.clk_i);
    vif.penable = 1;
    waited = 0;
    do begin
      @(negedge vif.clk_i);
      waited++;
      if (waited > timeout) begin
        pdl_log::error($sformatf("APB: no PREADY at 0x%03h after %0d clocks", addr, timeout));
        break;
      end
    end while (!vif.done_q);
    rdata = vif.prdata_q;
    slverr = vif.pslverr_q;
    idle();
    transfers++;
    lock.put();
  endtask

  task write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data, bit expect_err = 0);
    logic [ApbDataW-1:0] unused;
    bit slverr;
    transfer(1, addr, data, unused, slverr);
    if (slverr != expect_err)
      pdl_log::error($sformatf("APB write 0x%03h = 0x%08h: PSLVERR %0b, expected %0b", addr, data,
                               slverr, expect_err));
  endtask

  task read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data, input bit expect_err = 0);
    bit slverr;
    transfer(0, addr, '0, data, slverr);
    if (slverr != expect_err)
      pdl_log::error($sformatf("APB read 0x%03h: PSLVERR %0b, expected %0b", addr, slverr,
                               expect_err));
  endtask
endclass
