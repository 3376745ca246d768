package pdl_top_tests_pkg;
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;
  import pdl_ref_pkg::*;
  import pdl_env_pkg::*;

  typedef class pdl_cov_tests;
  typedef class pdl_edge_tests;
  typedef class pdl_bsch_tests;

  class pdl_top_test;
    pdl_env        env;
    pdl_host       host;
    pdl_ref_model  model;
    pdl_scoreboard scoreboard;
    pdl_wr_driver  wr;
    string         content_dir;
    int unsigned   wake_latency;
    int unsigned   slots[$];
    logic [31:0]   irq_required;
    logic [31:0]   irq_allowed;
    int unsigned   drain_timeout;
    longint unsigned bank_writes_base;  // bank writes before the last reset

    function new(pdl_env env);
      this.env = env;
      host = env.host;
      model = env.model;
      scoreboard = env.scoreboard;
      wr = env.wr;
      if (!$value$plusargs("content=%s", content_dir)) content_dir = "build/vtop/content";
      wake_latency = 4096;
      irq_required = '0;
      irq_allowed = '0;
      drain_timeout = 200_000;
      bank_writes_base = 0;
    endfunction

    // COMMON STEPS

    task bring_up(pdl_geometry geometry, bit do_reset = 1);
      logic [31:0] id, status;
      if (do_reset) env.reset($urandom_range(16, 4));
      host.apb.read(RegId, id);
      if (id != 32'h5044_4C01) pdl_log::error($sformatf("ID 0x%08h", id));
      host.irq_status(status);
      if (status != 0) pdl_log::error($sformatf("IRQ_STATUS 0x%02h after reset", status));
      host.configure(geometry);
      host.check_geometry(geometry);
      host.set_power(wake_latency, 128);
      host.irq_status(status);
      if (status != 0) pdl_log::error($sformatf("IRQ_STATUS 0x%02h after configuration", status));
      model.set_geometry(geometry.ctu, geometry.width, geometry.height, geometry.bd10);
      if (model.table_pages() != geometry.table_pages)
        pdl_log::error($sformatf("model table pages %0d, testbench %0d", model.table_pages(),
                                 geometry.table_pages));
    endtask

    function pdl_picture picture(string name, pdl_geometry geometry,
                                 pdl_picture::content_e content, string source = "");
      pdl_picture result = new(name, geometry.width, geometry.height, geometry.depth, content);
      if (content == pdl_picture::ContentImage)
        void'(result.load($sformatf("%s/%s_%0d.yuv", content_dir, source, geometry.depth),
                          Cfg.MaxWidth, Cfg.MaxHeight));
      return result;
    endfunction

    // Allocation leaves the wake latency before the first beat unless told not to
    task open_slot(int unsigned slot, bit wait_wake = 1);
      host.allocate(slot);
      model.allocate(slot);
      slots.push_back(slot);
      if (wait_wake) env.wait_cycles(wake_latency + 8);
    endtask

    function void assign_rows(int unsigned slot, pdl_geometry geometry, pdl_picture content,
                              int unsigned contexts[$], int unsigned rows[$], bit random_ctx);
      foreach (rows[i]) begin
        pdl_row_job job = new(slot, rows[i], geometry, content);
        int unsigned ctx = random_ctx ? contexts[$urandom_range(contexts.size() - 1, 0)] :
                                        contexts[i % contexts.size()];
        wr.add_job(ctx, job);
      end
    endfunction

    function void all_rows(pdl_geometry geometry, ref int unsigned rows[$], input int first = 0,
                           input int last = -1);
      rows.delete();
      if (last < 0) last = geometry.height_ctus - 1;
      for (int r = first; r <= last; r++) rows.push_back(r);
    endfunction

    function void all_contexts(ref int unsigned contexts[$]);
      contexts.delete();
      for (int c = 0; c < int'(NumCtx); c++) contexts.push_back(c);
    endfunction

    // Waits for the watermarks, then checks layout, ownership, flags and counters
    task check_all();
      pdl_slot_view views[int unsigned];
      pdl_slot_view view;
      logic [31:0] value;
      longint unsigned bank_writes = 0;
      foreach (slots[i]) scoreboard.wait_watermark(slots[i], drain_timeout);
      env.wait_cycles(64);
      foreach (slots[i]) begin
        scoreboard.check_slot(slots[i], view);
        views[slots[i]] = view;
      end
      scoreboard.check_ownership(views);
      pdl_log::info($sformatf("%0d committed rows, %0d words checked against the model",
                              scoreboard.rows_checked, scoreboard.words_checked));
      scoreboard.check_errors(irq_required, irq_allowed);
      host.counter(RegCntWrBeats, value);
      if (value != 32'(wr.accepted))
        pdl_log::error($sformatf("CNT_WR_BEATS %0d, %0d beats accepted", value, wr.accepted));
      foreach (env.banks[b]) bank_writes += env.banks[b].writes_total;
      bank_writes -= bank_writes_base;
      host.counter(RegCntWordWrites, value);
      if (value != 32'(bank_writes))
        pdl_log::error($sformatf("CNT_WORD_WRITES %0d, %0d bank writes seen", value, bank_writes));
      host.counter(RegCntLateWakes, value);
      if (!irq_allowed[IrqLateWake] && value != 0)
        pdl_log::error($sformatf("CNT_LATE_WAKES %0d with every bank woken in time", value));
    endtask

    // Releases every slot and checks that all banks go back unpowered
    task release_all();
      bit done;
      int unsigned state;
      logic [31:0] released;
      foreach (slots[i]) begin
        host.release_slot(slots[i]);
        model.release_slot(slots[i]);
      end
      foreach (slots[i]) begin
        host.wait_free(slots[i], 40_000, done);
        if (!done) pdl_log::error($sformatf("slot %0d not FREE after release", slots[i]));
      end
      host.apb.read(RegReleased, released);
      foreach (slots[i])
        if (!released[slots[i]])
          pdl_log::error($sformatf("RELEASED 0x%04h misses slot %0d", released, slots[i]));
      env.wait_cycles(200);
      foreach (env.banks[b]) begin
        if (env.banks[b].req_seen || env.banks[b].ack)
          pdl_log::error($sformatf("bank %0d still powered after every slot was released", b));
      end
      slots.delete();
    endtask

    // TESTS

    // One picture from all contexts, rows spread round robin or at random
    task picture_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10,
                      pdl_picture::content_e content, string source, bit random_rows,
                      bit junk = 0);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      bring_up(geometry);
      image = picture("picture", geometry, content, source);
      image.upper_junk = junk;
      open_slot(3);
      all_rows(geometry, rows);
      if (random_rows) rows.shuffle();
      all_contexts(contexts);
      assign_rows(3, geometry, image, contexts, rows, random_rows);
      wr.run();
      check_all();
      release_all();
    endtask

    // Page and bank boundaries inside the last block of a row, one context
    task straddle_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      pdl_picture planned;
      pdl_planner planner;
      int unsigned rows[$], contexts[$];
      longint unsigned start, page_end;
      bring_up(geometry);
      planned = picture("planned", geometry, pdl_picture::ContentPlanned);
      planner = new(geometry);
      start = longint'(geometry.table_pages) * PageBits;
      page_end = (start + PageBits + longint'(geometry.stream_length()) * geometry.depth * 17 / 2) /
          PageBits * PageBits;
      planner.boundaries.push_back(page_end);
      planner.boundaries.push_back(longint'(bank_pages(Cfg)) * PageBits);
      if (!planner.plan(planned, start)) pdl_log::error("planner missed a boundary");
      foreach (planner.straddle_rows[i])
        pdl_log::info($sformatf("boundary at bit %0d planned in the last block of row %0d",
                                planner.boundaries[i], planner.straddle_rows[i]));
      if (planner.end_position <= longint'(bank_pages(Cfg)) * PageBits)
        pdl_log::error("planned picture does not reach the second bank");
      open_slot(2);
      all_rows(geometry, rows);
      contexts.push_back(NumCtx - 1);
      assign_rows(2, geometry, planned, contexts, rows, 0);
      wr.gap_percent = 2;
      wr.run();
      check_all();
      if (model.chain_len_used(2) < 2) pdl_log::error("the picture did not reach its second bank");

      // The trailer of each planned row ends a full-range block that began before the boundary
      foreach (planner.straddle_rows[i]) begin
        int unsigned row = planner.straddle_rows[i];
        logic [31:0] row_end = model.get_word(2, 0, row * geometry.row_words +
                                              geometry.row_words - 1) & 32'hFFFF_FFFF;
        if (!(row_end > planner.boundaries[i] &&
              row_end - 17 * geometry.depth < planner.boundaries[i]))
          pdl_log::error($sformatf("row %0d ends at bit %0d, its last block misses bit %0d", row,
                                   row_end, planner.boundaries[i]));
      end
      release_all();
    endtask

    // Each context alternates between the rows of two pictures
    task alternate_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_picture first, second;
      pdl_row_job job;
      bring_up(geometry);
      first = picture("first", geometry, pdl_picture::ContentRandom);
      second = picture("second", geometry, pdl_picture::ContentMixed);
      open_slot(4, 0);
      open_slot(11);
      for (int unsigned row = 0; row < geometry.height_ctus; row++) begin
        int unsigned ctx = row % 2;
        job = new(ctx == 0 ? 4 : 11, row, geometry, ctx == 0 ? first : second);
        wr.add_job(ctx, job);
        job = new(ctx == 0 ? 11 : 4, row, geometry, ctx == 0 ? second : first);
        wr.add_job(ctx, job);
      end
      wr.run();
      check_all();
      release_all();
    endtask

    // The second half of the rows is committed before the first, which goes in reverse
    task out_of_order_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_picture image;
      int unsigned rows[$], contexts[$], half, mark;
      bring_up(geometry);
      image = picture("picture", geometry, pdl_picture::ContentImage, "mandelbrot");
      open_slot(6);
      half = geometry.height_ctus / 2;

      all_rows(geometry, rows, half);
      contexts.push_back(1);
      contexts.push_back(NumCtx - 1);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(6, drain_timeout);
      env.wait_cycles(2000);
      host.watermark(6, mark);
      if (mark != 0 || model.watermark(6) != 0)
        pdl_log::error($sformatf("watermark %0d (model %0d) with row 0 uncommitted", mark,
                                 model.watermark(6)));

      all_rows(geometry, rows, 1, half - 1);
      rows.reverse();
      contexts.delete();
      contexts.push_back(0);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      env.wait_cycles(2000);
      host.watermark(6, mark);
      if (mark != 0) pdl_log::error($sformatf("watermark %0d with row 0 uncommitted", mark));

      rows.delete();
      rows.push_back(0);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      check_all();
      if (model.watermark(6) != geometry.height_ctus) pdl_log::error("picture not complete");
      release_all();
    endtask

    // Two pictures written at once, half of the contexts on each
    task two_pictures_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_picture first, second;
      int unsigned rows[$], low[$], high[$];
      bring_up(geometry);
      first = picture("first", geometry, pdl_picture::ContentImage, "testsrc2");
      second = picture("second", geometry, pdl_picture::ContentImage, "mandelbrot");
      open_slot(0, 0);
      open_slot(15);
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (c < int'(NumCtx) / 2) low.push_back(c);
        else high.push_back(c);
      end
      all_rows(geometry, rows);
      assign_rows(0, geometry, first, low, rows, 1);
      rows.shuffle();
      assign_rows(15, geometry, second, high, rows, 0);
      wr.run();
      check_all();
      release_all();
    endtask

    // A directed beat with the result the model must give it
    task send(int unsigned ctx, int unsigned slot, int unsigned plane, int unsigned x,
              int unsigned y, bit commit, pdl_picture::content_e content, int expected);
      pdl_wr_beat_t beat = '0;
      pdl_picture noise = new("noise", 8, 8, model.bit_depth, content);
      beat.commit = commit;
      beat.ctx = CtxW'(ctx);
      beat.slot = SlotW'(slot);
      beat.plane = pdl_plane_e'(plane);
      beat.x = BlkXW'(x);
      beat.y = BlkYW'(y);
      beat.samples = noise.block_with_range($urandom_range(model.bit_depth, 0));
      wr.send(beat, expected);
    endtask

    // Order and slot errors, the first one in ERR_INFO, and APB errors
    task errors_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture image;
      int unsigned positions[$], contexts[$], rows[$];
      int unsigned plane, x, y;
      logic [31:0] value, status;
      int err_order = pdl_ref_model::BeatOrderErr;
      int err_slot = pdl_ref_model::BeatSlotErr;
      int ok = pdl_ref_model::BeatOk;
      bring_up(geometry);
      image = picture("picture", geometry, pdl_picture::ContentRandom);
      open_slot(5);
      @(negedge env.sys.clk_i);

      // Slot errors first, so ERR_INFO keeps one
      send(2, 9, 0, 0, 4, 0, pdl_picture::ContentRandom, err_slot);
      send(1, 9, 0, 0, 0, 1, pdl_picture::ContentRandom, err_slot);

      // Context 0: row 0 with a skipped block, an early commit and a stray commit
      geometry.row_positions(0, positions);
      foreach (positions[i]) begin
        plane = positions[i] >> 20;
        x = (positions[i] >> 10) & 10'h3FF;
        y = positions[i] & 10'h3FF;
        if (i == 5) begin
          send(0, 5, plane, x + 1, y, 0, pdl_picture::ContentRandom, err_order);
          send(0, 5, positions[i+1] >> 20, (positions[i+1] >> 10) & 10'h3FF,
               positions[i+1] & 10'h3FF, 0, pdl_picture::ContentRandom, err_order);
        end
        if (i == 30) send(0, 5, 0, 0, 0, 1, pdl_picture::ContentRandom, err_order);
        if (i == 31) send(0, 6, plane, x, y, 0, pdl_picture::ContentRandom, err_slot);
        if (i == 40) send(1, 5, plane, x, y, 0, pdl_picture::ContentRandom, err_order);
        if (i == 41) send(2, 5, 0, 0, 0, 1, pdl_picture::ContentRandom, err_order);
        wr.send(beat_at(0, 5, plane, x, y, image), ok);
      end
      send(0, 5, 0, 0, 1, 1, pdl_picture::ContentRandom, err_order);
      send(0, 5, 0, 0, 0, 1, pdl_picture::ContentRandom, ok);

      // Row start for a committed row, and a start that is not a row start
      send(3, 5, 0, 0, 0, 0, pdl_picture::ContentRandom, err_order);
      send(3, 5, 0, 1, 4, 0, pdl_picture::ContentRandom, err_order);
      send(3, 5, 1, 0, 2, 0, pdl_picture::ContentRandom, err_order);

      // The rest of the picture, which the dropped beats must not disturb
      all_rows(geometry, rows, 1);
      all_contexts(contexts);
      assign_rows(5, geometry, image, contexts, rows, 1);
      wr.run();
      check_all();

      // APB errors leave the state alone
      host.allocate(5, 1);
      host.release_slot(12, 1);
      host.apb.write(RegSeqCfg, 32'h0000_0002, 1);
      host.check_geometry(geometry);
      host.apb.read(12'h0F0, value, 1);
      host.apb.write(12'h0F4, 32'hFFFF_FFFF, 1);

      host.apb.read(12'h002, value, 1);

      // Clearing every error bit rearms the error record for the next error
      host.clear_irq(32'h0000_007E);
      host.irq_status(status);
      if ((status & 32'h7E) != 0)
        pdl_log::error($sformatf("IRQ_STATUS 0x%02h after clear", status));
      send(1, 13, 1, 3, 7, 0, pdl_picture::ContentRandom, err_slot);
      env.wait_cycles(16);
      host.apb.read(RegErrInfo, value);
      host.apb.read(RegErrPos, status);
      if (value[3:0] != IrqWrSlotErr + 1 || value[11:8] != 13 || value[18:16] != 1 ||
          value[21:20] != 1 || status[9:0] != 3 || status[25:16] != 7)
        pdl_log::error($sformatf("ERR_INFO 0x%08h ERR_POS 0x%08h after a rearm, expected slot 13 context 1 Cb x 3 y 7",
                                 value, status));
      release_all();

      // CTU code 3 is refused even with every slot free
      host.apb.write(RegSeqCfg, 32'h0000_0003, 1);
      host.check_geometry(geometry);
    endtask

    function pdl_wr_beat_t beat_at(int unsigned ctx, int unsigned slot, int unsigned plane,
                                   int unsigned x, int unsigned y, pdl_picture image);
      pdl_wr_beat_t beat = '0;
      beat.ctx = CtxW'(ctx);
      beat.slot = SlotW'(slot);
      beat.plane = pdl_plane_e'(plane);
      beat.x = BlkXW'(x);
      beat.y = BlkYW'(y);
      beat.samples = image.block(plane, x, y);
      return beat;
    endfunction

    // Beats from allocation on, at full rate, with blocks bigger than a bank
    // takes in a clock, so the write port must push back
    task backpressure_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      bring_up(geometry);
      image = picture("picture", geometry, pdl_picture::ContentFull);
      irq_allowed[IrqLateWake] = 1;
      open_slot(7, 0);
      @(negedge env.sys.clk_i);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(7, geometry, image, contexts, rows, 1);
      wr.gap_percent = 0;
      wr.run();
      if (wr.stall_cycles == 0) pdl_log::error("the write port never held a beat");
      check_all();
      release_all();
    endtask

    // Reset in the middle of a picture, a beat in the first clock after it,
    // then the same slot written again from scratch
    task reset_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_picture first, second;
      int unsigned rows[$], contexts[$], total, state;
      logic [31:0] value, position;
      bit stopped;
      bring_up(geometry);
      first = picture("first", geometry, pdl_picture::ContentImage, "mandelbrot");
      second = picture("second", geometry, pdl_picture::ContentImage, "testsrc2");
      open_slot(8);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(8, geometry, first, contexts, rows, 1);
      total = geometry.stream_length() * geometry.height_ctus;
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none
      while (wr.accepted < total / 3) @(negedge env.sys.clk_i);

      // Reset with beats, page takes and bank writes in flight
      wr.abort = 1;
      env.reset($urandom_range(16, 2));
      while (!stopped) @(negedge env.sys.clk_i);
      wr.flush();
      wr.abort = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      slots.delete();
      env.new_model();
      model = env.model;

      // The beat is presented in the first clock after reset, when the port must not take it
      send(2, 0, 0, 0, 0, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatSlotErr);
      host.apb.read(RegSlotState, value);
      if (value != 0) pdl_log::error($sformatf("SLOT_STATE 0x%08h after reset", value));
      host.wait_irq(1 << IrqWrSlotErr, 256, value);
      if (value != (1 << IrqWrSlotErr))
        pdl_log::error($sformatf("IRQ_STATUS 0x%02h after a beat for a free slot", value));
      host.apb.read(RegErrInfo, value);
      host.apb.read(RegErrPos, position);
      if (value[3:0] != IrqWrSlotErr + 1 || value[11:8] != 0 || value[18:16] != 2 ||
          position != 0)
        pdl_log::error($sformatf("ERR_INFO 0x%08h ERR_POS 0x%08h after a beat for a free slot",
                                 value, position));
      host.counter(RegCntWrBeats, value);
      if (value != 1) pdl_log::error($sformatf("CNT_WR_BEATS %0d after reset and one beat", value));
      host.clear_irq(32'h0000_007E);
      env.new_model();
      model = env.model;
      scoreboard.record_held = 1;
      host.apb.read(RegErrInfo, scoreboard.record_info);
      wr.accepted = 0;
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      host.apb.write(RegCntCtrl, 1);

      // The whole picture again
      bring_up(geometry, 0);
      open_slot(8);
      assign_rows(8, geometry, second, contexts, rows, 1);
      wr.run();
      check_all();
      release_all();
    endtask

    // A wake latency too long for the bank holds the write port until it is corrected
    task cfg_hold_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      logic [31:0] value;
      bit stopped;
      bring_up(geometry);
      image = picture("picture", geometry, pdl_picture::ContentMixed);
      irq_required[IrqCfgErr] = 1;
      irq_allowed[IrqCfgErr] = 1;
      host.set_power(65535, 511);
      host.apb.read(RegGeometry, value);
      if (!value[24])
        pdl_log::error($sformatf("GEOMETRY 0x%08h without CFG_ERR at latency 65535", value));
      open_slot(1);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(1, geometry, image, contexts, rows, 1);
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none
      env.wait_cycles(3000);
      if (wr.accepted != 0 || wr.stall_cycles == 0)
        pdl_log::error($sformatf("%0d beats taken under a configuration error", wr.accepted));
      host.set_power(wake_latency, 128);
      host.apb.read(RegGeometry, value);
      if (value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h keeps CFG_ERR", value));
      while (!stopped) @(negedge env.sys.clk_i);
      check_all();
      release_all();
    endtask

    virtual task run();
      bit large_build = BuildName == "large";
      int unsigned width = large_build ? 1280 : 1920;
      int unsigned height = large_build ? 720 : 1080;
      case (env.test_name)
        "wr_ctu16_testsrc":
        picture_test(16, width, height, large_build, pdl_picture::ContentImage, "testsrc2", 0);
        "wr_ctu32_mandel":
        picture_test(32, width, height, large_build, pdl_picture::ContentImage, "mandelbrot", 1);
        "wr_ctu64_mixed":
        picture_test(64, width, height, 0, pdl_picture::ContentMixed, "", 1, 1);
        "wr_partial_right":
        picture_test(64, 1000, 520, large_build, pdl_picture::ContentImage, "testsrc2", 1);
        "wr_flat": picture_test(32, 640, 360, large_build, pdl_picture::ContentFlat, "", 0);
        "wr_full_range":
        picture_test(16, large_build ? 2560 : 1920, large_build ? 1440 : 1080, large_build,
                     pdl_picture::ContentFull, "", 1);
        "wr_full_size": picture_test(64, 3840, 2160, 1, pdl_picture::ContentImage, "mandelbrot", 1);
        "wr_straddle": straddle_test(large_build ? 3840 : 512, large_build ? 640 : 1088, large_build);
        "wr_alternate": alternate_test(32, 640, 360, large_build);
        "wr_out_of_order": out_of_order_test(64, width, height, large_build);
        "wr_two_pictures": two_pictures_test(32, 960, 544, large_build);
        "wr_errors": errors_test();
        "wr_backpressure": backpressure_test(640, 368, large_build);
        "wr_reset": reset_test(32, 960, 544, large_build);
        "wr_cfg_hold": cfg_hold_test(640, 360, large_build);
        default: begin
          if (env.test_name.substr(0, 3) == "cov_") begin
            pdl_cov_tests::start(env);
          end else if (env.test_name == "rd_starve") begin
            pdl_bsch_tests bsch_tests = new(env);
            bsch_tests.run_bsch();
          end else begin
            pdl_edge_tests edge_tests = new(env);
            edge_tests.run_edge();
          end
        end
      endcase
    endtask
  endclass

  `include "pdl_rd_tests.svh"
  `include "pdl_pwr_tests.svh"
  `include "pdl_life_tests.svh"
  `include "pdl_cov_tests.svh"
  `include "pdl_edge_tests.svh"
  `include "pdl_bsch_tests.svh"

endpackage
