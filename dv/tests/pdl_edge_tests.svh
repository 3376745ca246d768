  class pdl_edge_tests extends pdl_life_tests;

    function new(pdl_env env);
      super.new(env);
    endfunction

    // COMMON STEPS

    function void set_wake(int unsigned bank, int unsigned clocks);
      env.banks[bank].wake_min = clocks;
      env.banks[bank].wake_max = clocks;
    endfunction

    // Clocks until the port has taken no beat for the given run
    task wait_port_quiet(int unsigned run);
      longint unsigned taken = wr.accepted;
      int unsigned quiet = 0;
      while (quiet < run) begin
        @(negedge env.sys.clk_i);
        if (wr.accepted != taken) begin
          taken = wr.accepted;
          quiet = 0;
        end else begin
          quiet++;
        end
      end
    endtask

    // STALLED BEATS OF A REUSED SLOT

    // Beats for FREE slot 9 are the last two the port takes while the write
    // path waits for a late bank. Slot 9 is allocated, released and allocated
    // again before the bank wakes. The beats were taken before the release, so
    // they must be discarded and never reach the second picture of the slot.
    task stalled_beat_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_pwr_stream first, second, reused[2];
      pdl_slot_view view;
      pdl_wr_beat_t beat;
      logic [31:0] info;
      longint unsigned presented, depth, earlier;
      bit first_done, second_done, done;

      power_up(geometry);
      irq_required[IrqLateWake] = 1;
      irq_allowed[IrqLateWake] = 1;
      irq_allowed[IrqWrSlotErr] = 1;
      foreach (env.banks[b]) set_wake(b, 16);
      set_wake(0, 4096);
      set_wake(1, 4096);

      // Beats the block takes while its first page take waits for a bank
      earlier = wr.accepted;
      open_slot(1, 0);
      first = new(0, 1, geometry);
      first.rows.push_back(0);
      first_done = 0;
      fork
        begin
          while (!first.done()) push(first, random_range());
          first_done = 1;
        end
      join_none
      wait_port_quiet(256);
      depth = wr.accepted - earlier;
      host.read_slot(1, view);
      if (view.bank[0] != 0 || env.bank_vif.pwr_ack_q[0] || depth < 6)
        pdl_log::error($sformatf("stimulus: slot 1 on bank %0d, %0d beats taken before the port held",
                                 view.bank[0], depth));
      pdl_log::info($sformatf("the port holds after %0d beats while a page take waits", depth));
      while (!first_done) @(negedge env.sys.clk_i);

      // The same wait for slot 2, with row starts of slot 9 from contexts 2
      // and 3 taken last
      open_slot(2, 0);
      host.read_slot(2, view);
      if (view.bank[0] != 1)
        pdl_log::error($sformatf("stimulus: slot 2 got bank %0d, not the late bank 1", view.bank[0]));
      second = new(1, 2, geometry);
      second.rows.push_back(0);
      for (int k = 0; k + 2 < int'(depth); k++) begin
        presented = pdl_log::cycle;
        push(second, random_range());
        if (pdl_log::cycle - presented > 64)
          pdl_log::error($sformatf("stimulus: beat %0d of slot 2 waited %0d clocks", k,
                                   pdl_log::cycle - presented));
      end
      foreach (reused[i]) begin
        reused[i] = new(2 + i, 9, geometry);
        reused[i].rows.push_back(i);
        beat = reused[i].next();
        beat.samples = noise.block_with_range(model.bit_depth);
        presented = pdl_log::cycle;
        send_beat(beat);
        if (pdl_log::cycle - presented > 64)
          pdl_log::error($sformatf("stimulus: the beat of context %0d for slot 9 waited %0d clocks",
                                   2 + i, pdl_log::cycle - presented));
      end

      // The next beat of slot 2 must wait, so the beats for slot 9 stay inside
      // the block until they are discarded
      earlier = wr.accepted;
      second_done = 0;
      fork
        begin
          while (!second.done()) push(second, random_range());
          second_done = 1;
        end
      join_none
      env.wait_cycles(32);
      if (wr.accepted != earlier)
        pdl_log::error("stimulus: the port took another beat after the beats for slot 9");

      allocate_only(9);
      env.wait_cycles(16);
      release_and_note(9);
      host.wait_free(9, 3000, done);
      if (!done) pdl_log::error("slot 9 not FREE after its release");
      allocate_only(9);
      slots.push_back(9);
      if (env.bank_vif.pwr_ack_q[1])
        pdl_log::error("stimulus: bank 1 woke before slot 9 was allocated again");
      while (!second_done) @(negedge env.sys.clk_i);

      // The second picture of slot 9 from the same contexts and rows
      foreach (reused[i]) begin
        reused[i] = new(2 + i, 9, geometry);
        reused[i].rows.push_back(i);
        while (!reused[i].done()) push(reused[i], random_range());
      end

      // The first error is the late wake of slot 1. The beats for slot 9 may
      // or may not have been flagged, so the model's slot errors are not required.
      host.apb.read(RegErrInfo, info);
      if (info[3:0] != IrqLateWake + 1)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected the late wake of slot 1", info));
      scoreboard.slot_errors = 0;
      scoreboard.first_error_seen = 0;
      scoreboard.record_held = 1;
      scoreboard.record_info = info;
      check_all();
      release_all();
    endtask

    // UNUSED BANK DURING A RELEASE

    // Slot 3 crosses the wake threshold and completes inside its first bank
    // while the release of slot 6 waits for its bank's acknowledge to fall.
    // The bank taken ahead for slot 3 must be powered down in that wait,
    // because the acknowledge of that bank is its only condition.
    task unused_during_release_test();
      pdl_geometry geometry = new(16, 960, 544, 0);
      pdl_pwr_stream stream;
      pdl_slot_view view;
      int unsigned target_left, blocks, sent, r, ahead, held;
      longint unsigned used, wanted, start;
      int want;
      bit done;

      power_up(geometry);
      allocate_only(6);
      open_slot(3);
      host.read_slot(6, view);
      held = view.bank[0];

      // Slot 3 up to its last commit, ending with its current bank below the threshold
      stream = new(2, 3, geometry);
      for (int row = 0; row < int'(geometry.height_ctus); row++) stream.rows.push_back(row);
      target_left = threshold / 2;
      blocks = geometry.stream_length() * geometry.height_ctus;
      sent = 0;
      while (!(stream.commit_next() && stream.rows.size() == 0)) begin
        if (stream.commit_next()) begin
          push(stream, 0);
          continue;
        end
        used = longint'(model.free_page[3] - geometry.table_pages) * PageBits - room(2, 3);
        wanted = longint'(model.bank_pages - geometry.table_pages - target_left) * PageBits -
            PageBits / 2;
        want = wanted > used ? int'((wanted - used) / (blocks - sent)) : 0;
        r = want > int'(model.bit_depth) ? (want - int'(model.bit_depth) + 8) / 16 : 0;
        if (r > model.bit_depth) r = model.bit_depth;
        push(stream, r);
        sent++;
      end
      host.read_slot(3, view);
      if (view.chain_len != 2 || model.current_chain[3] != 0)
        pdl_log::error($sformatf("stimulus: slot 3 has %0d chain banks and writes chain bank %0d",
                                 view.chain_len, model.current_chain[3]));
      ahead = view.bank[1];
      start = pdl_log::cycle;
      while (!env.bank_vif.pwr_ack_q[ahead] && pdl_log::cycle - start < 8192)
        @(negedge env.sys.clk_i);
      if (!env.bank_vif.pwr_ack_q[ahead])
        pdl_log::error($sformatf("stimulus: bank %0d taken ahead never acknowledged", ahead));

      // Release slot 6 and hold it at its last step
      env.banks[held].fall_min = 12_000;
      env.banks[held].fall_max = 12_000;
      release_and_note(6);
      start = pdl_log::cycle;
      while (env.bank_vif.pwr_req_q[held] && pdl_log::cycle - start < 8192)
        @(negedge env.sys.clk_i);
      if (env.bank_vif.pwr_req_q[held])
        pdl_log::error($sformatf("stimulus: the release of slot 6 never lowered bank %0d", held));

      // The last commit completes slot 3
      push(stream, 0);
      start = pdl_log::cycle;
      while (env.bank_vif.pwr_req_q[ahead] && env.bank_vif.pwr_ack_q[held])
        @(negedge env.sys.clk_i);
      if (env.bank_vif.pwr_req_q[ahead])
        pdl_log::error($sformatf("bank %0d taken ahead for slot 3 stayed powered while the release of slot 6 waited",
                                 ahead));
      else
        pdl_log::info($sformatf("bank %0d taken ahead lowered %0d clocks after the last commit",
                                ahead, pdl_log::cycle - start));
      host.wait_free(6, 20_000, done);
      if (!done) pdl_log::error("slot 6 not FREE after its release");
      check_all();
      release_all();
    endtask

    // Reached from the dispatch of pdl_top_test for the tests of edge_tests.list
    task run_edge();
      case (env.test_name)
        "wr_stalled_beat_reused_slot": begin
          start_monitor();
          stalled_beat_test();
        end
        "pwr_unused_during_release": begin
          start_monitor();
          unused_during_release_test();
        end
        default: pdl_log::error($sformatf("unknown test %s", env.test_name));
      endcase
    endtask
  endclass
