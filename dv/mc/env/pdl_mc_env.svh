class pdl_mc_env;
  virtual pdl_mc_tb_if   vif;
  virtual pdl_mc_port_if port_vif;

  string           test_name;
  longint unsigned budget;
  string           content_dir;

  pdl_mc_ref_model    model;
  pdl_mc_port_model   ports;
  pdl_mc_read_checker reads;
  pdl_mc_apb_driver  apb;
  pdl_mc_scoreboard  scoreboard;
  pdl_mc_cmd_driver  cmd;
  pdl_mc_out_monitor out;
  pdl_mc_cmd_gen     gen;
`ifdef PDL_MC_COVERAGE
  pdl_mc_coverage    coverage;
`endif

  bit finished = 0;

  function new(virtual pdl_mc_tb_if vif, virtual pdl_mc_port_if port_vif, string test_name,
               longint unsigned budget);
    this.vif = vif;
    this.port_vif = port_vif;
    this.test_name = test_name;
    this.budget = budget;
    if (!$value$plusargs("content=%s", content_dir)) content_dir = "";
    model = new();
    ports = new(port_vif, NumPorts, model);
    ports.set_geometry(Cfg.MaxWidth, Cfg.MaxHeight);
    apb = new(vif);
    reads = new(port_vif, model);
    scoreboard = new(model, reads);
    cmd = new(vif, scoreboard);
    out = new(vif, scoreboard);
    gen = new(Cfg.MaxWidth, Cfg.MaxHeight);
`ifdef PDL_MC_COVERAGE
    coverage = new(vif, port_vif, model, scoreboard);
`endif
  endfunction

  // CLOCK LOOP
  task clock_loop();
    forever begin
      @(negedge vif.clk_i);
      pdl_mc_log::cycle++;
      reads.step();
`ifdef PDL_MC_COVERAGE
      coverage.step();
`endif
      if (vif.rst_n) begin
        cmd.step();
        out.step();
      end
      if (pdl_mc_log::cycle > budget && !finished) begin
        pdl_mc_log::error($sformatf("watchdog: clock budget of %0d exceeded", budget));
        finish();
      end
    end
  endtask

  task start();
    apb.idle();
    cmd.idle();
    out.idle();
    fork
      clock_loop();
      ports.run();
    join_none
    reset(4);
  endtask

  // Reset rises just after a clock edge, so a transfer can start in the first clock after it
  task reset(int unsigned cycles);
    vif.rst_n = 0;
    cmd.flush();
    out.idle();
    scoreboard.restart();
    reads.restart();
    scoreboard.pic_width = Cfg.MaxWidth;
    scoreboard.pic_height = Cfg.MaxHeight;
    scoreboard.bit_depth = 8;
    ports.set_geometry(Cfg.MaxWidth, Cfg.MaxHeight);
    gen.pic_width = Cfg.MaxWidth;
    gen.pic_height = Cfg.MaxHeight;
    repeat (cycles) @(negedge vif.clk_i);
    @(posedge vif.clk_i);
    #0.2 vif.rst_n = 1;
    reads.restart();
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge vif.clk_i);
  endtask

  // SETUP
  task enable(bit on = 1);
    apb.write(McRegCtrl, 32'(on));
  endtask

  task configure(int unsigned width, int unsigned height, int unsigned depth);
    apb.write(McRegPicWidth, width);
    apb.write(McRegPicHeight, height);
    apb.write(McRegBitDepth, depth);
    scoreboard.pic_width = width;
    scoreboard.pic_height = height;
    scoreboard.bit_depth = depth;
    ports.set_geometry(width, height);
    gen.pic_width = width;
    gen.pic_height = height;
  endtask

  // A picture of the engine's geometry and bit depth in a slot
  function pdl_mc_picture new_picture();
    pdl_mc_picture picture;
    picture = new(scoreboard.pic_width, scoreboard.pic_height, scoreboard.bit_depth);
    return picture;
  endfunction

  function void random_picture(int unsigned slot, longint unsigned seed);
    pdl_mc_picture picture = new_picture();
    picture.fill_random(seed);
    model.set_picture(slot, picture);
  endfunction

  // ffmpeg content, made at the build's largest size and cropped at the top left
  function void content_picture(int unsigned slot, string source);
    pdl_mc_picture picture = new_picture();
    string path;
    path = $sformatf("%s/%s_%0d.yuv", content_dir, source, scoreboard.bit_depth);
    if (content_dir == "") pdl_mc_log::error("no +content folder given");
    else if (!picture.load(path, Cfg.MaxWidth, Cfg.MaxHeight))
      pdl_mc_log::error($sformatf("content %s did not load", path));
    model.set_picture(slot, picture);
  endfunction

  // TRAFFIC
  function void send(pdl_mc_cmd_t command);
    cmd.push(command);
  endfunction

  function bit drained();
    return !cmd.busy() && !vif.cmd_valid && scoreboard.idle() && ports.idle();
  endfunction

  // Waits until every command sent has left the output, or fails after timeout clocks
  task wait_done(longint unsigned timeout = 2_000_000);
    longint unsigned start = pdl_mc_log::cycle;
    while (!drained()) begin
      @(negedge vif.clk_i);
      if (pdl_mc_log::cycle - start > timeout) begin
        pdl_mc_log::error($sformatf(
                          "%0d commands queued and %0d beats outstanding after %0d clocks",
                          cmd.queue.size(), scoreboard.expected.size(), timeout));
        return;
      end
    end
    @(negedge vif.clk_i);
    reads.resolve();
  endtask

  // END OF TEST
  function void finish();
    int unsigned violations;
    finished = 1;
    if (scoreboard.expected.size() != 0)
      pdl_mc_log::error($sformatf("%0d expected beats never left the engine",
                                  scoreboard.expected.size()));
    if (drained()) reads.resolve();
    if (model.range_errors != 0 || model.usage_errors != 0)
      pdl_mc_log::error($sformatf("reference model: %0d range errors, %0d usage errors",
                                  model.range_errors, model.usage_errors));
    violations = ports.report();
    if (violations != 0)
      pdl_mc_log::error($sformatf("%0d read port violations", violations));
    pdl_mc_log::info($sformatf("%s: %s, %0d block reads of %0d commands checked in order",
                               test_name, scoreboard.summary(), reads.blocks_checked,
                               reads.commands_checked));
    pdl_mc_log::info($sformatf(
                     "%s: %0d command stall clocks, %0d output held clocks, first-beat latency min %0d max %0d mean %0.1f",
                     test_name, cmd.stall_cycles, out.held_cycles,
                     scoreboard.latency_count == 0 ? 0 : scoreboard.latency_min,
                     scoreboard.latency_max,
                     scoreboard.latency_count == 0 ? 0.0 :
                     real'(scoreboard.latency_sum) / real'(scoreboard.latency_count)));
    if (pdl_mc_log::errors == 0)
      $display("TEST %s %s PASSED cycles %0d", test_name, BuildName, pdl_mc_log::cycle);
    else
      $display("TEST %s %s FAILED errors %0d cycles %0d", test_name, BuildName,
               pdl_mc_log::errors, pdl_mc_log::cycle);
    $finish;
  endfunction
endclass
