class pdl_mc_reg_tests extends pdl_mc_test_base;
  function new(pdl_mc_env env);
    super.new(env);
  endfunction

  task run(output bit found);
    found = 1;
    case (env.test_name)
      "mc_regs": registers();
      "mc_regs_busy": busy();
      "mc_counters": counters();
      "mc_irq": interrupts();
      "mc_enable_toggle": enable_toggle();
      "mc_regs_header": header();
      default: found = 0;
    endcase
  endtask

  function logic [31:0] config_value();
    return {20'h0, 4'(Cfg.SampleW - 8), 4'h0, 4'(Cfg.NumPorts)};
  endfunction

  // REGISTER HEADER
  function int unsigned header_value(string name);
    int unsigned value = 0;
    if (pdl_mc_hdr_lookup(name, value) == 0)
      pdl_mc_log::error($sformatf("register header has no %s", name));
    return value;
  endfunction

  function void header_check(string name, int unsigned expected);
    int unsigned value = header_value(name);
    if (value != expected)
      pdl_mc_log::error($sformatf("register header %s is 0x%0h, expected 0x%0h", name, value,
                                  expected));
  endfunction

  // The header against the register map and the values of the build, and the engine's reset
  // values read at the header's offsets
  task header();
    string build = BuildName.toupper();
    string names[16] = '{"ID", "CONFIG", "CTRL", "STATUS", "BIT_DEPTH", "PIC_WIDTH",
                         "PIC_HEIGHT", "IRQ_STATUS", "IRQ_ENABLE", "FAIL_ID", "CNT_COMMANDS",
                         "CNT_BLOCKS", "CNT_READ_ERRORS", "CNT_OUT_HELD", "CNT_FETCH_WAIT",
                         "CNT_CLEAR"};
    logic [ApbAddrW-1:0] offsets[16] = '{McRegId, McRegConfig, McRegCtrl, McRegStatus,
        McRegBitDepth, McRegPicWidth, McRegPicHeight, McRegIrqStatus, McRegIrqEnable, McRegFailId,
        McRegCntCommands, McRegCntBlocks, McRegCntReadErrors, McRegCntOutHeld, McRegCntFetchWait,
        McRegCntClear};
    foreach (names[i]) header_check({"PDL_MC_REG_", names[i]}, offsets[i]);
    header_check("PDL_MC_ID_VALUE", McIdValue);
    header_check({"PDL_MC_", build, "_CONFIG"}, config_value());
    header_check({"PDL_MC_", build, "_MAX_WIDTH"}, Cfg.MaxWidth);
    header_check({"PDL_MC_", build, "_MAX_HEIGHT"}, Cfg.MaxHeight);
    header_check({"PDL_MC_", build, "_MAX_BIT_DEPTH"}, Cfg.SampleW);
    header_check("PDL_MC_CTRL_RESET", 0);
    header_check("PDL_MC_STATUS_RESET", 1);
    header_check("PDL_MC_BIT_DEPTH_RESET", 8);
    header_check("PDL_MC_IRQ_CMD_ERR", 0);
    header_check("PDL_MC_IRQ_READ_ERR", 1);
    header_check("PDL_MC_FAIL_ID_ID_MASK", 32'h0000_00FF);
    header_check("PDL_MC_FAIL_ID_VALID_MASK", 32'h0000_0100);
    header_check("PDL_MC_FAIL_ID_STATUS_SHIFT", 9);
    header_check("PDL_MC_FAIL_ID_STATUS_MASK", 32'h0000_0600);
    header_check("PDL_MC_CMD_READ_ERR", McReadErr);
    header_check("PDL_MC_CMD_ILLEGAL", McIllegal);

    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_ID")), header_value("PDL_MC_ID_VALUE"),
                  "ID at the header's offset");
    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_CONFIG")),
                  header_value({"PDL_MC_", build, "_CONFIG"}), "CONFIG at the header's offset");
    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_STATUS")),
                  header_value("PDL_MC_STATUS_RESET"), "STATUS at the header's offset");
    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_BIT_DEPTH")),
                  header_value("PDL_MC_BIT_DEPTH_RESET"), "BIT_DEPTH at the header's offset");
    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_PIC_WIDTH")),
                  header_value({"PDL_MC_", build, "_MAX_WIDTH"}), "PIC_WIDTH at the header's offset");
    env.apb.check(ApbAddrW'(header_value("PDL_MC_REG_PIC_HEIGHT")),
                  header_value({"PDL_MC_", build, "_MAX_HEIGHT"}), "PIC_HEIGHT at the header's offset");
  endtask

  // Reset values and access rules
  task registers();
    logic [31:0] value;
    logic [ApbAddrW-1:0] read_only[9] = '{McRegId, McRegConfig, McRegStatus, McRegCntCommands,
        McRegCntBlocks, McRegCntReadErrors, McRegCntOutHeld, McRegCntFetchWait, McRegId};
    logic [ApbAddrW-1:0] unlisted[8] = '{12'h01C, 12'h02C, 12'h048, 12'h04C, 12'h100, 12'hFFC,
                                         12'h001, 12'h00A};
    logic [ApbAddrW-1:0] writable[6] = '{McRegCtrl, McRegBitDepth, McRegPicWidth, McRegPicHeight,
                                         McRegIrqEnable, McRegIrqStatus};

    // Reset values
    env.apb.check(McRegId, McIdValue, "ID");
    env.apb.check(McRegConfig, config_value(), "CONFIG");
    env.apb.check(McRegCtrl, 0, "CTRL");
    env.apb.check(McRegStatus, 1, "STATUS");
    env.apb.check(McRegBitDepth, 8, "BIT_DEPTH");
    env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH");
    env.apb.check(McRegPicHeight, Cfg.MaxHeight, "PIC_HEIGHT");
    env.apb.check(McRegIrqStatus, 0, "IRQ_STATUS");
    env.apb.check(McRegIrqEnable, 0, "IRQ_ENABLE");
    env.apb.check(McRegFailId, 0, "FAIL_ID");
    env.apb.check(McRegCntCommands, 0, "CNT_COMMANDS");
    env.apb.check(McRegCntBlocks, 0, "CNT_BLOCKS");
    env.apb.check(McRegCntReadErrors, 0, "CNT_READ_ERRORS");
    env.apb.check(McRegCntOutHeld, 0, "CNT_OUT_HELD");
    env.apb.check(McRegCntFetchWait, 0, "CNT_FETCH_WAIT");
    env.apb.check(McRegCntClear, 0, "CNT_CLEAR");

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) env.apb.write(read_only[i], 32'h0000_0001, 1);
    env.apb.check(McRegId, McIdValue, "ID after a refused write");
    env.apb.check(McRegConfig, config_value(), "CONFIG after a refused write");
    env.apb.check(McRegStatus, 1, "STATUS after a refused write");
    env.apb.check(McRegCntCommands, 0, "CNT_COMMANDS after a refused write");

    // Unlisted addresses are refused and read as zero
    foreach (unlisted[i]) begin
      env.apb.read(unlisted[i], value, 1);
      if (value != 0) pdl_mc_log::error($sformatf("refused read of 0x%03h returned 0x%08h", unlisted[i], value));
      env.apb.write(unlisted[i], 32'hFFFF_FFFF, 1);
    end

    // A partial strobe is refused on every writable register
    foreach (writable[i]) begin
      env.apb.write(writable[i], 32'h0000_0010, 1, 4'b0111);
      env.apb.write(writable[i], 32'h0000_0010, 1, 4'b0001);
      env.apb.write(writable[i], 32'h0000_0010, 1, 4'b0000);
    end
    env.apb.check(McRegCtrl, 0, "CTRL after refused writes");
    env.apb.check(McRegBitDepth, 8, "BIT_DEPTH after refused writes");
    env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH after refused writes");
    env.apb.check(McRegPicHeight, Cfg.MaxHeight, "PIC_HEIGHT after refused writes");
    env.apb.check(McRegIrqEnable, 0, "IRQ_ENABLE after refused writes");

    // Values out of range
    env.apb.write(McRegBitDepth, 9, 1);
    env.apb.write(McRegBitDepth, 0, 1);
    env.apb.write(McRegBitDepth, 12, 1);
    env.apb.write(McRegBitDepth, 10, Cfg.SampleW == 8);
    env.apb.check(McRegBitDepth, Cfg.SampleW == 8 ? 8 : 10, "BIT_DEPTH after the 10-bit write");
    env.apb.write(McRegBitDepth, 8, 0);
    env.apb.write(McRegPicWidth, 0, 1);
    env.apb.write(McRegPicWidth, 4, 1);
    env.apb.write(McRegPicWidth, 1916, 1);
    env.apb.write(McRegPicWidth, Cfg.MaxWidth + 8, 1);
    env.apb.write(McRegPicHeight, 0, 1);
    env.apb.write(McRegPicHeight, 1084, 1);
    env.apb.write(McRegPicHeight, Cfg.MaxHeight + 8, 1);
    env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH after refused writes");
    env.apb.check(McRegPicHeight, Cfg.MaxHeight, "PIC_HEIGHT after refused writes");
    env.apb.write(McRegPicWidth, 8, 0);
    env.apb.write(McRegPicHeight, 8, 0);
    env.apb.check(McRegPicWidth, 8, "PIC_WIDTH at its least");
    env.apb.check(McRegPicHeight, 8, "PIC_HEIGHT at its least");
    env.apb.write(McRegPicWidth, Cfg.MaxWidth, 0);
    env.apb.write(McRegPicHeight, Cfg.MaxHeight, 0);
    env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH at its largest");
    env.apb.check(McRegPicHeight, Cfg.MaxHeight, "PIC_HEIGHT at its largest");

    // Read-write registers
    env.apb.write(McRegCtrl, 1);
    env.apb.check(McRegCtrl, 1, "CTRL");
    env.apb.write(McRegCtrl, 0);
    env.apb.check(McRegCtrl, 0, "CTRL");
    env.apb.write(McRegIrqEnable, 3);
    env.apb.check(McRegIrqEnable, 3, "IRQ_ENABLE");
    env.apb.write(McRegIrqEnable, 2);
    env.apb.check(McRegIrqEnable, 2, "IRQ_ENABLE");
    env.apb.write(McRegIrqEnable, 0);

    // Writes that change nothing and are not refused
    env.apb.write(McRegIrqStatus, 3);
    env.apb.write(McRegFailId, 32'h0000_0100);
    env.apb.write(McRegFailId, 32'h0000_06FF);
    env.apb.check(McRegFailId, 0, "FAIL_ID");
    env.apb.write(McRegCntClear, 1);
    env.apb.write(McRegCntClear, 0);
    env.apb.check(McRegIrqStatus, 0, "IRQ_STATUS");

    // A command while disabled is not taken
    setup(256, 128);
    env.enable(0);
    env.send(uni(0, 0, 8, 8, 0, 1, 1));
    env.wait_cycles(300);
    if (env.cmd.accepted != 0) pdl_mc_log::error("a command was taken with CTRL.ENABLE clear");
    env.enable(1);
    env.wait_done(10000);
    env.apb.check(McRegCntCommands, 1, "CNT_COMMANDS");
  endtask

  // CTRL.ENABLE cleared and set again under traffic. Commands already taken finish, and the
  // testbench top checks that none is taken while ENABLE is clear.
  task enable_toggle();
    longint unsigned accepted;
    random_timing();
    setup(320, 192);
    for (int n = 0; n < 400; n++) begin
      env.send(env.gen.random_legal());
      if (n % 50 == 25) begin
        env.enable(0);
        accepted = env.cmd.accepted;
        env.wait_cycles(200 + $urandom_range(800));
        if (env.cmd.accepted != accepted)
          pdl_mc_log::error($sformatf("%0d commands taken with CTRL.ENABLE clear",
                                      env.cmd.accepted - accepted));
        env.enable(1);
      end
      throttle();
    end
    env.wait_done();
  endtask

  // GEOMETRY WRITES WHILE BUSY
  // A held port keeps the first command unfinished. Every geometry or bit-depth write is
  // refused meanwhile, and commands keep flowing in after each refused write.
  task busy();
    logic [31:0] value;
    longint unsigned start;
    env.ports.set_ideal();
    setup(320, 192);
    start = env.ports.cycle + 20;
    env.ports.add_hold(0, start, 3000);
    env.ports.add_hold(NumPorts / 2, start, 3000);
    env.wait_cycles(30);
    env.send(bi(64, 64, 16, 16, 5, 6, 7, 8));
    for (int n = 0; n < 30; n++) env.send(env.gen.random_legal());
    env.wait_cycles(50);
    env.apb.check(McRegStatus, 0, "STATUS while busy");
    env.apb.write(McRegPicWidth, 256, 1);
    env.apb.write(McRegPicHeight, 128, 1);
    env.apb.write(McRegBitDepth, 8, 1);
    env.apb.write(McRegPicWidth, 320, 1);
    for (int n = 0; n < 20; n++) begin
      env.apb.write(McRegPicWidth + 4 * (n % 3) - 4, n % 3 == 0 ? 8 : 320, 1);
      env.wait_cycles($urandom_range(20));
    end
    env.apb.check(McRegPicWidth, 320, "PIC_WIDTH after refused writes");
    env.apb.check(McRegPicHeight, 192, "PIC_HEIGHT after refused writes");
    env.apb.check(McRegBitDepth, 8, "BIT_DEPTH after refused writes");
    env.wait_done();
    env.apb.check(McRegStatus, 1, "STATUS when idle");

    // Taken when idle, and the next command uses the new geometry
    env.configure(256, 128, Cfg.SampleW);
    env.random_picture(0, 77);
    env.random_picture(1, 78);
    env.apb.check(McRegPicWidth, 256, "PIC_WIDTH");
    env.send(uni(248, 120, 8, 8, 0, 400, 300));
    env.send(bi(0, 0, 8, 8, -400, -300, 397, 298));
    env.wait_done();

    // Geometry writes under a steady stream of commands. The testbench top checks that each
    // one is refused while a command is unfinished and that no command is taken in its access
    // phase. The value written is the current one, so either outcome keeps the geometry.
    for (int n = 0; n < 40; n++) begin
      logic [31:0] unused;
      bit slverr;
      env.send(env.gen.random_legal());
      env.apb.transfer(1, McRegPicHeight, 128, 4'hF, unused, slverr);
    end
    env.wait_done();
    env.apb.check(McRegPicHeight, 128, "PIC_HEIGHT after writes under traffic");
  endtask

  // COUNTERS
  task check_counters(longint unsigned commands, longint unsigned blocks,
                      longint unsigned read_errors, longint unsigned held, string when);
    env.apb.check(McRegCntCommands, 32'(commands), {"CNT_COMMANDS ", when});
    env.apb.check(McRegCntBlocks, 32'(blocks), {"CNT_BLOCKS ", when});
    env.apb.check(McRegCntReadErrors, 32'(read_errors), {"CNT_READ_ERRORS ", when});
    env.apb.check(McRegCntOutHeld, 32'(held), {"CNT_OUT_HELD ", when});
  endtask

  function longint unsigned blocks_requested();
    longint unsigned total = 0;
    for (int p = 0; p < int'(NumPorts); p++) total += env.ports.requests[p];
    return total;
  endfunction

  function longint unsigned events_between(ref longint unsigned edges[$],
                                           input longint unsigned first, longint unsigned last);
    longint unsigned total = 0;
    foreach (edges[i]) if (edges[i] >= first && edges[i] <= last) total++;
    return total;
  endfunction

  // A read at clock n returns the events up to clock n - 2, and a clear at clock m loses the
  // events of clocks m - 1 and m
  task counter_timing();
    logic [31:0] value;
    longint unsigned cleared, read_at, expected;
    env.out.log_held = 1;
    for (int n = 0; n < 30; n++) env.send(env.gen.random_legal());
    env.wait_cycles(100);
    env.apb.write(McRegCntClear, 1);
    cleared = env.apb.access_edge;
    for (int n = 0; n < 12; n++) begin
      env.wait_cycles($urandom_range(30));
      env.apb.read(McRegCntOutHeld, value);
      read_at = env.apb.access_edge;
      expected = events_between(env.out.held_edges, cleared + 1, read_at - 2);
      if (value != expected)
        pdl_mc_log::error($sformatf("CNT_OUT_HELD read at clock %0d is %0d, expected %0d (clear at clock %0d)",
                                    read_at, value, expected, cleared));
      env.apb.read(McRegCntCommands, value);
      read_at = env.apb.access_edge;
      expected = events_between(env.cmd.accept_edges, cleared + 1, read_at - 2);
      if (value != expected)
        pdl_mc_log::error($sformatf("CNT_COMMANDS read at clock %0d is %0d, expected %0d (clear at clock %0d)",
                                    read_at, value, expected, cleared));
    end
    env.wait_done();
    env.out.log_held = 0;
  endtask

  task counters();
    longint unsigned commands0, blocks0, errors0, held0;
    logic [31:0] wait_before, wait_after;
    random_timing();
    setup(320, 192);
    for (int n = 0; n < 6; n++) env.model.add_error_block(n % 2, n % 3, 5 + n, 3 + n);
    for (int n = 0; n < 150; n++) begin
      env.send(n % 10 == 5 ? uni(2, 0, 8, 8, 0, 0, 0) : env.gen.random_legal());
      throttle();
    end
    env.wait_done();
    env.wait_cycles(4);
    check_counters(env.scoreboard.commands, blocks_requested(), env.ports.error_answers,
                   env.out.held_cycles, "after traffic");

    // Clear, then count again from zero
    env.apb.write(McRegCntClear, 1);
    check_counters(0, 0, 0, 0, "after the clear");
    env.apb.check(McRegCntFetchWait, 0, "CNT_FETCH_WAIT after the clear");
    commands0 = env.scoreboard.commands;
    blocks0 = blocks_requested();
    errors0 = env.ports.error_answers;
    held0 = env.out.held_cycles;
    for (int n = 0; n < 100; n++) begin
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
    env.wait_cycles(4);
    check_counters(env.scoreboard.commands - commands0, blocks_requested() - blocks0,
                   env.ports.error_answers - errors0, env.out.held_cycles - held0, "after the second run");
    env.model.clear_error_blocks();
    counter_timing();

    // A held block makes a pipe wait for at least most of the hold
    env.ports.set_ideal();
    env.out.ready_percent = 100;
    env.apb.read(McRegCntFetchWait, wait_before);
    env.ports.add_hold(0, env.ports.cycle + 20, 2000);
    env.ports.add_hold(NumPorts / 2, env.ports.cycle + 20, 2000);
    env.wait_cycles(25);
    env.send(uni(64, 64, 32, 32, 0, 5, 6));
    env.wait_done();
    env.apb.read(McRegCntFetchWait, wait_after);
    if (wait_after - wait_before < 1500)
      pdl_mc_log::error($sformatf("CNT_FETCH_WAIT rose by %0d over a hold of 2000 clocks",
                                  wait_after - wait_before));
  endtask

  // INTERRUPTS AND FAIL_ID
  // irq_o follows IRQ_STATUS and IRQ_ENABLE one clock late: after a write whose access
  // phase ends at edge n, the clock ending at n + 1 still shows the old level
  task check_irq_edge(bit old_level, bit new_level, string when);
    longint unsigned written = env.apb.access_edge;
    while (env.vif.edge_q < written + 1) env.wait_cycles(1);
    if (env.vif.irq_q !== old_level)
      pdl_mc_log::error($sformatf("irq_o %b in the clock after %s, expected %b", env.vif.irq_q, when, old_level));
    env.wait_cycles(1);
    if (env.vif.irq_q !== new_level)
      pdl_mc_log::error($sformatf("irq_o %b two clocks after %s, expected %b", env.vif.irq_q, when, new_level));
  endtask

  task check_irq(bit expected, string when);
    env.wait_cycles(2);
    if (env.vif.irq !== expected)
      pdl_mc_log::error($sformatf("irq_o %b %s, expected %b", env.vif.irq, when, expected));
  endtask

  task check_fail_id(string when);
    logic [31:0] expected = 0;
    if (env.scoreboard.fail_valid)
      expected = {21'h0, 2'(env.scoreboard.fail_status), 1'b1, 8'(env.scoreboard.fail_id)};
    env.apb.check(McRegFailId, expected, {"FAIL_ID ", when}, 32'h0000_0100);
    if (env.scoreboard.fail_valid) env.apb.check(McRegFailId, expected, {"FAIL_ID ", when});
  endtask

  task interrupts();
    logic [31:0] value, kept;
    pdl_mc_cmd_t cmd;
    env.ports.set_ideal();
    setup(256, 128);

    // Illegal command: CMD_ERR, FAIL_ID, no irq while disabled
    cmd = uni(2, 0, 8, 8, 0, 0, 0);
    env.send(cmd);
    env.wait_done();
    env.apb.check(McRegIrqStatus, 1, "IRQ_STATUS after an illegal command");
    check_fail_id("after an illegal command");
    check_irq(0, "with IRQ_ENABLE clear");
    env.apb.write(McRegIrqEnable, 2);
    check_irq(0, "with only READ_ERR enabled");
    env.apb.write(McRegIrqEnable, 1);
    check_irq_edge(0, 1, "enabling CMD_ERR");
    check_irq(1, "with CMD_ERR pending and enabled");

    // A second failure keeps the first record
    env.model.add_error_block(0, 0, 2, 2);
    env.send(uni(8, 8, 8, 8, 0, 0, 0));
    env.wait_done();
    env.apb.check(McRegIrqStatus, 3, "IRQ_STATUS after a read error");
    check_fail_id("after a second failure");
    env.apb.read(McRegFailId, kept);

    // Clearing CMD_ERR drops irq; READ_ERR still pending but not enabled
    env.apb.write(McRegIrqStatus, 1);
    check_irq_edge(1, 0, "clearing CMD_ERR");
    env.apb.check(McRegIrqStatus, 2, "IRQ_STATUS after clearing CMD_ERR");
    check_irq(0, "after clearing CMD_ERR");
    env.apb.write(McRegIrqEnable, 3);
    check_irq(1, "with READ_ERR pending and enabled");
    env.apb.write(McRegIrqStatus, 0);
    env.apb.check(McRegIrqStatus, 2, "IRQ_STATUS after writing zero");
    env.apb.write(McRegIrqStatus, 2);
    check_irq(0, "after clearing READ_ERR");

    // FAIL_ID: a write with bit 8 clear changes nothing, bit 8 set clears VALID only
    env.apb.write(McRegFailId, 32'h0000_06FF);
    env.apb.check(McRegFailId, kept, "FAIL_ID after a write with bit 8 clear");
    env.apb.write(McRegFailId, 32'h0000_0100);
    env.apb.check(McRegFailId, kept & ~32'h100, "FAIL_ID after clearing VALID");
    env.scoreboard.fail_valid = 0;

    // The next failure is recorded again: a read error
    env.send(uni(64, 64, 8, 8, 0, 0, 0));
    env.send(uni(8, 8, 16, 8, 0, 1, 1));
    env.send(uni(2, 0, 8, 8, 0, 0, 0));
    env.wait_done();
    check_fail_id("after a read error");
    env.apb.check(McRegIrqStatus, 3, "IRQ_STATUS after both errors");
    check_irq(1, "with both pending");
    env.apb.write(McRegIrqEnable, 0);
    check_irq(0, "with both disabled");
    env.model.clear_error_blocks();
    env.apb.write(McRegIrqStatus, 3);
    env.apb.read(McRegIrqStatus, value);
    if (value != 0) pdl_mc_log::error($sformatf("IRQ_STATUS 0x%0h after clearing both", value));
  endtask
endclass
