  class pdl_rd_tests extends pdl_top_test;
    pdl_rd_driver    rd;
    int unsigned     lookup_banks;
    int unsigned     bank_shift;
    longint unsigned requests_base;  // reads accepted before the last counter clear
    int unsigned     threads_done;
    bit              flooding;  // a class member, so that forked threads see it change

    function new(pdl_env env);
      super.new(env);
      rd = env.rd;
      lookup_banks = Cfg.NumLookupBanks;
      bank_shift = $clog2(Cfg.NumLookupBanks) / 2;
      requests_base = 0;
    endfunction

    // COMMON STEPS

    task start_reads(pdl_geometry geometry);
      bring_up(geometry);
      rd.model = env.model;
      env.read_driver_on = 1;
    endtask

    // Whole pictures, the contexts shared out between the slots
    task write_pictures(pdl_geometry geometry, int unsigned slot_list[$], pdl_picture images[$]);
      int unsigned rows[$], share[$];
      foreach (slot_list[i]) open_slot(slot_list[i], i == slot_list.size() - 1);
      all_rows(geometry, rows);
      foreach (slot_list[i]) begin
        share.delete();
        for (int c = i; c < int'(NumCtx); c += slot_list.size()) share.push_back(c);
        assign_rows(slot_list[i], geometry, images[i], share, rows, 1);
      end
      wr.run();
      check_all();
    endtask

    task write_picture(pdl_geometry geometry, int unsigned slot, pdl_picture image);
      int unsigned slot_list[$];
      pdl_picture images[$];
      slot_list.push_back(slot);
      images.push_back(image);
      write_pictures(geometry, slot_list, images);
    endtask

    function void forget_slot(int unsigned slot);
      foreach (slots[i]) begin
        if (slots[i] == slot) begin
          slots.delete(i);
          return;
        end
      end
    endfunction

    task drain(int unsigned timeout);
      longint unsigned start = pdl_log::cycle;
      while (rd.busy() && pdl_log::cycle - start < timeout) @(negedge env.sys.clk_i);
      if (!rd.busy()) return;
      for (int p = 0; p < int'(NumPorts); p++) begin
        if (rd.port_busy(p))
          pdl_log::error($sformatf("port %0d: %0d requests not taken and %0d unanswered after %0d clocks",
                                   p, rd.pending[p].size(), rd.expected[p].size(), timeout));
      end
    endtask

    // BLOCK CHOICE

    function int unsigned blocks_across(int unsigned plane);
      return plane == 0 ? (model.width + 3) / 4 : (model.width / 2 + 3) / 4;
    endfunction

    function int unsigned blocks_down(int unsigned plane);
      return plane == 0 ? (model.height + 3) / 4 : (model.height / 2 + 3) / 4;
    endfunction

    function int unsigned random_plane();
      return $urandom_range(5, 0) < 4 ? 0 : $urandom_range(2, 1);
    endfunction

    function pdl_rd_req_t random_block(int unsigned slot);
      int unsigned plane = random_plane();
      return rd.request_of(slot, plane, $urandom_range(blocks_across(plane) - 1, 0),
                           $urandom_range(blocks_down(plane) - 1, 0));
    endfunction

    function pdl_rd_req_t block_in_row(int unsigned slot, int unsigned row);
      int unsigned plane = random_plane();
      int unsigned rows_per_ctu = plane == 0 ? model.ctu_size / 4 : model.ctu_size / 8;
      int unsigned first = row * rows_per_ctu;
      int unsigned last = first + rows_per_ctu - 1;
      if (last >= blocks_down(plane)) last = blocks_down(plane) - 1;
      return rd.request_of(slot, plane, $urandom_range(blocks_across(plane) - 1, 0),
                           $urandom_range(last, first));
    endfunction

    // The ports cannot show which lookup bank serves a block, so tests that
    // aim at one bank also send one block from every port
    function int unsigned lookup_bank(pdl_rd_req_t request);
      return (int'(request.x) + (int'(request.y) << bank_shift)) % lookup_banks;
    endfunction

    function pdl_rd_req_t block_in_bank(int unsigned slot, int unsigned bank);
      pdl_rd_req_t request;
      do request = random_block(slot); while (lookup_bank(request) != bank);
      return request;
    endfunction

    // CLOSING CHECKS

    task check_read_counters(bit errors_expected);
      logic [31:0] value;
      host.counter(RegCntRdReqs, value);
      if (value != 32'(rd.requests - requests_base))
        pdl_log::error($sformatf("CNT_RD_REQS %0d, %0d requests accepted", value,
                                 rd.requests - requests_base));
      host.irq_status(value);
      if (value[IrqRdErr] != (rd.error_responses != 0))
        pdl_log::error($sformatf("IRQ_STATUS 0x%02h after %0d error responses", value,
                                 rd.error_responses));
      if (errors_expected && rd.error_responses == 0) pdl_log::error("no error response seen");
      if (!errors_expected && rd.error_responses != 0)
        pdl_log::error($sformatf("%0d error responses where none was expected",
                                 rd.error_responses));
      if ((value & 32'h3E) != 0) pdl_log::error($sformatf("IRQ_STATUS 0x%02h after reads", value));
    endtask

    function void report_reads();
      string text = "";
      for (int p = 0; p < int'(NumPorts); p++) text = {text, $sformatf(" %0d", rd.most_in_flight[p])};
      pdl_log::info($sformatf("reads: %0d requests, %0d responses, %0d errors, most in flight per port%s",
                              rd.requests, rd.responses, rd.error_responses, text));
      pdl_log::info($sformatf("head latency (clocks:count):%s", rd.histogram(rd.head_latency)));
      if (rd.probes_answered != 0)
        pdl_log::info($sformatf("head hit latency (clocks:count):%s, max %0d over %0d hits",
                                rd.histogram(rd.probe_latency), rd.probe_max,
                                rd.probes_answered));
    endfunction

    task close_reads(bit errors_expected, int unsigned timeout = 400_000);
      drain(timeout);
      env.wait_cycles(32);
      report_reads();
      check_read_counters(errors_expected);
    endtask

    function void require_full_ports();
      for (int p = 0; p < int'(NumPorts); p++) begin
        if (rd.most_in_flight[p] != rd.max_in_flight)
          pdl_log::error($sformatf("port %0d reached %0d requests in flight, not %0d", p,
                                   rd.most_in_flight[p], rd.max_in_flight));
      end
    endfunction

    // TESTS

    // Random reads in phases of slow and fast response taking, with repeats for hits
    task random_test(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(ctu, width, height, bd10);
      pdl_rd_req_t recent[$];
      pdl_rd_req_t request;
      start_reads(geometry);
      write_picture(geometry, 1, picture("picture", geometry, pdl_picture::ContentImage,
                                         "mandelbrot"));
      for (int phase = 0; phase < 6; phase++) begin
        rd.rsp_ready_percent = phase % 2 == 0 ? 8 : 95;
        for (int p = 0; p < int'(NumPorts); p++) begin
          repeat (300) begin
            if (recent.size() > 8 && $urandom_range(99, 0) < 30)
              request = recent[$urandom_range(recent.size() - 1, 0)];
            else request = random_block(1);
            rd.add(p, request);
            recent.push_back(request);
            if (recent.size() > 64) void'(recent.pop_front());
          end
        end
        drain(200_000);
      end
      require_full_ports();
      close_reads(0);
      release_all();
    endtask

    // Every port at once: one block for all, then distinct blocks, then the first again
    task all_ports_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_rd_req_t shared;
      start_reads(geometry);
      write_picture(geometry, 2, picture("picture", geometry, pdl_picture::ContentMixed));
      rd.rsp_ready_percent = 70;
      for (int round = 0; round < 150; round++) begin
        shared = random_block(2);
        for (int p = 0; p < int'(NumPorts); p++) rd.add(p, shared);
        drain(2000);
        for (int p = 0; p < int'(NumPorts); p++) rd.add(p, random_block(2));
        drain(2000);
        for (int p = 0; p < int'(NumPorts); p++) rd.add(p, shared);
        drain(2000);
      end
      close_reads(0);
      release_all();
    endtask

    // Every port into one lookup bank, and one block from every port
    task one_bank_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      pdl_rd_req_t hot[$];
      pdl_rd_req_t shared;
      start_reads(geometry);
      write_picture(geometry, 3, picture("picture", geometry, pdl_picture::ContentImage,
                                         "testsrc2"));
      for (int round = 0; round < 2 * int'(lookup_banks); round++) begin
        int unsigned bank = round % lookup_banks;
        rd.rsp_ready_percent = round % 2 == 0 ? 100 : 50;
        hot.delete();
        repeat (16) hot.push_back(block_in_bank(3, bank));
        for (int p = 0; p < int'(NumPorts); p++) begin
          repeat (200) begin
            if ($urandom_range(1, 0) == 1) rd.add(p, hot[$urandom_range(15, 0)]);
            else rd.add(p, block_in_bank(3, bank));
          end
        end
        drain(100_000);
        repeat (20) begin
          shared = random_block(3);
          for (int p = 0; p < int'(NumPorts); p++) rd.add(p, shared);
        end
        drain(20_000);
      end
      close_reads(0);
      release_all();
    endtask

    // Distinct misses into one lookup bank from every port, far more than its MSHRs
    task mshr_full_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_rd_req_t request;
      bit used[longint unsigned];
      logic [31:0] misses_before, misses_after;
      int unsigned distinct;
      start_reads(geometry);
      write_picture(geometry, 4, picture("picture", geometry, pdl_picture::ContentRandom));
      rd.rsp_ready_percent = 100;
      host.counter(RegCntMisses, misses_before);
      distinct = 0;
      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (250) begin
          do request = block_in_bank(4, 0);
          while (used.exists(longint'(request)));
          used[longint'(request)] = 1;
          rd.add(p, request);
          distinct++;
        end
      end
      drain(200_000);
      host.counter(RegCntMisses, misses_after);
      if (misses_after - misses_before < distinct)
        pdl_log::error($sformatf("%0d misses counted for %0d distinct first reads",
                                 misses_after - misses_before, distinct));

      // The same blocks again behind fresh misses, so hits and parked misses meet
      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (150) begin
          if ($urandom_range(1, 0) == 1) begin
            rd.add(p, block_in_bank(4, 0));
          end else begin
            do request = block_in_bank(4, 0);
            while (!used.exists(longint'(request)));
            rd.add(p, request);
          end
        end
      end
      close_reads(0);
      release_all();
    endtask

    // Reads run ahead of one slow writer, then a held read whose slot is released
    task watermark_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      int unsigned rows[$], contexts[$];
      logic [31:0] held_before, held_after;
      bit written;
      int unsigned done;
      start_reads(geometry);
      open_slot(3);
      all_rows(geometry, rows);
      contexts.push_back(NumCtx - 1);
      assign_rows(3, geometry, picture("picture", geometry, pdl_picture::ContentRandom), contexts,
                  rows, 0);
      wr.gap_percent = 30;
      wr.gap_max = 8;
      host.counter(RegCntHeldCycles, held_before);
      for (int p = 0; p < int'(NumPorts); p++) begin
        for (int i = 0; i < 150; i++)
          rd.add(p, block_in_row(3, (i * geometry.height_ctus) / 150));
      end
      rd.rsp_ready_percent = 60;
      written = 0;
      fork
        begin
          wr.run();
          written = 1;
        end
      join_none
      while (!written) @(negedge env.sys.clk_i);
      drain(100_000);
      check_all();
      host.counter(RegCntHeldCycles, held_after);
      if (held_after == held_before) pdl_log::error("CNT_HELD_CYCLES did not move");

      // A head held in an empty picture, then the picture released
      open_slot(6, 0);
      rd.add(0, rd.request_of(6, 0, 0, 0));
      rd.add(0, random_block(3));
      env.wait_cycles(400);
      if (rd.pending[0].size() != 2 || rd.expected[0].size() != 0)
        pdl_log::error("a read of an unwritten row was taken");
      host.release_slot(6);
      model.release_slot(6);
      forget_slot(6);
      drain(20_000);
      host.wait_free(6, 40_000, written);
      if (!written) pdl_log::error("slot 6 not FREE after its release");
      close_reads(1);
      release_all();
    endtask

    // Error responses in order between normal ones, and the first one in ERR_INFO
    task errors_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_rd_req_t request;
      logic [31:0] info, position;
      int unsigned last = NumPorts - 1;
      bit done;
      start_reads(geometry);
      write_picture(geometry, 4, picture("picture", geometry, pdl_picture::ContentRandom));
      rd.rsp_ready_percent = 90;

      rd.add(last, rd.request_of(4, 1, blocks_across(1), 3));
      drain(2000);
      host.apb.read(RegErrInfo, info);
      host.apb.read(RegErrPos, position);
      if (info[3:0] != IrqRdErr + 1 || info[11:8] != 4 || info[18:16] != last ||
          info[21:20] != 1 || position[9:0] != blocks_across(1) || position[25:16] != 3)
        pdl_log::error($sformatf("ERR_INFO 0x%08h ERR_POS 0x%08h, expected a read error of slot 4 port %0d Cb x %0d y 3",
                                 info, position, last, blocks_across(1)));

      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (300) begin
          request = random_block(4);
          case ($urandom_range(9, 0))
            0: request.slot = 12;
            1: request.x = BlkXW'(blocks_across(request.plane) + $urandom_range(20, 0));
            2: request.y = BlkYW'(blocks_down(request.plane) + $urandom_range(20, 0));
            3: request.plane = pdl_plane_e'(3);
            default: ;
          endcase
          rd.add(p, request);
        end
      end
      drain(100_000);

      // Reads of the picture after its release
      host.release_slot(4);
      model.release_slot(4);
      forget_slot(4);
      for (int p = 0; p < int'(NumPorts); p++) repeat (20) rd.add(p, random_block(4));
      close_reads(1);
      host.wait_free(4, 40_000, done);
      if (!done) pdl_log::error("slot 4 not FREE after its release");
      release_all();
    endtask

    // Group, page and bank boundaries inside blocks, read back around each boundary
    task straddle_read_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      pdl_picture planned;
      pdl_planner planner;
      int unsigned rows[$], contexts[$], positions[$];
      longint unsigned start, page_end;
      int unsigned port = 0;
      start_reads(geometry);
      planned = picture("planned", geometry, pdl_picture::ContentPlanned);
      planner = new(geometry);
      start = longint'(geometry.table_pages) * PageBits;
      page_end = (start + PageBits + longint'(geometry.stream_length()) * geometry.depth * 17 / 2) /
          PageBits * PageBits;
      planner.boundaries.push_back(page_end);
      planner.boundaries.push_back(longint'(bank_pages(Cfg)) * PageBits);
      if (!planner.plan(planned, start)) pdl_log::error("planner missed a boundary");
      open_slot(2);
      all_rows(geometry, rows);
      contexts.push_back(0);
      assign_rows(2, geometry, planned, contexts, rows, 0);
      wr.run();
      check_all();
      if (model.chain_len_used(2) < 2) pdl_log::error("the picture did not reach its second bank");
      rd.rsp_ready_percent = 85;
      foreach (planner.straddle_rows[i]) begin
        for (int row = planner.straddle_rows[i]; row <= planner.straddle_rows[i] + 1; row++) begin
          if (row >= int'(geometry.height_ctus)) continue;
          geometry.row_positions(row, positions);
          foreach (positions[k]) begin
            rd.add(port, rd.request_of(2, positions[k] >> 20, (positions[k] >> 10) & 10'h3FF,
                                       positions[k] & 10'h3FF));
            port = (port + 1) % NumPorts;
          end
        end
      end
      for (int p = 0; p < int'(NumPorts); p++) repeat (500) rd.add(p, random_block(2));
      close_reads(0, 1_000_000);
      release_all();
    endtask

    // Full-range blocks everywhere, so blocks over 128 bits span up to three words
    task full_range_read_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      int unsigned positions[$];
      int unsigned port = 0;
      start_reads(geometry);
      write_picture(geometry, 5, picture("picture", geometry, pdl_picture::ContentFull));
      rd.rsp_ready_percent = 90;
      for (int row = 0; row < int'(geometry.height_ctus); row++) begin
        geometry.row_positions(row, positions);
        foreach (positions[k]) begin
          rd.add(port, rd.request_of(5, positions[k] >> 20, (positions[k] >> 10) & 10'h3FF,
                                     positions[k] & 10'h3FF));
          port = (port + 1) % NumPorts;
        end
      end
      close_reads(0, 1_000_000);
      release_all();
    endtask

    // The cache off, then switched on and off under traffic
    task cache_off_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_rd_req_t recent[$];
      pdl_rd_req_t request;
      logic [31:0] hits_before, hits_after;
      bit traffic_done;
      start_reads(geometry);
      write_picture(geometry, 7, picture("picture", geometry, pdl_picture::ContentImage,
                                         "mandelbrot"));
      rd.rsp_ready_percent = 80;
      host.apb.write(RegCtrl, 0);
      host.counter(RegCntHits, hits_before);
      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (400) begin
          if (recent.size() > 8 && $urandom_range(99, 0) < 50)
            request = recent[$urandom_range(recent.size() - 1, 0)];
          else request = random_block(7);
          rd.add(p, request);
          recent.push_back(request);
          if (recent.size() > 32) void'(recent.pop_front());
        end
      end
      drain(200_000);
      host.counter(RegCntHits, hits_after);
      if (hits_after != hits_before)
        pdl_log::error($sformatf("%0d hits counted with the cache disabled",
                                 hits_after - hits_before));

      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (1500) begin
          if (recent.size() > 8 && $urandom_range(99, 0) < 50)
            request = recent[$urandom_range(recent.size() - 1, 0)];
          else request = random_block(7);
          rd.add(p, request);
          recent.push_back(request);
          if (recent.size() > 32) void'(recent.pop_front());
        end
      end
      while (rd.busy()) begin
        host.apb.write(RegCtrl, 32'($urandom_range(1, 0)));
        env.wait_cycles($urandom_range(600, 50));
      end
      host.apb.write(RegCtrl, 1);
      host.counter(RegCntHits, hits_after);
      if (hits_after == hits_before) pdl_log::error("no hit counted with the cache switched on");
      close_reads(0);
      release_all();
    endtask

    // Reads of two pictures while both are written, held rows included
    task two_pictures_read_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_picture first, second;
      int unsigned rows[$], low[$], high[$];
      bit written;
      start_reads(geometry);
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
      rd.rsp_ready_percent = 75;
      for (int p = 0; p < int'(NumPorts); p++) begin
        for (int i = 0; i < 200; i++)
          rd.add(p, block_in_row($urandom_range(1, 0) == 1 ? 15 : 0,
                                 (i * geometry.height_ctus) / 200));
      end
      written = 0;
      fork
        begin
          wr.run();
          written = 1;
        end
      join_none
      while (!written) @(negedge env.sys.clk_i);
      for (int p = 0; p < int'(NumPorts); p++)
        repeat (300) rd.add(p, random_block($urandom_range(1, 0) == 1 ? 15 : 0));
      drain(400_000);
      check_all();
      close_reads(0);
      release_all();
    endtask

    // A read of A queued behind a read of B held at the watermark, while A is
    // released, allocated again and rewritten
    task dr16_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture old_picture, new_picture, other;
      int unsigned rows[$], contexts[$];
      pdl_rd_req_t reads_of_a[$];
      bit done;
      start_reads(geometry);
      old_picture = picture("old", geometry, pdl_picture::ContentRandom);
      new_picture = picture("new", geometry, pdl_picture::ContentFull);
      other = picture("other", geometry, pdl_picture::ContentMixed);
      open_slot(9, 0);
      open_slot(2);
      all_rows(geometry, rows);
      contexts.push_back(0);
      assign_rows(2, geometry, old_picture, contexts, rows, 0);
      all_rows(geometry, rows, 0, 1);
      contexts.delete();
      contexts.push_back(1);
      assign_rows(9, geometry, other, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(2, drain_timeout);
      scoreboard.wait_watermark(9, drain_timeout);
      rd.rsp_ready_percent = 100;

      // Port 0: B in an uncommitted row, then A
      rd.add(0, rd.request_of(9, 0, 3, 12));
      repeat (8) begin
        reads_of_a.push_back(random_block(2));
        rd.add(0, reads_of_a[$]);
      end
      for (int p = 1; p < int'(NumPorts); p++) repeat (40) rd.add(p, random_block(2));
      env.wait_cycles(600);
      if (rd.expected[0].size() != 0 || rd.pending[0].size() != 9)
        pdl_log::error($sformatf("port 0 took %0d requests behind a held head",
                                 9 - rd.pending[0].size()));
      for (int p = 1; p < int'(NumPorts); p++) begin
        if (rd.port_busy(p)) pdl_log::error($sformatf("port %0d did not finish", p));
      end

      // A released while its read waits on port 0
      host.release_slot(2);
      model.release_slot(2);
      forget_slot(2);
      host.wait_free(2, 40_000, done);
      if (!done) pdl_log::error("slot 2 not FREE with a read of it queued behind a held head");
      for (int p = 1; p < int'(NumPorts); p++) rd.add(p, reads_of_a[p % reads_of_a.size()]);
      env.wait_cycles(4000);
      for (int p = 1; p < int'(NumPorts); p++) begin
        if (rd.port_busy(p)) pdl_log::error($sformatf("port %0d: read of a FREE slot not answered", p));
      end
      if (rd.pending[0].size() != 9) pdl_log::error("port 0 moved while its head is held");

      // A allocated again and rewritten with other samples
      open_slot(2);
      all_rows(geometry, rows);
      contexts.delete();
      contexts.push_back(2);
      assign_rows(2, geometry, new_picture, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(2, drain_timeout);
      env.wait_cycles(200);
      if (rd.pending[0].size() != 9) pdl_log::error("port 0 moved before B's row was written");

      // B's rows, which free the head; A's reads must carry the new picture
      all_rows(geometry, rows, 2);
      contexts.delete();
      contexts.push_back(1);
      assign_rows(9, geometry, other, contexts, rows, 0);
      wr.run();
      drain(20_000);
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqRdErr] = 1;
      check_all();
      close_reads(1);
      release_all();
    endtask

    // Idle ports send hitting heads to one lookup bank in the same clock
    task dr17_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(16, width, height, bd10);
      pdl_rd_req_t targets[$];
      pdl_rd_req_t request;
      start_reads(geometry);
      write_picture(geometry, 8, picture("picture", geometry, pdl_picture::ContentImage,
                                         "mandelbrot"));
      rd.rsp_ready_percent = 100;
      for (int round = 0; round < 60; round++) begin
        int unsigned bank = round % lookup_banks;
        targets.delete();
        if (round % 3 == 2) begin
          request = block_in_bank(8, bank);
          for (int p = 0; p < int'(NumPorts); p++) targets.push_back(request);
        end else begin
          for (int p = 0; p < int'(NumPorts); p++) targets.push_back(block_in_bank(8, bank));
        end
        for (int p = 0; p < int'(NumPorts); p++) rd.add(p, targets[p]);
        drain(4000);
        env.wait_cycles($urandom_range(12, 2));
        for (int p = 0; p < int'(NumPorts); p++) rd.add(p, targets[p], 1);
        drain(4000);
      end
      if (rd.probes_answered != 60 * NumPorts)
        pdl_log::error($sformatf("%0d of %0d head hits measured", rd.probes_answered,
                                 60 * NumPorts));
      close_reads(0);
      release_all();
    endtask

    // Target 3: a block read again as its port's head, every port busy
    task latency_port(int unsigned port, int unsigned slot, int unsigned rounds);
      pdl_rd_req_t target;
      repeat (rounds) begin
        target = random_block(slot);
        repeat ($urandom_range(12, 4)) rd.add(port, random_block(slot));
        rd.add(port, target);
        while (rd.port_busy(port)) @(negedge env.sys.clk_i);
        rd.add(port, target, 1);
        repeat ($urandom_range(12, 4)) rd.add(port, random_block(slot));
      end
    endtask

    task hit_latency_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      int unsigned rounds = 150;
      start_reads(geometry);
      write_picture(geometry, 10, picture("picture", geometry, pdl_picture::ContentImage,
                                          "testsrc2"));
      rd.rsp_ready_percent = 100;
      threads_done = 0;
      for (int p = 0; p < int'(NumPorts); p++) begin
        automatic int unsigned port = p;
        fork
          begin
            latency_port(port, 10, rounds);
            threads_done++;
          end
        join_none
      end
      while (threads_done != NumPorts) @(negedge env.sys.clk_i);
      drain(100_000);
      if (rd.probes_answered + rd.probes_not_head != rounds * NumPorts)
        pdl_log::error($sformatf("%0d of %0d head hits answered", rd.probes_answered,
                                 rounds * NumPorts));
      if (rd.probes_not_head != 0)
        pdl_log::error($sformatf("%0d hits were not their port's head", rd.probes_not_head));
      $display("TARGET3 %s max %0d clocks over %0d head hits, histogram%s", BuildName,
               rd.probe_max, rd.probes_answered, rd.histogram(rd.probe_latency));
      close_reads(0);
      release_all();
    endtask

    // Target 3 with one lookup bank flooded by misses from every other port
    task hit_latency_bank_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_rd_req_t target;
      int unsigned rounds = 120;
      start_reads(geometry);
      write_picture(geometry, 10, picture("picture", geometry, pdl_picture::ContentImage,
                                          "mandelbrot"));
      rd.rsp_ready_percent = 100;
      flooding = 1;
      for (int p = 1; p < int'(NumPorts); p++) begin
        automatic int unsigned port = p;
        fork
          while (flooding) begin
            if (rd.pending[port].size() < 8) repeat (8) rd.add(port, block_in_bank(10, 0));
            @(negedge env.sys.clk_i);
          end
        join_none
      end
      env.wait_cycles(200);
      repeat (rounds) begin
        target = block_in_bank(10, 0);
        rd.add(0, target);
        while (rd.port_busy(0)) @(negedge env.sys.clk_i);
        rd.add(0, target, 1);
        while (rd.port_busy(0)) @(negedge env.sys.clk_i);
      end
      flooding = 0;
      drain(100_000);
      if (rd.probes_answered != rounds)
        pdl_log::error($sformatf("%0d of %0d head hits measured", rd.probes_answered, rounds));
      $display("TARGET3 %s one bank flooded: max %0d clocks over %0d head hits, histogram%s",
               BuildName, rd.probe_max, rd.probes_answered, rd.histogram(rd.probe_latency));
      close_reads(0);
      release_all();
    endtask

    // Target 2: bank word reads of one trace with the cache off and on
    task trace_pass(pdl_rd_trace trace, bit cache_enable, output longint unsigned table_reads,
                    output longint unsigned data_reads, output real lookup_rate);
      logic [31:0] table_count, data_count, hits, misses, accepted;
      longint unsigned start, clocks;
      host.apb.write(RegCtrl, cache_enable);
      host.apb.write(RegCntCtrl, 1);
      rd.clear_bank_counts();
      rd.count_banks = 1;
      requests_base = rd.requests;
      start = pdl_log::cycle;
      for (int p = 0; p < int'(NumPorts); p++)
        for (int i = 0; i < trace.requests[p].size(); i++) rd.add(p, trace.requests[p][i]);
      drain(3_000_000);
      clocks = pdl_log::cycle - start;
      env.wait_cycles(64);
      rd.count_banks = 0;
      table_reads = rd.table_reads;
      data_reads = rd.data_reads;
      host.counter(RegCntTableReads, table_count);
      host.counter(RegCntDataReads, data_count);
      host.counter(RegCntHits, hits);
      host.counter(RegCntMisses, misses);
      host.counter(RegCntRdReqs, accepted);
      if (table_count != 32'(table_reads) || data_count != 32'(data_reads))
        pdl_log::error($sformatf("CNT_TABLE_READS %0d and CNT_DATA_READS %0d, bank ports saw %0d and %0d",
                                 table_count, data_count, table_reads, data_reads));
      if (accepted != 32'(trace.total))
        pdl_log::error($sformatf("CNT_RD_REQS %0d for a trace of %0d", accepted, trace.total));
      if (rd.requests - requests_base != trace.total)
        pdl_log::error($sformatf("%0d requests accepted for a trace of %0d",
                                 rd.requests - requests_base, trace.total));
      lookup_rate = real'(longint'(hits) + longint'(misses)) / real'(clocks);
      pdl_log::info($sformatf("cache %s: %0d requests in %0d clocks, %0d table and %0d data word reads, %0d hits, %0d misses",
                              cache_enable ? "on" : "off", trace.total, clocks, table_reads,
                              data_reads, hits, misses));
      pdl_log::info($sformatf("cache %s: %0.2f lookups per clock (CNT_HITS and CNT_MISSES), %0.2f requests accepted per clock",
                              cache_enable ? "on" : "off", lookup_rate,
                              real'(trace.total) / real'(clocks)));
    endtask

    // The trace over the whole picture, or over a band of CTU rows of a full-size picture. For
    // a band only the reference rows that its windows reach are written, since reads of a row
    // below the watermark are served while later rows are still uncommitted.
    task trace_test(bit smooth, int unsigned width, int unsigned height, bit bd10,
                    int unsigned band_first = 0, int unsigned band_rows = 0);
      pdl_geometry geometry = new(64, width, height, bd10);
      pdl_rd_trace trace;
      pdl_slot_view view;
      int unsigned slot_list[$], rows[$], contexts[$];
      pdl_picture images[$];
      longint unsigned off_table, off_data, on_table, on_data;
      int unsigned written_rows;
      real ratio, off_rate, on_rate;
      string name;
      start_reads(geometry);
      trace = new(width, height, NumPorts, 1, 2, smooth);
      trace.band_first = band_first;
      trace.band_rows = band_rows;
      written_rows = band_rows == 0 ? geometry.height_ctus : trace.line_limit() / 64 + 1;

      slot_list.push_back(1);
      slot_list.push_back(2);
      images.push_back(picture("first", geometry, pdl_picture::ContentImage, "mandelbrot"));
      images.push_back(picture("second", geometry, pdl_picture::ContentImage, "testsrc2"));
      foreach (slot_list[i]) open_slot(slot_list[i], i == slot_list.size() - 1);
      all_rows(geometry, rows, 0, written_rows - 1);
      foreach (slot_list[i]) begin
        contexts.delete();
        for (int c = i; c < int'(NumCtx); c += slot_list.size()) contexts.push_back(c);
        assign_rows(slot_list[i], geometry, images[i], contexts, rows, 1);
      end
      wr.run();
      check_all();
      foreach (slot_list[i]) begin
        host.read_slot(slot_list[i], view);
        rd.table_bank[view.bank[0]] = 1;
      end
      rd.table_words = geometry.table_pages * PageWords;
      rd.bank_vif = env.bank_vif;
      rd.rsp_ready_percent = 100;

      trace.build();
      if (trace.last_line > trace.line_limit())
        pdl_log::error($sformatf("trace reads luma line %0d, beyond its limit %0d", trace.last_line,
                                 trace.line_limit()));
      pdl_log::info($sformatf("%s trace over CTU rows %0d to %0d of %0dx%0d: %0d blocks of 16x16, %0d of 8x8, %0d requests, vectors %0d to %0d quarter samples, reference rows 0 to %0d written",
                              smooth ? "smooth" : "independent", band_first,
                              band_rows == 0 ? geometry.height_ctus - 1 : band_first + band_rows - 1,
                              width, height, trace.blocks_16, trace.blocks_8, trace.total,
                              trace.vector_min, trace.vector_max, written_rows - 1));

      trace_pass(trace, 0, off_table, off_data, off_rate);
      trace_pass(trace, 1, on_table, on_data, on_rate);
      if (on_table + on_data == 0) begin
        pdl_log::error("no bank word read with the cache enabled");
        ratio = 0.0;
      end else begin
        ratio = real'(off_table + off_data) / real'(on_table + on_data);
      end
      name = smooth ? "smooth" : "random";
      if (band_rows != 0) name = {name, "_band"};
      $display("TARGET2 %s %s %0dx%0d reads off %0d (table %0d data %0d) on %0d (table %0d data %0d) ratio %0.2f",
               BuildName, name, width, height, off_table + off_data, off_table, off_data,
               on_table + on_data, on_table, on_data, ratio);
      $display("LOOKUPS %s %s %0dx%0d per clock with the cache on %0.2f, off %0.2f", BuildName,
               name, width, height, on_rate, off_rate);
      if (smooth && ratio < 2.0)
        pdl_log::error($sformatf("target 2 missed: the cache cuts bank word reads %0.2f times, 2 required",
                                 ratio));
      report_reads();
      check_read_counters(0);
      release_all();
    endtask

    // RELEASE of a picture with reads of it in flight on every port and more arriving
    task release_traffic_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_picture first, second;
      int unsigned slot_list[$], rows[$], contexts[$];
      pdl_picture images[$];
      bit done;
      start_reads(geometry);
      first = picture("first", geometry, pdl_picture::ContentImage, "mandelbrot");
      second = picture("second", geometry, pdl_picture::ContentRandom);
      slot_list.push_back(5);
      slot_list.push_back(11);
      images.push_back(first);
      images.push_back(second);
      write_pictures(geometry, slot_list, images);
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqRdErr] = 1;
      all_rows(geometry, rows);
      all_contexts(contexts);
      for (int round = 0; round < 3; round++) begin
        int unsigned victim = round == 1 ? 11 : 5;
        int unsigned other = round == 1 ? 5 : 11;
        rd.rsp_ready_percent = 30;
        for (int p = 0; p < int'(NumPorts); p++)
          repeat (400) rd.add(p, random_block($urandom_range(3, 0) == 0 ? other : victim));
        env.wait_cycles($urandom_range(1500, 300));
        if (rd.in_flight() < 8 * NumPorts)
          pdl_log::error($sformatf("only %0d reads in flight at the release", rd.in_flight()));
        host.release_slot(victim);
        rd.release_later(victim);
        forget_slot(victim);
        rd.rsp_ready_percent = 90;
        drain(100_000);
        host.wait_free(victim, 40_000, done);
        if (!done) pdl_log::error($sformatf("slot %0d not FREE after a release under reads", victim));

        // The slot again with the other content, read while it is written
        open_slot(victim);
        assign_rows(victim, geometry, round == 1 ? first : second, contexts, rows, 1);
        for (int p = 0; p < int'(NumPorts); p++) repeat (100) rd.add(p, random_block(victim));
        wr.run();
        check_all();
      end
      if (rd.error_responses == 0) pdl_log::error("no read after a release was refused");
      close_reads(1);
      release_all();
    endtask

    // Reset with every port busy, a read in the first clock after it, then a new picture
    task reset_test(int unsigned width, int unsigned height, bit bd10);
      pdl_geometry geometry = new(32, width, height, bd10);
      pdl_picture image;
      start_reads(geometry);
      image = picture("picture", geometry, pdl_picture::ContentImage, "mandelbrot");
      write_picture(geometry, 3, image);
      rd.rsp_ready_percent = 50;
      for (int p = 0; p < int'(NumPorts); p++) repeat (200) rd.add(p, random_block(3));
      env.wait_cycles($urandom_range(400, 100));
      if (!rd.busy()) pdl_log::error("the reads finished before the reset");

      env.reset($urandom_range(16, 2));
      rd.flush();
      wr.flush();
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      slots.delete();
      env.new_model();
      model = env.model;
      rd.model = model;
      requests_base = rd.requests;

      // Presented in the first clock after reset, when the port must not take it
      rd.add(0, rd.request_of(3, 0, 1, 1));
      drain(2000);
      if (rd.error_responses != 1) pdl_log::error("a read of a FREE slot after reset was not refused");
      host.clear_irq(32'h0000_007E);
      rd.error_responses = 0;

      irq_allowed[IrqRdErr] = 1;
      bring_up(geometry, 0);
      write_picture(geometry, 3, picture("second", geometry, pdl_picture::ContentImage,
                                         "testsrc2"));
      for (int p = 0; p < int'(NumPorts); p++) repeat (300) rd.add(p, random_block(3));
      close_reads(0);
      release_all();
    endtask

    virtual task run();
      bit large_build = BuildName == "large";
      case (env.test_name)
        "rd_random": random_test(32, 640, 360, large_build);
        "rd_all_ports": all_ports_test(640, 360, large_build);
        "rd_one_bank": one_bank_test(640, 360, large_build);
        "rd_mshr_full": mshr_full_test(640, 360, large_build);
        "rd_watermark": watermark_test(640, 360, large_build);
        "rd_errors": errors_test();
        "rd_straddle": straddle_read_test(large_build ? 3840 : 512, large_build ? 640 : 1088,
                                          large_build);
        "rd_full_range": full_range_read_test(640, 368, large_build);
        "rd_cache_off": cache_off_test(640, 360, large_build);
        "rd_two_pictures": two_pictures_read_test(960, 544, large_build);
        "rd_dr16": dr16_test();
        "rd_dr17": dr17_test(640, 360, large_build);
        "rd_hit_latency": hit_latency_test(640, 360, large_build);
        "rd_hit_latency_bank": hit_latency_bank_test(640, 360, large_build);
        "rd_reset": reset_test(640, 360, large_build);
        "rd_release_traffic": release_traffic_test(640, 360, large_build);
        "rd_trace_smooth": trace_test(1, 640, 360, 0);
        "rd_trace_random": trace_test(0, 640, 360, 0);
        "rd_trace_full": trace_test(1, large_build ? 3840 : 1920, large_build ? 2160 : 1080,
                                    large_build, 1, 4);
        default: super.run();
      endcase
    endtask
  endclass
