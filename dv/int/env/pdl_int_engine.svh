// One motion-compensation engine with the engine testbench's own checkers: its reference
// model reads the pictures that the frame store was given.
class pdl_int_engine;
  int unsigned           index;
  int unsigned           first_port;  // of the frame store
  virtual pdl_mc_tb_if   vif;
  virtual pdl_mc_port_if port_vif;

  pdl_mc_ref_model    model;
  pdl_mc_read_checker reads;
  pdl_mc_apb_driver   apb;
  pdl_mc_scoreboard   scoreboard;
  pdl_mc_cmd_driver   cmd;
  pdl_mc_out_monitor  out;
  pdl_mc_cmd_gen      gen;

  // BEATS KEPT FOR A LATER CHECK
  // Where the set of failing reads is known only afterwards, the beats are kept here and
  // compared once the model has been told which reads failed.
  bit               capture = 0;
  pdl_mc_exp_beat_t captured[$];

  // EXPECTED COUNTS SINCE THE LAST COUNTER CLEAR
  longint unsigned commands_sent = 0;
  longint unsigned blocks_expected = 0;

  function new(int unsigned index, int unsigned first_port, virtual pdl_mc_tb_if vif,
               virtual pdl_mc_port_if port_vif);
    this.index = index;
    this.first_port = first_port;
    this.vif = vif;
    this.port_vif = port_vif;
    model = new();
    reads = new(port_vif, model);
    apb = new(vif);
    scoreboard = new(model, reads);
    cmd = new(vif, scoreboard);
    out = new(vif, scoreboard);
    gen = new(pdl_mc_tb_build_pkg::Cfg.MaxWidth, pdl_mc_tb_build_pkg::Cfg.MaxHeight);
  endfunction

  function void idle();
    apb.idle();
    cmd.idle();
    out.idle();
  endfunction

  // Called on every falling edge
  function void step();
    reads.step();
    if (!vif.rst_n) return;
    cmd.step();
    if (!capture) begin
      out.step();
      return;
    end
    if (vif.out_fire_q) captured.push_back(beat_from10(vif.out_q));
    vif.out_ready = pdl_mc_log::cycle >= out.hold_until && $urandom_range(99) < out.ready_percent;
  endfunction

  function int unsigned captured_commands();
    int unsigned count = 0;
    foreach (captured[i]) if (captured[i].last) count++;
    return count;
  endfunction

  // Compares the kept beats with the model's, which then replace the scoreboard's
  // expectations taken at acceptance
  function void check_captured(pdl_mc_cmd_t commands[$]);
    pdl_mc_exp_beat_t wanted[$];
    int unsigned wrong = 0;
    foreach (commands[i])
      model.expect_beats(commands[i], scoreboard.pic_width, scoreboard.pic_height,
                         scoreboard.bit_depth, wanted);
    if (wanted.size() != captured.size())
      pdl_log::error($sformatf("engine %0d: %0d beats kept, the model gives %0d", index,
                               captured.size(), wanted.size()));
    foreach (wanted[i]) begin
      if (i >= captured.size()) break;
      if (beats_equal(captured[i], wanted[i])) begin
        if (wanted[i].err) scoreboard.flagged_beats++;
        scoreboard.samples_checked += wanted[i].count;
      end else begin
        wrong++;
        if (wrong <= 12)
          pdl_log::error($sformatf("engine %0d beat %0d\n    seen     %s\n    expected %s", index, i,
                                   beat_string(captured[i]), beat_string(wanted[i])));
      end
      if (!wanted[i].last) continue;
      scoreboard.finished++;
      if (wanted[i].status == McReadErr) begin
        scoreboard.read_err = 1;
        scoreboard.read_error_commands++;
      end
      if (wanted[i].status != McDone && !scoreboard.fail_valid) begin
        scoreboard.fail_valid = 1;
        scoreboard.fail_id = wanted[i].id;
        scoreboard.fail_status = wanted[i].status;
      end
    end
    if (wrong > 12) pdl_log::errors += wrong - 12;
    scoreboard.beats += captured.size();
    scoreboard.expected.delete();
    scoreboard.accept_cycles.delete();
    scoreboard.first_pending = 1;
    captured.delete();
  endfunction

  // The engine and the frame store share their reset
  function void restart();
    cmd.flush();
    out.idle();
    scoreboard.restart();
    reads.restart();
  endfunction

  task configure(int unsigned width, int unsigned height, int unsigned depth);
    logic [31:0] value;
    apb.check(McRegId, McIdValue, "ID");
    apb.write(McRegPicWidth, width);
    apb.write(McRegPicHeight, height);
    apb.write(McRegBitDepth, depth);
    scoreboard.pic_width = width;
    scoreboard.pic_height = height;
    scoreboard.bit_depth = depth;
    gen.pic_width = width;
    gen.pic_height = height;
    apb.write(McRegCtrl, 1);
  endtask

  task clear_counters();
    apb.write(McRegCntClear, 1);
    commands_sent = 0;
    blocks_expected = 0;
  endtask

  function void send(pdl_mc_cmd_t command);
    commands_sent++;
    if (model.legal(command, scoreboard.pic_width, scoreboard.pic_height, scoreboard.bit_depth))
      blocks_expected += model.read_count(command, scoreboard.pic_width, scoreboard.pic_height,
                                          scoreboard.bit_depth);
    cmd.push(command);
  endfunction

  // Every read of the command from the given slot answers with an error
  function longint unsigned expect_read_errors(pdl_mc_cmd_t command, int unsigned slot);
    pdl_rd_req_t blocks[$];
    longint unsigned count = 0;
    for (int list = 0; list < 2; list++) begin
      if (!command.list[list].pred || command.list[list].slot != slot) continue;
      blocks.delete();
      model.expect_reads(command, list, scoreboard.pic_width, scoreboard.pic_height,
                         scoreboard.bit_depth, blocks);
      foreach (blocks[i])
        model.add_error_block(blocks[i].slot, blocks[i].plane, blocks[i].x, blocks[i].y);
      count += blocks.size();
    end
    return count;
  endfunction

  function bit drained();
    return !cmd.busy() && !vif.cmd_valid && scoreboard.idle();
  endfunction

  function longint unsigned outstanding_beats();
    return scoreboard.expected.size();
  endfunction

  task wait_done(longint unsigned timeout);
    longint unsigned start = pdl_log::cycle;
    while (!drained()) begin
      @(negedge vif.clk_i);
      if (pdl_log::cycle - start > timeout) begin
        pdl_log::error($sformatf("engine %0d: %0d commands queued and %0d beats outstanding after %0d clocks",
                                 index, cmd.queue.size(), scoreboard.expected.size(), timeout));
        return;
      end
    end
    @(negedge vif.clk_i);
    reads.resolve();
  endtask

  // Counters, interrupt status and FAIL_ID against the scoreboard and the port monitor
  task check_registers(longint unsigned error_answers);
    logic [31:0] value;
    apb.read(McRegCntCommands, value);
    if (value != 32'(commands_sent))
      pdl_log::error($sformatf("engine %0d: CNT_COMMANDS %0d, %0d commands sent", index, value,
                               commands_sent));
    apb.read(McRegCntBlocks, value);
    if (value != 32'(blocks_expected))
      pdl_log::error($sformatf("engine %0d: CNT_BLOCKS %0d, the model reads %0d blocks", index,
                               value, blocks_expected));
    apb.read(McRegCntReadErrors, value);
    if (value != 32'(error_answers))
      pdl_log::error($sformatf("engine %0d: CNT_READ_ERRORS %0d, its ports answered %0d errors",
                               index, value, error_answers));
    apb.read(McRegIrqStatus, value);  // CMD_ERR in bit 0, READ_ERR in bit 1
    if (value[0] != scoreboard.cmd_err || value[1] != scoreboard.read_err)
      pdl_log::error($sformatf("engine %0d: IRQ_STATUS 0x%0h, expected command error %0b read error %0b",
                               index, value, scoreboard.cmd_err, scoreboard.read_err));
    apb.read(McRegFailId, value);
    if (value[8] != scoreboard.fail_valid ||
        (scoreboard.fail_valid && (value[7:0] != 8'(scoreboard.fail_id) ||
                                   value[10:9] != 2'(scoreboard.fail_status))))
      pdl_log::error($sformatf("engine %0d: FAIL_ID 0x%0h, expected valid %0b id %0d status %0d",
                               index, value, scoreboard.fail_valid, scoreboard.fail_id,
                               scoreboard.fail_status));
  endtask

  function void close();
    if (scoreboard.expected.size() != 0)
      pdl_log::error($sformatf("engine %0d: %0d expected beats never left", index,
                               scoreboard.expected.size()));
    if (model.range_errors != 0 || model.usage_errors != 0)
      pdl_log::error($sformatf("engine %0d: reference model: %0d range errors, %0d usage errors",
                               index, model.range_errors, model.usage_errors));
    pdl_log::info($sformatf("engine %0d: %s, %0d block reads of %0d commands checked in order",
                            index, scoreboard.summary(), reads.blocks_checked,
                            reads.commands_checked));
  endfunction
endclass
