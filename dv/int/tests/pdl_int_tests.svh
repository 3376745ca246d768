class pdl_int_tests extends pdl_top_test;
  pdl_int_env          bench;
  pdl_int_port_monitor ports;
  pdl_int_engine       engine;

  localparam longint unsigned PictureClocks = 5_550_000;  // 333 MHz at 60 pictures per second

  function new(pdl_int_env bench);
    super.new(bench.store);
    this.bench = bench;
    ports = bench.ports;
    engine = bench.engines[0];
  endfunction

  // COMMON STEPS

  // Frame store and engines on one geometry, after a reset of both
  task start(pdl_geometry geometry);
    bring_up(geometry);
    foreach (bench.engines[e]) begin
      bench.engines[e].restart();
      bench.engines[e].configure(geometry.width, geometry.height, geometry.depth);
    end
  endtask

  // The engines' copy of a picture that the frame store is given
  function void give_picture(int unsigned slot, pdl_picture image);
    pdl_mc_picture copy = new(image.width, image.height, image.depth);
    for (int p = 0; p < 3; p++) copy.samples_of[p] = image.samples_of[p];
    foreach (bench.engines[e]) bench.engines[e].model.set_picture(slot, copy);
  endfunction

  // Every block the write port took for a slot must be the engines' copy
  function void compare_written(int unsigned slot);
    pdl_mc_picture copy = engine.model.pictures[slot];
    longint unsigned blocks = 0, wrong = 0;
    for (int plane = 0; plane < 3; plane++)
      for (int y = 0; y < int'(copy.plane_height[plane] / 4); y++)
        for (int x = 0; x < int'(copy.plane_width[plane] / 4); x++) begin
          if (!model.was_written(slot, plane, x, y)) continue;
          blocks++;
          if (model.last_written(slot, plane, x, y) !== copy.block(plane, x, y)) wrong++;
        end
    if (blocks == 0 || wrong != 0)
      pdl_log::error($sformatf("slot %0d: %0d of %0d written blocks differ from the engines' copy",
                               slot, wrong, blocks));
  endfunction

  function void forget(int unsigned slot);
    foreach (slots[i]) begin
      if (slots[i] == slot) begin
        slots.delete(i);
        return;
      end
    end
  endfunction

  // Rows of a slot from every context of a share, in random order of contexts
  function void queue_rows(int unsigned slot, pdl_geometry geometry, pdl_picture image,
                           int unsigned first, int unsigned last, int unsigned share,
                           int unsigned shares);
    int unsigned rows[$], contexts[$];
    all_rows(geometry, rows, first, last);
    for (int c = share; c < int'(NumCtx); c += shares) contexts.push_back(c);
    assign_rows(slot, geometry, image, contexts, rows, 1);
  endfunction

  task check_watermark(int unsigned slot, int unsigned rows);
    int unsigned value;
    host.watermark(slot, value);
    if (value != rows)
      pdl_log::error($sformatf("slot %0d: watermark %0d, %0d rows committed", slot, value, rows));
  endtask

  // Frame store counters since the last clear, against the port monitor
  task check_store_reads(longint unsigned requests);
    logic [31:0] value;
    host.counter(RegCntRdReqs, value);
    if (value != 32'(requests) || ports.sum(ports.requests, 0, NumPorts) != requests)
      pdl_log::error($sformatf("CNT_RD_REQS %0d and %0d requests seen at the ports, %0d expected",
                               value, ports.sum(ports.requests, 0, NumPorts), requests));
  endtask

  function string port_text(ref longint unsigned counts[]);
    string text = "";
    foreach (counts[p]) text = {text, $sformatf(" %0d", counts[p])};
    return text;
  endfunction

  // TRACE
  // The frame store's motion trace over a whole picture, or over a band of CTU rows of a
  // full-size picture, predicted by the engine. For a band only the reference rows that its
  // windows reach are written. A measured run has no output back-pressure and is held to the
  // band's share of a picture time.
  task trace_test(bit smooth, int unsigned width, int unsigned height, bit bd10,
                  int unsigned band_first = 0, int unsigned band_rows = 0, bit measure = 0);
    pdl_geometry geometry = new(64, width, height, bd10);
    pdl_int_trace trace;
    pdl_picture images[$];
    pdl_slot_view view;
    int unsigned slot_list[$];
    int unsigned written_rows, band_end, band_lines;
    logic [31:0] hits, misses, table_count, data_count;
    longint unsigned first_clock, clocks, share, bank_reads;
    real lookup_rate;
    string name;

    start(geometry);
    trace = new(width, height, 1, 2, smooth, engine.gen);
    trace.band_first = band_first;
    trace.band_rows = band_rows;
    if (!smooth) begin
      trace.uni_percent = 20;
      trace.explicit_percent = 30;
    end
    written_rows = band_rows == 0 ? geometry.height_ctus : trace.line_limit() / 64 + 1;

    // Reference pair
    slot_list = '{1, 2};
    images.push_back(picture("first", geometry, pdl_picture::ContentImage, "mandelbrot"));
    images.push_back(picture("second", geometry, pdl_picture::ContentImage, "testsrc2_noisy"));
    foreach (slot_list[i]) open_slot(slot_list[i], i == slot_list.size() - 1);
    foreach (slot_list[i])
      queue_rows(slot_list[i], geometry, images[i], 0, written_rows - 1, i, slot_list.size());
    wr.run();
    check_all();
    foreach (slot_list[i]) begin
      give_picture(slot_list[i], images[i]);
      compare_written(slot_list[i]);
      host.read_slot(slot_list[i], view);
      env.rd.table_bank[view.bank[0]] = 1;
    end
    env.rd.table_words = geometry.table_pages * PageWords;

    // Commands
    trace.build();
    if (trace.last_line > trace.line_limit())
      pdl_log::error($sformatf("trace reads luma line %0d, beyond its limit %0d", trace.last_line,
                               trace.line_limit()));
    band_end = band_rows == 0 ? height : (band_first + band_rows) * 64;
    if (band_end > height) band_end = height;
    band_lines = band_end - band_first * 64;
    pdl_log::info($sformatf("%s trace over luma lines %0d to %0d of %0dx%0d %0d-bit: %0d PUs of 16x16, %0d of 8x8, %0d block reads, vectors %0d to %0d quarter samples, reference rows 0 to %0d written",
                            smooth ? "smooth" : "independent", band_first * 64, band_end - 1,
                            width, height, geometry.depth, trace.blocks_16, trace.blocks_8,
                            trace.total, trace.vector_min, trace.vector_max, written_rows - 1));

    host.apb.write(RegCtrl, 1);
    host.apb.write(RegCntCtrl, 1);
    engine.clear_counters();
    ports.clear();
    env.rd.clear_bank_counts();
    bench.count_banks = 1;
    engine.out.ready_percent = measure ? 100 : 85;
    first_clock = pdl_mc_log::cycle;
    foreach (trace.commands[i]) engine.send(trace.commands[i]);
    engine.wait_done(40 * trace.total + 100_000);
    clocks = engine.scoreboard.last_beat_cycle - first_clock;
    env.wait_cycles(64);
    bench.count_banks = 0;

    // Reads and counters
    if (engine.blocks_expected != trace.total)
      pdl_log::error($sformatf("the engine's model reads %0d blocks, the trace %0d",
                               engine.blocks_expected, trace.total));
    check_store_reads(trace.total);
    host.counter(RegCntHits, hits);
    host.counter(RegCntMisses, misses);
    host.counter(RegCntTableReads, table_count);
    host.counter(RegCntDataReads, data_count);
    if (table_count != 32'(env.rd.table_reads) || data_count != 32'(env.rd.data_reads))
      pdl_log::error($sformatf("CNT_TABLE_READS %0d and CNT_DATA_READS %0d, bank ports saw %0d and %0d",
                               table_count, data_count, env.rd.table_reads, env.rd.data_reads));
    if (ports.sum(ports.error_answers, 0, NumPorts) != 0)
      pdl_log::error($sformatf("%0d error answers", ports.sum(ports.error_answers, 0, NumPorts)));
    engine.check_registers(0);
    bank_reads = env.rd.table_reads + env.rd.data_reads;
    lookup_rate = real'(longint'(hits) + longint'(misses)) / real'(clocks);
    pdl_log::info($sformatf("clocks with a request waiting, per port:%s", port_text(ports.held_clocks)));

    name = smooth ? "smooth" : "random";
    share = PictureClocks * band_lines / height;
    $display("TRACE %s %s %0dx%0d lines %0d-%0d: %0d commands, %0d luma samples, %0d clocks, %0.3f clocks per luma sample, %0.2f lookups per clock, bank word reads %0d (table %0d data %0d)",
             bench.build_name, name, width, height, band_first * 64, band_end - 1,
             trace.commands.size(), trace.luma_samples, clocks,
             real'(clocks) / real'(trace.luma_samples), lookup_rate, bank_reads,
             env.rd.table_reads, env.rd.data_reads);
    if (measure) begin
      $display("TARGET2 %s %0dx%0d %0d-bit band of %0d lines: %0d clocks, share %0d clocks (%0.1f%%), %0.2f lookups per clock, %0d bank word reads",
               bench.build_name, width, height, geometry.depth, band_lines, clocks, share,
               100.0 * real'(clocks) / real'(share), lookup_rate, bank_reads);
      if (clocks > share)
        pdl_log::error($sformatf("target 2 missed: the band took %0d clocks, its share is %0d",
                                 clocks, share));
    end
    release_all();
  endtask

  // WATERMARK
  // Commands over a picture of which only the first two CTU rows are committed. The engine
  // stops at the first read of a later row, and every command completes once the rest of the
  // picture is written.
  task watermark_test(int unsigned width, int unsigned height, bit bd10);
    pdl_geometry geometry = new(64, width, height, bd10);
    pdl_picture growing, complete;
    longint unsigned finished;

    start(geometry);
    growing = picture("growing", geometry, pdl_picture::ContentImage, "mandelbrot");
    complete = picture("complete", geometry, pdl_picture::ContentImage, "testsrc2_noisy");
    open_slot(3, 0);
    open_slot(4);
    queue_rows(3, geometry, growing, 0, 1, 0, 2);
    queue_rows(4, geometry, complete, 0, geometry.height_ctus - 1, 1, 2);
    wr.run();
    give_picture(3, growing);
    give_picture(4, complete);
    compare_written(4);
    check_watermark(3, 2);

    engine.clear_counters();
    ports.clear();
    engine.gen.slots = '{3, 4};
    engine.out.ready_percent = 80;
    repeat (400) engine.send(engine.gen.random_legal());
    env.wait_cycles(20_000);
    finished = engine.scoreboard.finished;
    if (ports.watermark_clocks[3] == 0)
      pdl_log::error("no read of the growing picture waited at its watermark");
    if (finished >= 400) pdl_log::error("every command finished before the rows were written");
    pdl_log::info($sformatf("%0d of 400 commands finished with rows 0 and 1 committed, reads held for %0d clocks",
                            finished, ports.watermark_clocks[3]));

    // The rest of the picture while the engine waits
    queue_rows(3, geometry, growing, 2, geometry.height_ctus - 1, 0, 1);
    wr.run();
    engine.wait_done(2_000_000);
    compare_written(3);
    check_all();
    engine.check_registers(0);
    if (ports.sum(ports.error_answers, 0, NumPorts) != 0)
      pdl_log::error($sformatf("%0d error answers", ports.sum(ports.error_answers, 0, NumPorts)));
    release_all();
  endtask

  // RELEASE WHILE HELD
  // A 64x64 bi-predicted command whose L0 window lies in rows not yet committed, and a uni
  // command of the same slot behind it, wait at the watermark when the slot is released.
  // Every one of their reads of that slot is then answered with an error, so every beat of
  // both is flagged and both end with status 1. A later command of the released slot gets
  // errors too, and the commands of the other picture are unaffected.
  task release_test(int unsigned width, int unsigned height, bit bd10);
    pdl_geometry geometry = new(64, width, height, bd10);
    pdl_picture growing, complete;
    pdl_mc_cmd_t early[$], held, behind, other, late;
    longint unsigned errors_expected = 0;
    logic [31:0] status;
    bit done;

    start(geometry);
    growing = picture("growing", geometry, pdl_picture::ContentImage, "mandelbrot");
    complete = picture("complete", geometry, pdl_picture::ContentImage, "testsrc2_noisy");
    open_slot(3, 0);
    open_slot(4);
    queue_rows(3, geometry, growing, 0, 1, 0, 2);
    queue_rows(4, geometry, complete, 0, geometry.height_ctus - 1, 1, 2);
    wr.run();
    give_picture(3, growing);
    give_picture(4, complete);
    check_watermark(3, 2);

    // Commands whose windows stay in the committed rows (luma lines 0 to 127)
    engine.clear_counters();
    ports.clear();
    engine.gen.slots = '{3, 4};
    engine.gen.far_percent = 0;
    engine.gen.mv_range = 32;
    for (int i = 0; i < 40; i++) begin
      int unsigned w, h;
      pdl_mc_cmd_t command;
      command = engine.gen.random_legal();
      engine.gen.random_shape(w, h, command.list[0].pred && command.list[1].pred);
      if (w > 16) w = 16;
      if (h > 16) h = 16;
      if (w * h < 64) begin
        w = 8;
        h = 8;
      end
      command.w = McSizeW'(w);
      command.h = McSizeW'(h);
      command.x = McPosW'(4 * $urandom_range((width - w) / 4, 0));
      command.y = McPosW'(16 + 4 * $urandom_range((64 - h) / 4, 0));
      early.push_back(command);
    end
    held = engine.gen.base(128, 256, 64, 64);
    engine.gen.set_mv(held, 0, 5, -3);
    engine.gen.set_mv(held, 1, -7, 9);
    held.list[0].slot = 3;
    held.list[1].slot = 4;
    behind = engine.gen.base(320, 160, 16, 16);
    engine.gen.set_mv(behind, 0, 2, 6);
    behind.list[0].slot = 3;
    other = engine.gen.base(64, 64, 16, 16);
    engine.gen.set_mv(other, 0, -9, 3);
    engine.gen.set_mv(other, 1, 14, -6);
    other.list[0].slot = 4;
    other.list[1].slot = 4;
    errors_expected += engine.expect_read_errors(held, 3);
    errors_expected += engine.expect_read_errors(behind, 3);
    foreach (early[i]) engine.send(early[i]);
    engine.send(held);
    engine.send(behind);
    engine.send(other);

    // Held at the watermark
    while (engine.scoreboard.finished < early.size()) env.wait_cycles(16);
    env.wait_cycles(3000);
    if (engine.scoreboard.finished != early.size())
      pdl_log::error($sformatf("%0d commands finished with the 64x64 command waiting for row 4",
                               engine.scoreboard.finished));
    if (ports.watermark_clocks[3] == 0)
      pdl_log::error("no read of slot 3 waited at its watermark before the release");
    if (ports.sum(ports.error_answers, 0, NumPorts) != 0)
      pdl_log::error("error answers before the release");

    irq_allowed[IrqReleased] = 1;
    irq_allowed[IrqRdErr] = 1;
    host.release_slot(3);
    ports.release_later(3);
    forget(3);
    engine.wait_done(200_000);

    // A new command of the released slot
    late = engine.gen.base(32, 32, 8, 8);
    engine.gen.set_mv(late, 0, 4, 4);
    late.list[0].slot = 3;
    errors_expected += engine.expect_read_errors(late, 3);
    engine.send(late);
    engine.wait_done(100_000);
    host.wait_free(3, 40_000, done);
    if (!done) pdl_log::error("slot 3 not FREE after its release");

    if (engine.scoreboard.read_error_commands != 3)
      pdl_log::error($sformatf("%0d commands ended with a read error, 3 expected",
                               engine.scoreboard.read_error_commands));
    if (bench.engine_error_answers(0) != errors_expected)
      pdl_log::error($sformatf("%0d error answers, %0d reads of the released slot",
                               bench.engine_error_answers(0), errors_expected));
    engine.check_registers(bench.engine_error_answers(0));
    host.irq_status(status);
    if (!status[IrqRdErr]) pdl_log::error($sformatf("IRQ_STATUS 0x%02h without RD_ERR", status));
    pdl_log::info($sformatf("%0d error answers, %0d flagged beats, reads held %0d clocks",
                            errors_expected, engine.scoreboard.flagged_beats,
                            ports.watermark_clocks[3]));
    check_all();
    release_all();
  endtask

  // RELEASE IN FLIGHT
  // A 64x64 bi-predicted command reads L0 from a finished picture and L1 from another. The
  // output is held, so the engine stops fetching part of the way through the PU, and the L0
  // slot is released there. The reads of L0 after the release are answered with errors, so
  // early beats leave unflagged and later ones flagged. Which reads fail is known only
  // afterwards, from the port monitor, so the beats are kept and compared at the end. Each
  // L0 block is read once, which makes that set exact.
  task release_in_flight_test(int unsigned width, int unsigned height, bit bd10);
    pdl_geometry geometry = new(64, width, height, bd10);
    pdl_picture first, second;
    pdl_mc_cmd_t large_pu, other, commands[$];
    pdl_rd_req_t reads[$];
    longint unsigned taken, accepted;
    int unsigned pipe_ports = pdl_mc_tb_build_pkg::NumPorts / 2;
    bit done;

    start(geometry);
    first = picture("first", geometry, pdl_picture::ContentImage, "mandelbrot");
    second = picture("second", geometry, pdl_picture::ContentImage, "testsrc2_noisy");
    open_slot(3, 0);
    open_slot(4);
    queue_rows(3, geometry, first, 0, geometry.height_ctus - 1, 0, 2);
    queue_rows(4, geometry, second, 0, geometry.height_ctus - 1, 1, 2);
    wr.run();
    check_all();
    give_picture(3, first);
    give_picture(4, second);

    engine.clear_counters();
    ports.clear();
    large_pu = engine.gen.base(128, 128, 64, 64);
    engine.gen.set_mv(large_pu, 0, 5, -3);
    engine.gen.set_mv(large_pu, 1, -7, 9);
    large_pu.list[0].slot = 3;
    large_pu.list[1].slot = 4;
    other = engine.gen.base(64, 64, 16, 16);
    engine.gen.set_mv(other, 0, -9, 3);
    engine.gen.set_mv(other, 1, 14, -6);
    other.list[0].slot = 4;
    other.list[1].slot = 4;
    commands = '{large_pu, other};
    engine.model.expect_reads(commands[0], 0, width, height, geometry.depth, reads);

    // Fetch stops when the output path is full
    engine.capture = 1;
    engine.out.hold_until = pdl_mc_log::cycle + 1_000_000;
    foreach (commands[i]) engine.send(commands[i]);
    do begin
      taken = ports.sum(ports.requests, 0, pipe_ports);
      env.wait_cycles(500);
    end while (ports.sum(ports.requests, 0, pipe_ports) != taken);
    accepted = ports.sum(ports.requests, 0, pipe_ports);
    if (accepted == 0 || accepted >= reads.size())
      pdl_log::error($sformatf("%0d of the %0d L0 reads taken at the release, which should fall inside the PU",
                               accepted, reads.size()));

    irq_allowed[IrqReleased] = 1;
    irq_allowed[IrqRdErr] = 1;
    host.release_slot(3);
    ports.release_later(3);
    forget(3);
    engine.out.hold_until = 0;
    while (engine.captured_commands() < commands.size()) env.wait_cycles(16);
    env.wait_cycles(64);
    engine.reads.resolve();

    // The failing reads, as the frame store answered them
    foreach (ports.error_log[i]) begin
      if (ports.error_log[i].slot != 3)
        pdl_log::error($sformatf("error answer for slot %0d", ports.error_log[i].slot));
      engine.model.add_error_block(ports.error_log[i].slot, ports.error_log[i].plane,
                                   ports.error_log[i].x, ports.error_log[i].y);
    end
    if (ports.error_log.size() == 0 || ports.error_log.size() > reads.size() - accepted)
      pdl_log::error($sformatf("%0d error answers with %0d of %0d L0 reads taken before the release",
                               ports.error_log.size(), accepted, reads.size()));
    engine.capture = 0;
    engine.check_captured(commands);
    engine.check_registers(bench.engine_error_answers(0));
    if (engine.scoreboard.read_error_commands != 1)
      pdl_log::error($sformatf("%0d commands ended with a read error, 1 expected",
                               engine.scoreboard.read_error_commands));
    pdl_log::info($sformatf("%0d of %0d L0 reads taken before the release, %0d error answers, %0d flagged beats",
                            accepted, reads.size(), ports.error_log.size(),
                            engine.scoreboard.flagged_beats));
    host.wait_free(3, 40_000, done);
    if (!done) pdl_log::error("slot 3 not FREE after its release");
    check_all();
    release_all();
  endtask

  // TWO ENGINES
  // Engine 0 reads a picture that the write port is still writing and waits at its
  // watermark, while engine 1 completes its commands on a finished picture. Engine 0
  // completes once the row it waits for is committed.
  task two_engines_test(int unsigned width, int unsigned height);
    pdl_geometry geometry = new(64, width, height, 0);
    pdl_picture growing, complete;
    pdl_int_engine first, second;
    pdl_mc_cmd_t held;
    longint unsigned first_finished;
    bit writing;

    if (bench.engines.size() != 2) begin
      pdl_log::error($sformatf("%0d engines built, two needed", bench.engines.size()));
      return;
    end
    first = bench.engines[0];
    second = bench.engines[1];
    start(geometry);
    growing = picture("growing", geometry, pdl_picture::ContentImage, "mandelbrot");
    complete = picture("complete", geometry, pdl_picture::ContentImage, "testsrc2_noisy");
    open_slot(3, 0);
    open_slot(4);
    queue_rows(3, geometry, growing, 0, 1, 0, 2);
    queue_rows(4, geometry, complete, 0, geometry.height_ctus - 1, 1, 2);
    wr.run();
    give_picture(3, growing);
    give_picture(4, complete);
    foreach (bench.engines[e]) bench.engines[e].clear_counters();
    ports.clear();

    // Engine 0: commands in the committed rows, one that needs CTU row 4, and more behind it
    first.gen.slots = '{3};
    first.gen.far_percent = 0;
    first.gen.mv_range = 32;
    repeat (20) begin
      pdl_mc_cmd_t command = first.gen.base(4 * $urandom_range((width - 16) / 4, 0),
                                            16 + 4 * $urandom_range(12, 0), 16, 16);
      first.gen.set_mv(command, 0, int'($urandom_range(64, 0)) - 32,
                       int'($urandom_range(64, 0)) - 32);
      command.list[0].slot = 3;
      first.send(command);
    end
    held = first.gen.base(200, 272, 16, 16);
    first.gen.set_mv(held, 0, 3, 2);
    held.list[0].slot = 3;
    first.send(held);
    repeat (100) first.send(first.gen.random_legal());

    // Engine 1: random commands on the finished picture, rows 2 and 3 written meanwhile
    second.gen.slots = '{4};
    repeat (400) second.send(second.gen.random_legal());
    queue_rows(3, geometry, growing, 2, 3, 0, 2);
    writing = 1;
    fork
      begin
        wr.run();
        writing = 0;
      end
    join_none
    second.wait_done(2_000_000);
    while (writing) env.wait_cycles(16);
    env.wait_cycles(2000);
    first_finished = first.scoreboard.finished;
    if (first_finished > 20)
      pdl_log::error($sformatf("engine 0 finished %0d commands with row 4 not written",
                               first_finished));
    if (ports.watermark_clocks[3] == 0)
      pdl_log::error("no read of engine 0 waited at the watermark");
    check_watermark(3, 4);
    pdl_log::info($sformatf("engine 1 finished %0d commands while engine 0 waited after %0d, reads held %0d clocks",
                            second.scoreboard.finished, first_finished,
                            ports.watermark_clocks[3]));

    // The last rows
    queue_rows(3, geometry, growing, 4, geometry.height_ctus - 1, 0, 1);
    wr.run();
    first.wait_done(2_000_000);
    compare_written(3);
    compare_written(4);
    check_all();
    foreach (bench.engines[e]) bench.engines[e].check_registers(bench.engine_error_answers(e));
    if (ports.sum(ports.error_answers, 0, NumPorts) != 0)
      pdl_log::error($sformatf("%0d error answers", ports.sum(ports.error_answers, 0, NumPorts)));
    release_all();
  endtask

  virtual task run();
    bit large_build = pdl_tb_build_pkg::BuildName == "large";
    case (env.test_name)
      "int_trace_smooth": trace_test(1, 640, 360, large_build);
      "int_trace_random": trace_test(0, 640, 360, large_build);
      "int_watermark": watermark_test(640, 360, large_build);
      "int_release": release_test(640, 360, large_build);
      "int_release_in_flight": release_in_flight_test(640, 360, large_build);
      "int_two_engines": two_engines_test(640, 360);
      "int_trace_full":
      trace_test(1, large_build ? 3840 : 1920, large_build ? 2160 : 1080, large_build, 1, 4, 1);
      default: pdl_log::error($sformatf("unknown test %s", env.test_name));
    endcase
  endtask
endclass
