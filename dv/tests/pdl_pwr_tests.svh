  // Rows of one slot written by one context, block by block under test control
  class pdl_pwr_stream;
    int unsigned ctx;
    int unsigned slot;
    pdl_geometry geometry;
    int unsigned rows[$];
    int unsigned positions[$];
    bit          row_open;
    int unsigned row;

    function new(int unsigned ctx, int unsigned slot, pdl_geometry geometry);
      this.ctx = ctx;
      this.slot = slot;
      this.geometry = geometry;
      row_open = 0;
    endfunction

    function bit done();
      return !row_open && rows.size() == 0;
    endfunction

    function bit commit_next();
      return row_open && positions.size() == 0;
    endfunction

    // Next beat with its samples left to the caller
    function pdl_wr_beat_t next();
      pdl_wr_beat_t beat = '0;
      int unsigned packed_position;
      beat.ctx = CtxW'(ctx);
      beat.slot = SlotW'(slot);
      if (!row_open) begin
        row = rows.pop_front();
        geometry.row_positions(row, positions);
        row_open = 1;
      end
      if (positions.size() == 0) begin
        beat.commit = 1;
        beat.y = BlkYW'(row);
        row_open = 0;
        return beat;
      end
      packed_position = positions.pop_front();
      beat.plane = pdl_plane_e'(packed_position >> 20);
      beat.x = BlkXW'((packed_position >> 10) & 10'h3FF);
      beat.y = BlkYW'(packed_position & 10'h3FF);
      return beat;
    endfunction
  endclass

  class pdl_pwr_tests extends pdl_rd_tests;
    pdl_pwr_monitor monitor;
    pdl_picture     noise;
    bit             stop_writing;
    pdl_pwr_stream  writing[$];
    int unsigned    threshold;

    function new(pdl_env env);
      super.new(env);
      stop_writing = 0;
    endfunction

    // COMMON STEPS

    function void start_monitor();
      monitor = new(env.sys, env.bank_vif, env.wr_vif, NumBanks);
      fork
        monitor.run();
      join_none
    endfunction

    task power_up(pdl_geometry geometry);
      bring_up(geometry);
      monitor.clear_counts();
      noise = new("noise", 8, 8, model.bit_depth, pdl_picture::ContentRandom);
      threshold = host.threshold(wake_latency, 128);
    endtask

    function void fixed_wake(int unsigned clocks);
      foreach (env.banks[b]) begin
        env.banks[b].wake_min = clocks;
        env.banks[b].wake_max = clocks;
      end
    endfunction

    // Allocation without joining the list that check_all and release_all use
    task allocate_only(int unsigned slot);
      host.allocate(slot);
      model.allocate(slot);
    endtask

    task release_and_note(int unsigned slot);
      pdl_slot_view view;
      int unsigned chain[$];
      host.read_slot(slot, view);
      for (int e = 0; e < int'(view.chain_len) && e < ChainLen; e++) chain.push_back(view.bank[e]);
      host.release_slot(slot);
      model.release_slot(slot);
      monitor.note_release(slot, chain);
      irq_allowed[IrqReleased] = 1;
    endtask

    function void drop_slot(int unsigned slot);
      foreach (slots[i])
        if (slots[i] == slot) begin
          slots.delete(i);
          return;
        end
    endfunction

    // Pages left in the slot's current bank
    function int unsigned pages_left(int unsigned slot);
      return model.bank_pages - model.free_page[slot];
    endfunction

    // Bits left in the context's open page of the slot, 0 without one
    function int unsigned room(int unsigned ctx, int unsigned slot);
      if (!model.page_open[ctx] || model.page_slot[ctx] != slot) return 0;
      return PageBits - model.page_bit[ctx];
    endfunction

    // Presents a beat and returns on the falling edge after it was taken. A
    // beat of a slot released while it waited is expected to be a slot error.
    task send_beat(pdl_wr_beat_t beat);
      wr.vif.valid = 1;
      wr.vif.beat = beat;
      do begin
        @(negedge wr.vif.clk_i);
        if (wr.vif.stall_q) wr.stall_cycles++;
      end while (!wr.vif.fire_q);
      wr.accepted++;
      scoreboard.beat_accepted(beat, model.allocated[beat.slot] ? pdl_ref_model::BeatOk :
                                                                 pdl_ref_model::BeatSlotErr);
      wr.idle();
    endtask

    // Next beat of a stream, a block of range r or the commit that is due
    task push(pdl_pwr_stream stream, int unsigned r);
      pdl_wr_beat_t beat;
      if (stream.done()) begin
        pdl_log::error($sformatf("context %0d: stream of slot %0d ran out", stream.ctx,
                                 stream.slot));
        return;
      end
      beat = stream.next();
      if (!beat.commit) beat.samples = noise.block_with_range(r);
      send_beat(beat);
    endtask

    function int unsigned random_range();
      int unsigned choice = $urandom_range(3, 0);
      return choice == 0 ? 0 : choice == 1 ? model.bit_depth : $urandom_range(model.bit_depth, 0);
    endfunction

    // Streams interleaved at random until all are done or stop_writing is
    // set. The streams are a member because Verilator mishandles a queue
    // argument of a task that waits.
    task write_streams(int unsigned gap_percent, bit full = 0);
      pdl_pwr_stream chosen;
      int unsigned first, r;
      forever begin
        chosen = null;
        first = $urandom_range(writing.size() - 1, 0);
        for (int k = 0; k < writing.size(); k++)
          if (chosen == null && !writing[(first+k)%writing.size()].done())
            chosen = writing[(first+k)%writing.size()];
        if (chosen == null || stop_writing) return;
        if ($urandom_range(99, 0) < gap_percent) env.wait_cycles($urandom_range(4, 1));
        r = full ? model.bit_depth : random_range();
        push(chosen, r);
      end
    endtask

    // Fills the open page until no block with R above 0 fits in it, without
    // taking a page. Returns 0 if the stream ran out.
    task steer_short(pdl_pwr_stream stream, output bit ok);
      int unsigned left, r;
      ok = 0;
      forever begin
        if (stream.done()) return;
        if (stream.commit_next()) begin
          push(stream, 0);
          continue;
        end
        left = room(stream.ctx, stream.slot);
        if (left < model.bit_depth + 16) break;
        r = (left - model.bit_depth) / 16;
        if (r > model.bit_depth) r = model.bit_depth;
        push(stream, r);
      end
      ok = 1;
    endtask

    // Waits until the write port has been held for the given run of clocks
    task wait_stall(int unsigned run, int unsigned timeout, output bit seen);
      longint unsigned start = pdl_log::cycle;
      seen = 0;
      while (pdl_log::cycle - start < timeout) begin
        if (monitor.stall_run >= run) begin
          seen = 1;
          return;
        end
        @(negedge env.sys.clk_i);
      end
    endtask

    task wait_banks_off(int unsigned timeout, output bit done);
      longint unsigned start = pdl_log::cycle;
      done = 0;
      while (pdl_log::cycle - start < timeout) begin
        if (monitor.all_off()) begin
          done = 1;
          return;
        end
        @(negedge env.sys.clk_i);
      end
    endtask

    function int unsigned banks_requested();
      int unsigned count = 0;
      for (int b = 0; b < int'(NumBanks); b++) count += env.bank_vif.pwr_req_q[b];
      return count;
    endfunction

    // CNT_BANK_ON against the power-request clocks the monitor counted since
    // the counters were last cleared. Exact while every bank is off.
    task check_bank_on(int unsigned slack);
      logic [31:0] low, high;
      longint unsigned counted, low_bound, high_bound;
      low_bound = monitor.req_total;
      host.counter(RegCntBankOnLo, low);
      high_bound = monitor.req_total;
      host.counter(RegCntBankOnHi, high);
      counted = {high, low};
      pdl_log::info($sformatf(
                    "CNT_BANK_ON %0d, monitor %0d to %0d request-high clocks (acknowledge high %0d, both high %0d)",
                    counted, low_bound, high_bound, monitor.ack_total, monitor.both_total));
      if (counted + slack < low_bound || counted > high_bound + slack)
        pdl_log::error($sformatf(
                       "CNT_BANK_ON %0d outside the %0d to %0d request-high clocks the monitor counted",
                       counted, low_bound, high_bound));
    endtask

    task check_counters();
      logic [31:0] value;
      longint unsigned bank_writes = 0;
      host.counter(RegCntWrBeats, value);
      if (value != 32'(wr.accepted))
        pdl_log::error($sformatf("CNT_WR_BEATS %0d, %0d beats accepted", value, wr.accepted));
      foreach (env.banks[b]) bank_writes += env.banks[b].writes_total;
      bank_writes -= bank_writes_base;
      host.counter(RegCntWordWrites, value);
      if (value != 32'(bank_writes))
        pdl_log::error($sformatf("CNT_WORD_WRITES %0d, %0d bank writes seen", value, bank_writes));
    endtask

    task late_wakes(output logic [31:0] value);
      host.counter(RegCntLateWakes, value);
    endtask

    // TARGET 1

    // Sixteen 1080p pictures in decode order, each allocated the wake latency
    // before its first beat. The last four stay as references and the oldest
    // is released after every completed picture.
    task target1_test(int unsigned pictures, int unsigned references);
      pdl_geometry geometry = new(64, 1920, 1080, 0);
      pdl_picture images[2];
      pdl_slot_view view;
      pdl_slot_view views[int unsigned];
      int unsigned rows[$], contexts[$], live[$], released[$];
      longint unsigned total, alloc_cycle, base, ideal, actual;
      logic [31:0] value, status;
      real excess;
      bit stopped, done;

      power_up(geometry);
      images[0] = picture("testsrc2", geometry, pdl_picture::ContentImage, "testsrc2");
      images[1] = picture("mandelbrot", geometry, pdl_picture::ContentImage, "mandelbrot");
      all_rows(geometry, rows);
      all_contexts(contexts);
      total = longint'(geometry.stream_length()) * geometry.height_ctus;

      allocate_only(0);
      alloc_cycle = pdl_log::cycle;
      for (int unsigned n = 0; n < pictures; n++) begin
        int unsigned slot = n % NumSlots;
        while (pdl_log::cycle < alloc_cycle + wake_latency + 8) @(negedge env.sys.clk_i);
        base = wr.accepted;
        assign_rows(slot, geometry, images[n%2], contexts, rows, 0);
        stopped = 0;
        fork
          begin
            wr.run();
            stopped = 1;
          end
        join_none

        // The next picture is allocated while this one still has more than
        // the wake latency of beats to go
        if (n + 1 < pictures) begin
          while (!stopped && wr.accepted + 6000 < base + total) @(negedge env.sys.clk_i);
          allocate_only((n + 1) % NumSlots);
          alloc_cycle = pdl_log::cycle;
        end
        while (!stopped) @(negedge env.sys.clk_i);

        scoreboard.wait_watermark(slot, drain_timeout);
        scoreboard.check_slot(slot, view);
        live.push_back(slot);
        if (live.size() > references) begin
          release_and_note(live[0]);
          released.push_back(live[0]);
          live.delete(0);
        end
        pdl_log::info($sformatf("picture %0d in slot %0d done, %0d write stall clocks so far", n,
                                slot, monitor.stall_cycles));
      end

      // Ownership over the live pictures once the released ones are gone,
      // then every picture goes
      foreach (released[i]) begin
        host.wait_free(released[i], 100_000, done);
        if (!done) pdl_log::error($sformatf("slot %0d not FREE after release", released[i]));
      end
      for (int b = 0; b < int'(NumBanks); b++) begin
        bit owned = 0;
        foreach (live[i]) begin
          host.read_slot(live[i], view);
          for (int e = 0; e < int'(view.chain_len) && e < ChainLen; e++)
            if (view.bank[e] == b) owned = 1;
        end
        if (!owned) wait_bank_off(b, 20_000);
      end
      foreach (live[i]) begin
        host.read_slot(live[i], view);
        views[live[i]] = view;
      end
      scoreboard.check_ownership(views);
      scoreboard.check_errors(irq_required, irq_allowed);
      check_counters();
      foreach (live[i]) release_and_note(live[i]);
      foreach (live[i]) begin
        host.wait_free(live[i], 100_000, done);
        if (!done) pdl_log::error($sformatf("slot %0d not FREE after release", live[i]));
      end
      wait_banks_off(20_000, done);
      if (!done) pdl_log::error("banks still powered after every picture was released");

      // Figures
      late_wakes(value);
      host.irq_status(status);
      ideal = monitor.ideal_on();
      actual = monitor.req_total;
      excess = ideal == 0 ? 100.0 : 100.0 * (real'(actual) - real'(ideal)) / real'(ideal);
      pdl_log::info($sformatf(
                    "target 1: %0d pictures, wake stalls %0d (monitor), CNT_LATE_WAKES %0d, IRQ LATE_WAKE %0b, longest write stall %0d clocks",
                    pictures, monitor.wake_stalls, value, status[IrqLateWake],
                    monitor.longest_stall));
      pdl_log::info($sformatf(
                    "target 1: bank-on %0d clocks, ideal %0d clocks, %0.2f%% above ideal (limit 5%%), %0d power cycles, %0d without a release",
                    actual, ideal, excess, monitor.cycles.size(),
                    monitor.cycles_without_release()));
      if (monitor.wake_stalls != 0 || value != 0 || status[IrqLateWake])
        pdl_log::error("target 1: the writer saw wake stalls");
      if (excess > 5.0) pdl_log::error("target 1: bank-on clocks more than 5% above ideal");
      check_bank_on(0);
    endtask

    // DR8

    // Every context one block short of its page end when the take that
    // crosses the threshold is made, then each takes a page and context 0
    // writes at full rate into the next bank
    task dr8_test();
      bit large_build = BuildName == "large";
      pdl_geometry geometry = new(16, large_build ? 3840 : 960, large_build ? 2176 : 544,
                                  large_build);
      pdl_pwr_stream streams[$], lead, other;
      int unsigned slot = 2;
      int unsigned lead_rows, row_pages;
      longint unsigned crossing;
      logic [31:0] value;
      bit ok;

      fixed_wake(4096);
      power_up(geometry);
      open_slot(slot);
      for (int c = 0; c < int'(NumCtx); c++) begin
        pdl_pwr_stream stream = new(c, slot, geometry);
        streams.push_back(stream);
      end
      // The large build's picture is far bigger than a bank, so context 0
      // gets only the rows that reach the second bank
      row_pages = geometry.stream_length() * (17 * geometry.depth) / PageBits + 1;
      lead_rows = (model.bank_pages + 2 * threshold) / row_pages + 2;
      if (!large_build || lead_rows > geometry.height_ctus - NumCtx + 1)
        lead_rows = geometry.height_ctus - NumCtx + 1;
      streams[0].rows.push_back(0);
      for (int r = 1; r < int'(NumCtx); r++) streams[r].rows.push_back(r);
      for (int r = NumCtx; r < int'(NumCtx + lead_rows - 1); r++) streams[0].rows.push_back(r);
      lead = streams[0];
      for (int c = 1; c < int'(NumCtx); c++) begin
        other = streams[c];
        push(other, model.bit_depth);
      end

      // Context 0 fills the bank to a little above the threshold
      while (pages_left(slot) > threshold + 2 * NumCtx + 4 && !lead.done())
        push(lead, model.bit_depth);

      // The others, then context 0, one block short of their page ends
      for (int c = 1; c < int'(NumCtx); c++) begin
        other = streams[c];
        steer_short(other, ok);
        if (!ok) pdl_log::error($sformatf("context %0d could not be steered", c));
      end
      forever begin
        steer_short(lead, ok);
        if (!ok || pages_left(slot) <= threshold + 1) break;
        push(lead, model.bit_depth);
      end
      if (pages_left(slot) != threshold + 1 || model.current_chain[slot] != 0)
        pdl_log::error($sformatf("stimulus: %0d pages left in chain bank %0d, wanted %0d in 0",
                                 pages_left(slot), model.current_chain[slot], threshold + 1));
      for (int c = 0; c < int'(NumCtx); c++)
        if (room(c, slot) >= model.bit_depth + 16)
          pdl_log::error($sformatf("stimulus: context %0d has %0d bits left in its page", c,
                                   room(c, slot)));

      // The crossing take, a page for every other context, then full rate
      crossing = pdl_log::cycle;
      push(lead, model.bit_depth);
      for (int c = 1; c < int'(NumCtx); c++) begin
        other = streams[c];
        push(other, model.bit_depth);
      end
      pdl_log::info($sformatf("crossing at clock %0d, %0d pages left for context 0", crossing,
                              pages_left(slot)));
      while (!lead.done() &&
             !(model.current_chain[slot] == 1 && model.page_chain[0] == 1 &&
               model.free_page[slot] >= 2))
        push(lead, model.bit_depth);
      if (model.current_chain[slot] != 1)
        pdl_log::error("stimulus: context 0 did not reach the next bank");
      pdl_log::info($sformatf("context 0 in the next bank %0d clocks after the crossing",
                              pdl_log::cycle - crossing));

      writing = streams;
      write_streams(5);
      check_all();
      late_wakes(value);
      pdl_log::info($sformatf("DR8: wake stalls %0d (monitor), CNT_LATE_WAKES %0d",
                              monitor.wake_stalls, value));
      if (monitor.wake_stalls != 0) pdl_log::error("the writer waited for a bank to wake");
      release_all();
    endtask

    // CONFIGURATION ERROR

    // The threshold one page below the first bank's data pages is legal and
    // one page more is an error; an error raised mid-picture holds the port
    task cfg_boundary_test();
      pdl_geometry geometry = new(32, 640, 360, Cfg.MaxBitDepth > 8);
      pdl_pwr_stream streams[$];
      int unsigned data_pages, fill_rate, legal, illegal, rows_per_ctx;
      longint unsigned held_at;
      logic [31:0] value;
      bit stopped;

      power_up(geometry);
      data_pages = model.bank_pages - geometry.table_pages;
      fill_rate = NumCtx > 4 ? 511 : 128;
      illegal = 0;
      for (int unsigned latency = 0; latency < 65536; latency++)
        if (host.threshold(latency, fill_rate) >= data_pages) begin
          illegal = latency;
          break;
        end
      if (illegal == 0) pdl_log::error("no wake latency reaches the configuration error");
      legal = illegal - 1;
      pdl_log::info($sformatf("%0d data pages: latency %0d gives %0d pages, %0d gives %0d",
                              data_pages, legal, host.threshold(legal, fill_rate), illegal,
                              host.threshold(illegal, fill_rate)));
      irq_required[IrqCfgErr] = 1;
      irq_allowed[IrqCfgErr] = 1;

      host.set_power(legal, fill_rate);
      host.apb.read(RegGeometry, value);
      if (value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h: CFG_ERR one page below the limit", value));
      host.irq_status(value);
      if (value[IrqCfgErr]) pdl_log::error("IRQ_STATUS.CFG_ERR one page below the limit");
      host.set_power(illegal, fill_rate);
      host.apb.read(RegGeometry, value);
      if (!value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h: no CFG_ERR at the limit", value));
      host.apb.read(RegErrInfo, value);
      if (value[3:0] != IrqCfgErr + 1)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected the configuration error", value));
      host.set_power(wake_latency, 128);

      // Error in the middle of the picture
      open_slot(1);
      for (int c = 0; c < int'(NumCtx); c++) begin
        pdl_pwr_stream stream = new(c, 1, geometry);
        streams.push_back(stream);
      end
      for (int r = 0; r < int'(geometry.height_ctus); r++) streams[r%NumCtx].rows.push_back(r);
      writing = streams;
      stopped = 0;
      fork
        begin
          write_streams(5);
          stopped = 1;
        end
      join_none
      while (wr.accepted < 4000) @(negedge env.sys.clk_i);
      host.apb.write(RegWakeLatency, illegal);
      host.apb.write(RegFillRate, fill_rate);
      env.wait_cycles(64);
      held_at = wr.accepted;
      env.wait_cycles(3000);
      if (wr.accepted != held_at || monitor.stall_run < 2000)
        pdl_log::error($sformatf("%0d beats taken under a configuration error, port held %0d clocks",
                                 wr.accepted - held_at, monitor.stall_run));
      host.set_power(wake_latency, 128);
      while (!stopped) @(negedge env.sys.clk_i);
      check_all();
      release_all();
    endtask

    // DR9

    // Release while the slot's next bank is still waking
    task release_waking_test();
      pdl_geometry geometry = new(16, 960, 544, 0);
      pdl_pwr_stream streams[$];
      pdl_slot_view view;
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      bit stopped, done, waking;

      fixed_wake(4096);
      power_up(geometry);
      open_slot(3);
      for (int c = 0; c < int'(NumCtx); c++) begin
        pdl_pwr_stream stream = new(c, 3, geometry);
        streams.push_back(stream);
      end
      for (int r = 0; r < int'(geometry.height_ctus); r++) streams[r%NumCtx].rows.push_back(r);
      writing = streams;
      stopped = 0;
      stop_writing = 0;
      fork
        begin
          write_streams(0, 1);
          stopped = 1;
        end
      join_none
      while (!stopped && pages_left(3) > threshold) @(negedge env.sys.clk_i);
      env.wait_cycles(200);
      host.read_slot(3, view);
      waking = view.chain_len >= 2 && env.bank_vif.pwr_req_q[view.bank[1]] &&
          !env.bank_vif.pwr_ack_q[view.bank[1]];
      if (!waking)
        pdl_log::error($sformatf("stimulus: chain length %0d, next bank not waking at the release",
                                 view.chain_len));
      stop_writing = 1;
      while (!stopped) @(negedge env.sys.clk_i);
      stop_writing = 0;
      release_and_note(3);
      drop_slot(3);
      irq_allowed[IrqWrSlotErr] = 1;
      host.wait_free(3, 40_000, done);
      if (!done) pdl_log::error("slot 3 not FREE after its release");
      wait_banks_off(10_000, done);
      if (!done) pdl_log::error("banks still powered after the release");

      // Every bank is back, so the next picture gets bank 0
      foreach (env.banks[b]) begin
        env.banks[b].wake_min = 0;
        env.banks[b].wake_max = env.wake_max;
      end
      image = picture("picture", geometry, pdl_picture::ContentMixed);
      open_slot(4);
      host.read_slot(4, view);
      if (view.bank[0] != 0)
        pdl_log::error($sformatf("slot 4 got bank %0d, expected bank 0 back from the pool",
                                 view.bank[0]));
      all_rows(geometry, rows, 0, 7);
      all_contexts(contexts);
      assign_rows(4, geometry, image, contexts, rows, 1);
      wr.run();
      check_all();
      release_all();
    endtask

    // A picture that crosses the threshold and completes inside its first bank
    task unused_bank_test();
      pdl_geometry geometry = new(16, 960, 544, 0);
      pdl_pwr_stream stream;
      pdl_slot_view view;
      int unsigned target_left, blocks, sent, r;
      longint unsigned used, wanted;
      int want;
      bit done;

      power_up(geometry);
      open_slot(3);
      stream = new(2, 3, geometry);
      for (int row = 0; row < int'(geometry.height_ctus); row++) stream.rows.push_back(row);
      target_left = threshold / 2;
      blocks = geometry.stream_length() * geometry.height_ctus;
      sent = 0;
      while (!stream.done()) begin
        if (stream.commit_next()) begin
          push(stream, 0);
          continue;
        end
        used = longint'(model.free_page[3] - geometry.table_pages) * PageBits -
            room(2, 3);
        wanted = longint'(model.bank_pages - geometry.table_pages - target_left) * PageBits -
            PageBits / 2;
        want = wanted > used ? int'((wanted - used) / (blocks - sent)) : 0;
        r = want > int'(model.bit_depth) ? (want - int'(model.bit_depth) + 8) / 16 : 0;
        if (r > model.bit_depth) r = model.bit_depth;
        push(stream, r);
        sent++;
      end
      if (model.current_chain[3] != 0 || pages_left(3) > threshold || pages_left(3) == 0)
        pdl_log::error($sformatf("stimulus: %0d pages left in chain bank %0d, threshold %0d",
                                 pages_left(3), model.current_chain[3], threshold));
      pdl_log::info($sformatf("picture complete with %0d pages left in its first bank",
                              pages_left(3)));
      check_all();

      // The bank taken ahead goes back to the pool unused
      host.read_slot(3, view);
      wait_powered(view.bank[0], 20_000, done);
      if (!done) pdl_log::error("the bank taken ahead is still powered after the picture completed");
      open_slot(5, 0);
      host.read_slot(5, view);
      if (view.bank[0] != 1)
        pdl_log::error($sformatf("slot 5 got bank %0d, expected bank 1 back from the pool",
                                 view.bank[0]));
      env.wait_cycles(wake_latency + 8);
      check_all();
      release_all();
    endtask

    task wait_bank_off(int unsigned bank, int unsigned timeout);
      longint unsigned start = pdl_log::cycle;
      while ((env.bank_vif.pwr_req_q[bank] || env.bank_vif.pwr_ack_q[bank]) &&
             pdl_log::cycle - start < timeout)
        @(negedge env.sys.clk_i);
      if (env.bank_vif.pwr_req_q[bank] || env.bank_vif.pwr_ack_q[bank])
        pdl_log::error($sformatf("bank %0d owned by no live picture is still powered", bank));
    endtask

    // Waits until only the given bank is powered
    task wait_powered(int unsigned bank, int unsigned timeout, output bit done);
      longint unsigned start = pdl_log::cycle;
      bit others;
      done = 0;
      while (pdl_log::cycle - start < timeout) begin
        others = 0;
        for (int b = 0; b < int'(NumBanks); b++)
          if (b != bank && (env.bank_vif.pwr_req_q[b] || env.bank_vif.pwr_ack_q[b])) others = 1;
        if (!others) begin
          done = 1;
          return;
        end
        @(negedge env.sys.clk_i);
      end
    endtask

    // Writing at once after ALLOC with a bank that takes the full wake time
    task late_wake_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_pwr_stream stream;
      logic [31:0] value;

      fixed_wake(4096);
      power_up(geometry);
      irq_required[IrqLateWake] = 1;
      irq_allowed[IrqLateWake] = 1;
      open_slot(6, 0);
      stream = new(1, 6, geometry);
      for (int row = 0; row < int'(geometry.height_ctus); row++) stream.rows.push_back(row);
      while (!stream.done()) push(stream, random_range());
      check_all();
      late_wakes(value);
      pdl_log::info($sformatf("late wake: wake stalls %0d (monitor), CNT_LATE_WAKES %0d",
                              monitor.wake_stalls, value));
      if (value != 1) pdl_log::error($sformatf("CNT_LATE_WAKES %0d for one late first take", value));
      if (monitor.wake_stalls == 0) pdl_log::error("the monitor saw no wake stall");
      host.apb.read(RegErrInfo, value);
      if (value[3:0] != IrqLateWake + 1)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected a late wake", value));
      release_all();
    endtask

    // POOL EMPTY AND DR13

    // Slot 0 writes its first bank full while every other bank is owned. With
    // a threshold just under the first bank's data pages, one page take in
    // each other slot takes its second bank, which empties the pool. The large
    // build has one bank more than the other slots can take, so slot 0 takes
    // its second bank the same way and must fill both.
    task fill_pool(pdl_geometry geometry, pdl_pwr_stream writer, output bit stalled);
      pdl_picture flat;
      pdl_pwr_stream alone[$];
      int unsigned illegal, rate, others, data_pages;
      bit stopped;

      for (int s = 0; s < NumSlots; s++) allocate_only(s);
      env.wait_cycles(wake_latency + 8);
      for (int s = 0; s < NumSlots; s++) slots.push_back(s);
      illegal = 0;
      rate = BuildName == "large" ? 511 : 128;
      data_pages = model.bank_pages - geometry.table_pages;
      for (int unsigned latency = 0; latency < 65536; latency++)
        if (host.threshold(latency, rate) >= data_pages) begin
          illegal = latency;
          break;
        end
      if (illegal == 0) pdl_log::error("stimulus: no wake latency reaches the first bank's data pages");
      host.set_power(illegal - 1, rate);
      flat = picture("flat", geometry, pdl_picture::ContentFlat);
      others = NumBanks - NumSlots;
      if (others > NumSlots - 1) others = NumSlots - 1;
      for (int s = 1; s <= int'(others); s++) begin
        pdl_row_job job = new(s, 0, geometry, flat);
        wr.add_job(s % NumCtx, job);
      end
      wr.run();
      for (int r = 0; r < int'(geometry.height_ctus); r++) writer.rows.push_back(r);
      if (NumBanks - NumSlots > others) push(writer, model.bit_depth);
      env.wait_cycles(64);
      if (banks_requested() != NumBanks)
        pdl_log::error($sformatf("stimulus: %0d of %0d banks owned", banks_requested(), NumBanks));
      env.wait_cycles(wake_latency + 8);
      host.set_power(wake_latency, 128);

      alone.push_back(writer);
      writing = alone;
      stopped = 0;
      stop_writing = 0;
      fork
        begin
          write_streams(0, 1);
          stopped = 1;
        end
      join_none
      wait_stall(5000, BuildName == "large" ? 1_200_000 : 200_000, stalled);
      if (!stalled) pdl_log::error("the writer never stalled with the pool empty");
      pdl_log::info($sformatf("writer held from clock %0d with %0d pages taken in slot 0",
                              pdl_log::cycle - monitor.stall_run, model.pages_taken(0)));
    endtask

    task pool_empty_test(bit release_writer);
      pdl_geometry geometry;
      pdl_pwr_stream writer, others[$];
      logic [31:0] value, record;
      bit stalled, done;

      // Slot 0 fills one bank here and two on the large build
      if (BuildName == "large") geometry = new(16, 2560, 2176, 1);
      else geometry = new(16, 960, 544, 0);
      power_up(geometry);
      writer = new(0, 0, geometry);
      irq_required[IrqPoolEmpty] = 1;
      irq_allowed[IrqPoolEmpty] = 1;
      fill_pool(geometry, writer, stalled);
      host.irq_status(value);
      if (!value[IrqPoolEmpty]) pdl_log::error($sformatf("IRQ_STATUS 0x%02h without POOL_EMPTY", value));
      host.apb.read(RegErrInfo, record);
      if (record[3:0] != IrqPoolEmpty + 1)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected pool empty as the first error", record));

      if (!release_writer) begin
        // A release elsewhere frees a bank and the writer goes on by itself
        irq_allowed[IrqLateWake] = 1;
        release_and_note(13);
        drop_slot(13);
        host.wait_free(13, 40_000, done);
        if (!done) pdl_log::error("slot 13 not FREE after its release");
        while (!writer.done()) @(negedge env.sys.clk_i);
        env.wait_cycles(16);
      end else begin
        // The waiting beat's own slot is released; the release must not wait
        // for a bank, and the port must then serve the other contexts
        irq_allowed[IrqWrSlotErr] = 1;
        stop_writing = 1;
        release_and_note(0);
        drop_slot(0);
        host.wait_free(0, 40_000, done);
        if (!done) pdl_log::error("slot 0 not FREE after its release with a take waiting");
        for (int c = 1; c < int'(NumCtx); c++) begin
          pdl_pwr_stream stream = new(c, 13 + c % 3, geometry);
          stream.rows.push_back(c);
          stream.rows.push_back(c + 4);
          others.push_back(stream);
        end
        writing = others;
        write_streams(5);
        stop_writing = 0;

        // Pool empty came first, so ERR_INFO keeps it over the dropped beats
        scoreboard.first_error_seen = 0;
        scoreboard.record_held = 1;
        scoreboard.record_info = record;
      end
      check_all();
      release_all();
    endtask

    // DR14

    // A row start of slot 8 is accepted and RELEASE of slot 8 takes effect
    // the given number of clocks later, or earlier for a negative delay
    task release_beat(pdl_wr_beat_t beat, int unsigned slot, int delay, output bit on_time);
      int unsigned clock, present, setup, taken_at, released_at;
      present = delay > 0 ? 0 : 1 - delay;
      setup = delay > 0 ? delay - 1 : 0;
      taken_at = 0;
      released_at = 0;
      host.apb.lock.get();
      for (clock = 0; (released_at == 0 || clock <= present) && clock < present + setup + 8; clock++) begin
        if (clock == present) begin
          wr.vif.valid = 1;
          wr.vif.beat = beat;
        end
        if (clock == setup) apb_setup(RegRelease, slot);
        if (clock == setup + 1) host.apb.vif.penable = 1;
        @(negedge env.sys.clk_i);
        if (wr.vif.fire_q) begin
          taken_at = clock + 1;
          wr.idle();
        end
        if (host.apb.vif.done_q && released_at == 0) begin
          released_at = clock + 1;
          if (host.apb.vif.pslverr_q)
            pdl_log::error($sformatf("RELEASE of slot %0d: PSLVERR", slot));
          host.apb.idle();
        end
      end
      if (released_at == 0) pdl_log::error($sformatf("RELEASE of slot %0d not done", slot));
      host.apb.idle();
      host.apb.lock.put();
      while (taken_at == 0) begin
        @(negedge env.sys.clk_i);
        clock++;
        if (wr.vif.fire_q) begin
          taken_at = clock;
          wr.idle();
        end
      end
      on_time = taken_at == present + 1 && released_at == setup + 2;

      // The beat goes to the model before the release unless both met in one clock
      wr.accepted++;
      if (taken_at < released_at) begin
        scoreboard.beat_accepted(beat, pdl_ref_model::BeatOk);
        model.release_slot(slot);
      end else begin
        model.release_slot(slot);
        scoreboard.beat_accepted(beat, pdl_ref_model::BeatSlotErr);
      end
    endtask

    function void apb_setup(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
      host.apb.vif.psel = 1;
      host.apb.vif.penable = 0;
      host.apb.vif.pwrite = 1;
      host.apb.vif.paddr = addr;
      host.apb.vif.pwdata = data;
      host.apb.vif.pstrb = 4'hF;
      host.apb.vif.pprot = 3'b000;
    endfunction

    task release_rowstart_test();
      pdl_geometry geometry = new(16, 256, 192, 0);
      pdl_pwr_stream released, kept;
      pdl_wr_beat_t beat;
      int delays[$] = '{0, 1, 2, 3, 4, 6, 9, 14, -1, -3};
      int unsigned hits, positions[$], rs[$];
      logic [31:0] status, info, position;
      bit on_time, done;

      power_up(geometry);
      irq_allowed[IrqWrSlotErr] = 1;
      irq_allowed[IrqReleased] = 1;
      open_slot(9);
      kept = new(2, 9, geometry);
      hits = 0;
      foreach (delays[i]) begin
        allocate_only(8);
        env.wait_cycles(wake_latency + 8);
        released = new(2, 8, geometry);
        released.rows.push_back(i % geometry.height_ctus);
        beat = released.next();
        beat.samples = noise.block_with_range(random_range());
        release_beat(beat, 8, delays[i], on_time);
        hits += on_time;
        if (!on_time) pdl_log::error($sformatf("row start and release missed their clocks for delay %0d",
                                               delays[i]));
        host.wait_free(8, 40_000, done);
        if (!done) pdl_log::error("slot 8 not FREE after its release");

        // A beat taken after the release is always a slot error. One taken
        // before it or in its clock may be discarded with or without the flag.
        host.irq_status(status);
        host.apb.read(RegErrInfo, info);
        host.apb.read(RegErrPos, position);
        pdl_log::info($sformatf("delay %0d: IRQ_STATUS 0x%02h ERR_INFO 0x%08h ERR_POS 0x%08h",
                                delays[i], status, info, position));
        if (delays[i] < 0 &&
            (!status[IrqWrSlotErr] || info != {10'b0, 2'b0, 1'b0, 3'd2, 4'b0, 4'd8, 4'b0, 4'(IrqWrSlotErr + 1)} ||
             position != {6'b0, 10'(beat.y), 6'b0, 10'd0}))
          pdl_log::error("a row start taken after its slot's RELEASE was not flagged as a slot error");
        host.clear_irq(32'h0000_007E);

        // The same context writes a row of slot 9 that ends exactly at its
        // page end. Whether the row start of slot 8 reached the packer before
        // the release decides whether the context's page of slot 9 was
        // abandoned, and with a full page both cases take the same page next.
        kept.rows.push_back(i);
        geometry.row_positions(i, positions);
        if (!model.plan_r(positions.size(), 0, 0, rs))
          pdl_log::error("stimulus: no ranges fill the row to its page end");
        foreach (rs[k]) push(kept, rs[k]);
        push(kept, 0);
        if (kept.row_open || model.page_bit[2] != PageBits)
          pdl_log::error($sformatf("stimulus: row %0d of slot 9 ends at bit %0d of its page", i,
                                   model.page_bit[2]));
      end
      pdl_log::info($sformatf("%0d of %0d releases met their row start on time", hits,
                              delays.size()));

      // The slot errors were checked and cleared above, one by one
      scoreboard.slot_errors = 0;
      scoreboard.first_error_seen = 0;
      scoreboard.record_held = 1;
      host.apb.read(RegErrInfo, scoreboard.record_info);
      check_all();
      release_all();
    endtask

    // DR15

    // Reset with banks powered and acknowledges that fall up to 3,000 clocks
    // later; allocation and writing start at once after reset
    task reset_ack_test();
      pdl_geometry geometry = new(32, 640, 360, 0);
      pdl_picture first, second;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], powered;
      bit stopped;

      power_up(geometry);
      foreach (env.banks[b]) env.banks[b].fall_max = 3000;
      first = picture("first", geometry, pdl_picture::ContentMixed);
      second = picture("second", geometry, pdl_picture::ContentMixed);
      for (int s = 0; s < 6; s++) allocate_only(s);
      slots.push_back(0);
      env.wait_cycles(wake_latency + 8);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(0, geometry, first, contexts, rows, 1);
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none
      while (wr.accepted < 6000) @(negedge env.sys.clk_i);
      pdl_log::info($sformatf("reset with %0d banks requested", banks_requested()));

      wr.abort = 1;
      env.reset($urandom_range(8, 2));
      while (!stopped) @(negedge env.sys.clk_i);
      wr.flush();
      wr.abort = 0;
      restart_after_reset();

      // Configuration, allocation and the first beats without waiting
      bring_up(geometry, 0);
      irq_allowed[IrqLateWake] = 1;
      powered = 0;
      for (int b = 0; b < int'(NumBanks); b++) powered += env.bank_vif.pwr_ack_q[b];
      if (powered == 0) pdl_log::error("stimulus: every acknowledge fell before the allocation");
      pdl_log::info($sformatf("allocation with %0d acknowledges still high", powered));
      open_slot(2, 0);
      host.read_slot(2, view);
      pdl_log::info($sformatf("slot 2 got bank %0d at clock %0d", view.bank[0], pdl_log::cycle));
      assign_rows(2, geometry, second, contexts, rows, 1);
      wr.run();
      check_all();
      release_all();
    endtask

    function void restart_after_reset();
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      slots.delete();
      env.new_model();
      model = env.model;
      monitor.clear_counts();
    endfunction

    // DR18

    // Context 0's Cr block ends exactly at its page end and the fillers after
    // it need a page; context 1's next block needs one too and comes right
    // after on the port. The fillers' take must come first.
    task filler_take_test();
      pdl_geometry geometry = new(64, 1920, 1080, 0);
      pdl_pwr_stream first, second, both[$];
      int unsigned rs[$];
      int unsigned plane, x, y, real_count, fillers, target_index, last_row, count;
      pdl_ref_model::take_t filler_take, other_take;
      bit ok;

      power_up(geometry);
      open_slot(1);
      last_row = geometry.height_ctus - 1;
      first = new(0, 1, geometry);
      second = new(1, 1, geometry);
      first.rows.push_back(last_row);
      second.rows.push_back(0);

      // Group 10 of the last row is a bottom unit: Cr member 21 is real, 22 and 23 are fillers
      target_index = 10 * GroupBlocks + 21;
      real_count = 0;
      fillers = 0;
      for (int unsigned index = 0; index <= target_index; index++) begin
        if (model.position(last_row, index, plane, x, y)) real_count++;
        else fillers++;
      end
      if (!model.position(last_row, target_index, plane, x, y) || plane != 2)
        pdl_log::error("stimulus: member 21 of group 10 is not a real Cr block");
      if (model.position(last_row, target_index + 1, plane, x, y))
        pdl_log::error("stimulus: member 22 of group 10 is not a filler");

      for (int k = 0; k < 20; k++) push(second, random_range());
      steer_short(second, ok);
      if (!ok) pdl_log::error("stimulus: context 1 could not be steered");

      // The row start takes a fresh page, so the row runs from bit 0
      if (!model.plan_r(real_count, fillers * model.bit_depth, 0, rs))
        pdl_log::error("stimulus: no ranges end the Cr block at the page end");
      for (int k = 0; k < int'(rs.size()) - 1; k++) push(first, rs[k]);
      if (model.page_bit[0] + model.bit_depth + 16 * rs[$] != PageBits)
        pdl_log::error($sformatf("stimulus: Cr block would end at bit %0d",
                                 model.page_bit[0] + model.bit_depth + 16 * rs[$]));
      push(first, rs[$]);
      push(second, model.bit_depth);
      count = model.takes.size();
      filler_take = model.takes[count-2];
      other_take = model.takes[count-1];
      if (filler_take.ctx != 0 || other_take.ctx != 1)
        pdl_log::error($sformatf("stimulus: the model's last takes are by contexts %0d and %0d",
                                 filler_take.ctx, other_take.ctx));
      pdl_log::info($sformatf("fillers took page %0d, context 1 page %0d", filler_take.page,
                              other_take.page));
      both.push_back(first);
      both.push_back(second);
      writing = both;
      write_streams(0);
      check_all();
      release_all();
    endtask

    // RESET UNDER TRAFFIC

    // Writes, reads and APB in flight at reset, and every port tried in the
    // first clock after it
    task reset_ports_test();
      pdl_geometry geometry = new(16, 640, 368, Cfg.MaxBitDepth > 8);
      pdl_picture first, second;
      int unsigned rows[$], contexts[$];
      logic [31:0] value, status;
      bit stopped, done, id_read;

      power_up(geometry);
      first = picture("first", geometry, pdl_picture::ContentMixed);
      second = picture("second", geometry, pdl_picture::ContentMixed);
      open_slot(1);
      open_slot(2);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(1, geometry, first, contexts, rows, 1);
      wr.run();
      scoreboard.wait_watermark(1, drain_timeout);
      env.read_driver_on = 1;
      add_reads(1, geometry, 400);
      assign_rows(2, geometry, second, contexts, rows, 1);
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none
      while (wr.accepted < 3000) @(negedge env.sys.clk_i);

      // Reset, then a beat, a read on every port and an APB read in the first clock
      wr.abort = 1;
      env.reset($urandom_range(6, 2));
      foreach (env.rd.pending[p]) env.rd.pending[p].delete();
      foreach (env.rd.expected[p]) env.rd.expected[p].delete();
      restart_after_reset();
      for (int p = 0; p < int'(NumPorts); p++)
        env.rd.add(p, env.rd.request_of(1, 0, p, 0));
      id_read = 0;
      fork
        begin
          host.apb.read(RegId, value);
          id_read = 1;
        end
      join_none
      while (!stopped) @(negedge env.sys.clk_i);
      wr.flush();
      wr.abort = 0;
      send(2, 0, 0, 0, 0, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatSlotErr);
      while (!id_read) @(negedge env.sys.clk_i);
      host.wait_irq(1 << IrqWrSlotErr, 256, status);
      pdl_log::info($sformatf("IRQ_STATUS 0x%02h after the first beats", status));
      if (!status[IrqWrSlotErr]) pdl_log::error("no write slot error for a beat of a free slot");
      if (value != 32'h5044_4C01) pdl_log::error($sformatf("ID 0x%08h in the first APB read after reset", value));
      wait_reads(20_000);
      if (env.rd.error_responses < NumPorts)
        pdl_log::error($sformatf("%0d error responses for the reads of a freed slot",
                                 env.rd.error_responses));
      host.clear_irq(32'h0000_007E);
      env.wait_cycles(200);
      host.irq_status(status);
      if (status != 0) pdl_log::error($sformatf("IRQ_STATUS 0x%02h 200 clocks after a clear", status));
      env.new_model();
      model = env.model;
      scoreboard.record_held = 1;
      host.apb.read(RegErrInfo, scoreboard.record_info);
      wr.accepted = 0;
      host.apb.write(RegCntCtrl, 1);
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;

      // The whole picture again, read back
      bring_up(geometry, 0);
      open_slot(1);
      assign_rows(1, geometry, second, contexts, rows, 1);
      wr.run();
      scoreboard.wait_watermark(1, drain_timeout);
      add_reads(1, geometry, 800);
      wait_reads(100_000);
      check_all();
      release_all();
      wait_banks_off(20_000, done);
    endtask

    function void add_reads(int unsigned slot, pdl_geometry geometry, int unsigned count);
      for (int k = 0; k < int'(count); k++) begin
        int unsigned plane = $urandom_range(2, 0);
        int unsigned columns = plane == 0 ? geometry.width / 4 : geometry.width / 8;
        int unsigned lines = plane == 0 ? geometry.height / 4 : geometry.height / 8;
        env.rd.add($urandom_range(NumPorts - 1, 0),
                   env.rd.request_of(slot, plane, $urandom_range(columns - 1, 0),
                                     $urandom_range(lines - 1, 0)));
      end
    endfunction

    task wait_reads(int unsigned timeout);
      longint unsigned start = pdl_log::cycle;
      while (env.rd.busy() && pdl_log::cycle - start < timeout) @(negedge env.sys.clk_i);
      if (env.rd.busy())
        pdl_log::error($sformatf("%0d reads still outstanding after %0d clocks",
                                 env.rd.outstanding(), timeout));
    endtask

    // BANK-ON COUNTER

    // CNT_BANK_ON against the monitor while banks are on, after releases,
    // and after a clear
    task bank_on_test();
      pdl_geometry geometry = new(32, 640, 360, 0);
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      bit done;

      power_up(geometry);
      monitor.clear_counts();
      check_bank_on(0);
      image = picture("picture", geometry, pdl_picture::ContentMixed);
      open_slot(3);
      allocate_only(4);
      slots.push_back(4);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(3, geometry, image, contexts, rows, 1);
      wr.run();
      check_bank_on(2 * NumBanks);
      check_all();
      release_all();
      irq_allowed[IrqReleased] = 1;
      wait_banks_off(20_000, done);
      check_bank_on(0);

      // Clear while every bank is off, then count one picture's life again
      host.apb.write(RegCntCtrl, 1);
      monitor.clear_counts();
      wr.accepted = 0;
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      check_bank_on(0);
      open_slot(7);
      assign_rows(7, geometry, image, contexts, rows, 1);
      wr.run();
      check_all();
      release_all();
      wait_banks_off(20_000, done);
      check_bank_on(0);
    endtask

    virtual task run();
      case (env.test_name)
        "pwr_target1", "pwr_dr8_takes", "pwr_cfg_boundary",
            "pwr_release_waking", "pwr_unused_bank", "pwr_late_wake", "pwr_pool_empty",
            "pwr_release_waiting", "pwr_release_rowstart", "pwr_reset_ack", "pwr_filler_take",
            "pwr_reset_ports", "pwr_bank_on":
        start_monitor();
        default: ;
      endcase
      case (env.test_name)
        "pwr_target1": target1_test(16, 4);
        "pwr_dr8_takes": dr8_test();
        "pwr_cfg_boundary": cfg_boundary_test();
        "pwr_release_waking": release_waking_test();
        "pwr_unused_bank": unused_bank_test();
        "pwr_late_wake": late_wake_test();
        "pwr_pool_empty": pool_empty_test(0);
        "pwr_release_waiting": pool_empty_test(1);
        "pwr_release_rowstart": release_rowstart_test();
        "pwr_reset_ack": reset_ack_test();
        "pwr_filler_take": filler_take_test();
        "pwr_reset_ports": reset_ports_test();
        "pwr_bank_on": bank_on_test();
        default: super.run();
      endcase
    endtask
  endclass
