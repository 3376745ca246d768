class pdl_env;
  virtual pdl_sys_if  sys;
  virtual pdl_wr_if   wr_vif;
  virtual pdl_rd_if   rd_vif;
  virtual pdl_bank_if bank_vif;
  virtual pdl_apb_if  apb_vif;

  string           test_name;
  longint unsigned budget;
  int unsigned     wake_max;

  pdl_bank_model banks[];
  pdl_apb_driver apb;
  pdl_host       host;
  pdl_ref_model  model;
  pdl_scoreboard scoreboard;
  pdl_wr_driver  wr;
  pdl_rd_driver  rd;

  bit read_driver_on = 0;
  bit finished = 0;

  function new(virtual pdl_sys_if sys, virtual pdl_wr_if wr_vif, virtual pdl_rd_if rd_vif,
               virtual pdl_bank_if bank_vif, virtual pdl_apb_if apb_vif, string test_name,
               longint unsigned budget, int unsigned wake_max);
    this.sys = sys;
    this.wr_vif = wr_vif;
    this.rd_vif = rd_vif;
    this.bank_vif = bank_vif;
    this.apb_vif = apb_vif;
    this.test_name = test_name;
    this.budget = budget;
    this.wake_max = wake_max;

    banks = new[NumBanks];
    foreach (banks[b]) banks[b] = new(b, Cfg.BankWords, bank_vif, wake_max, 64);
    apb = new(apb_vif);
    host = new(apb, NumCtx);
    model = new(bank_offset_bits(Cfg), bank_pages(Cfg), NumCtx);
    scoreboard = new(model, banks, host);
    wr = new(wr_vif, NumCtx);
    wr.scoreboard = scoreboard;
    rd = new(rd_vif, model, NumPorts);
  endfunction

  function void new_model();
    model = new(bank_offset_bits(Cfg), bank_pages(Cfg), NumCtx);
    scoreboard.restart(model);
    rd.model = model;
  endfunction

  // Inputs at known values before the first clock
  function void drive_idle();
    apb.idle();
    wr.idle();
    rd.idle();
    for (int b = 0; b < int'(NumBanks); b++) begin
      bank_vif.pwr_ack[b] = banks[b].ack;
      bank_vif.rdata[b] = banks[b].noise();
    end
  endfunction

  // Bank models, read ports, clock count and watchdog on every falling edge
  task clock_loop();
    forever begin
      @(negedge sys.clk_i);
      pdl_log::cycle++;
      foreach (banks[b]) banks[b].step(!sys.rst_n_q);
      if (read_driver_on) rd.step();
      if (pdl_log::cycle > budget && !finished) begin
        pdl_log::error($sformatf("watchdog: clock budget of %0d exceeded", budget));
        finish();
      end
    end
  endtask

  task start();
    drive_idle();
    fork
      clock_loop();
    join_none
  endtask

  // Reset rises just after a clock edge, so the first transfer that follows
  // has its setup phase in the first clock after reset
  task reset(int unsigned cycles);
    sys.rst_n = 0;
    repeat (cycles) @(negedge sys.clk_i);
    @(posedge sys.clk_i);
    #0.2 sys.rst_n = 1;
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge sys.clk_i);
  endtask

  function void finish();
    longint unsigned on_total = 0;
    finished = 1;
    foreach (banks[b]) on_total += banks[b].on_cycles;
    pdl_log::info($sformatf(
                  "%s: %0d beats, %0d write stall clocks, %0d rows and %0d words checked, %0d bank-on clocks",
                  test_name, wr.accepted, wr.stall_cycles, scoreboard.rows_checked,
                  scoreboard.words_checked, on_total));
    if (pdl_log::errors == 0)
      $display("TEST %s %s PASSED cycles %0d", test_name, BuildName, pdl_log::cycle);
    else
      $display("TEST %s %s FAILED errors %0d cycles %0d", test_name, BuildName, pdl_log::errors,
               pdl_log::cycle);
    $finish;
  endfunction
endclass
