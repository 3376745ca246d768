class pdl_int_env;
  pdl_env              store;
  pdl_int_port_monitor ports;
  pdl_int_engine       engines[$];

  string           test_name;
  string           build_name;
  longint unsigned budget;
  bit              count_banks = 0;
  bit              finished = 0;

  function new(pdl_env store, virtual pdl_int_tap_if tap_vif, string test_name,
               string build_name, longint unsigned budget);
    this.store = store;
    this.test_name = test_name;
    this.build_name = build_name;
    this.budget = budget;
    ports = new(tap_vif, store.model, NumPorts);
    store.rd.bank_vif = store.bank_vif;
  endfunction

  function void add_engine(virtual pdl_mc_tb_if vif, virtual pdl_mc_port_if port_vif);
    pdl_int_engine engine;
    int unsigned ports_each = pdl_mc_tb_build_pkg::NumPorts;
    engine = new(engines.size(), engines.size() * ports_each, vif, port_vif);
    engines.push_back(engine);
  endfunction

  function longint unsigned engine_error_answers(int unsigned index);
    return ports.sum(ports.error_answers, engines[index].first_port, pdl_mc_tb_build_pkg::NumPorts);
  endfunction

  // Port monitor, engines and watchdog on every falling edge, beside the frame store's loop
  task clock_loop();
    forever begin
      @(negedge store.sys.clk_i);
      pdl_mc_log::cycle++;
      ports.step();
      foreach (engines[e]) engines[e].step();
      if (count_banks) store.rd.count_bank_reads();
      if (pdl_mc_log::cycle > budget && !finished) begin
        pdl_log::error($sformatf("watchdog: clock budget of %0d exceeded", budget));
        finish();
      end
    end
  endtask

  task start();
    foreach (engines[e]) engines[e].idle();
    store.start();
    fork
      clock_loop();
    join_none
  endtask

  function void finish();
    int unsigned errors;
    finished = 1;
    foreach (engines[e]) engines[e].close();
    if (!ports.idle()) pdl_log::error("read ports still have answers outstanding");
    pdl_log::info($sformatf("%s: %0d beats written, %0d rows and %0d words checked", test_name,
                            store.wr.accepted, store.scoreboard.rows_checked,
                            store.scoreboard.words_checked));
    errors = pdl_log::errors + pdl_mc_log::errors;
    if (errors == 0)
      $display("TEST %s %s PASSED cycles %0d", test_name, build_name, pdl_log::cycle);
    else
      $display("TEST %s %s FAILED errors %0d cycles %0d", test_name, build_name, errors,
               pdl_log::cycle);
    $finish;
  endfunction
endclass
