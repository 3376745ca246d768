class pdl_mc_apb_driver;
  virtual pdl_mc_tb_if vif;
  semaphore            lock;
  longint unsigned     transfers = 0;
  longint unsigned     access_edge = 0;  // edge that ended the last access phase

  function new(virtual pdl_mc_tb_if vif);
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

  // Setup phase, then one access phase, since the port has no wait states
  task transfer(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                logic [3:0] strobe, output logic [ApbDataW-1:0] rdata, output bit slverr);
    lock.get();
    @(negedge vif.clk_i);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk_i);
    vif.penable = 1;
    @(negedge vif.clk_i);
    access_edge = vif.edge_q;
    if (!vif.apb_done_q) pdl_mc_log::error($sformatf("APB: no PREADY at 0x%03h", addr));
    rdata = vif.prdata_q;
    slverr = vif.pslverr_q;
    idle();
    transfers++;
    lock.put();
  endtask

  task write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data, bit expect_err = 0,
             logic [3:0] strobe = 4'hF);
    logic [ApbDataW-1:0] unused;
    bit slverr;
    transfer(1, addr, data, strobe, unused, slverr);
    if (slverr != expect_err)
      pdl_mc_log::error($sformatf("APB write 0x%03h = 0x%08h strobe %b: PSLVERR %0b, expected %0b",
                                  addr, data, strobe, slverr, expect_err));
  endtask

  task read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data, input bit expect_err = 0);
    bit slverr;
    transfer(0, addr, '0, 4'h0, data, slverr);
    if (slverr != expect_err)
      pdl_mc_log::error($sformatf("APB read 0x%03h: PSLVERR %0b, expected %0b", addr, slverr,
                                  expect_err));
  endtask

  task check(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected, string name,
             logic [ApbDataW-1:0] mask = '1);
    logic [ApbDataW-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      pdl_mc_log::error($sformatf("%s read 0x%08h, expected 0x%08h (mask 0x%08h)", name, data,
                                  expected, mask));
  endtask
endclass
