  `include "pdl_life_monitor.svh"
  `include "pdl_wr_timing.svh"
  `include "pdl_coverage.svh"

  class pdl_life_tests extends pdl_pwr_tests;
    pdl_life_monitor counts;
    pdl_coverage     coverage;
    pdl_wr_timing    timing;
    bit              feeding;  // a class member, so that forked threads see it change

    // Write bounds of the bank scheduler, in clocks
    localparam int unsigned PipeBeats = 10;
    localparam int unsigned PackOutDepth = 8;
    localparam int unsigned StageDepth = 4;
    localparam int unsigned PoolDepth = 16;
    localparam int unsigned AgeLimit = 64;
    localparam int unsigned WriteBound = 40 + 3 * PipeBeats + PackOutDepth + 2 * StageDepth +
        2 * PoolDepth + AgeLimit;
    localparam int unsigned WakeBound = 2 * (StageDepth + PoolDepth) + 2;
    localparam int unsigned CommitBound = 40 + 3 * PipeBeats + PackOutDepth + 2 * StageDepth +
        2 * PoolDepth + NumCtx;

    // Last beat taken by offer()
    longint unsigned offer_cycle;
    int unsigned     offer_slot;

    function new(pdl_env env);
      super.new(env);
      counts = new(env.sys, env.wr_vif, env.rd_vif, env.bank_vif, NumPorts, NumBanks);
      coverage = new();
      timing = new(env.sys, env.wr_vif, env.bank_vif, NumBanks);
      feeding = 0;
      offer_cycle = 0;
      offer_slot = 0;
    endfunction

    // COMMON STEPS

    // A command takes effect at the edge that ends its access phase. The APB
    // driver returns on the falling edge after it, when the port monitors have
    // already recorded that edge, so the model follows a moment later and
    // transfers in the command's own clock still see the old state.
    task past_edge();
      #0.1;
    endtask

    function pdl_wr_beat_t beat_of(int unsigned ctx, int unsigned slot, int unsigned position,
                                   pdl_picture image);
      return beat_at(ctx, slot, position >> 20, (position >> 10) & 10'h3FF, position & 10'h3FF,
                     image);
    endfunction

    function pdl_wr_beat_t commit_of(int unsigned ctx, int unsigned slot, int unsigned row);
      pdl_wr_beat_t beat = '0;
      beat.commit = 1;
      beat.ctx = CtxW'(ctx);
      beat.slot = SlotW'(slot);
      beat.y = BlkYW'(row);
      return beat;
    endfunction

    // Offers a beat until the port takes it. The result the model must give is
    // decided in the clock the beat is taken, so a command in flight on APB
    // takes effect for it exactly as the specification orders them.
    task offer(pdl_wr_beat_t beat, output bit slot_live);
      int expected;
      env.wr_vif.valid = 1;
      env.wr_vif.beat = beat;
      do begin
        @(negedge env.sys.clk_i);
        if (env.wr_vif.stall_q) wr.stall_cycles++;
      end while (!env.wr_vif.fire_q);
      slot_live = model.allocated[beat.slot];
      expected = slot_live ? pdl_ref_model::BeatOk : pdl_ref_model::BeatSlotErr;
      offer_cycle = pdl_log::cycle;
      offer_slot = beat.slot;
      wr.accepted++;
      scoreboard.beat_accepted(beat, expected);
      wr.idle();
    endtask

    task allocate_now(int unsigned slot);
      host.allocate(slot);
      past_edge();
      model.allocate(slot);
      slots.push_back(slot);
      coverage.sample_slot(pdl_coverage::SlotAllocate);
    endtask

    // A row start taken the given number of clocks before the edge at which
    // ALLOC of its slot takes effect, 0 for the ALLOC's own clock. Such a beat
    // may be written or dropped, so its outcome is read from IRQ_STATUS once
    // it has passed the packer and then checked in full: a dropped beat is
    // flagged, recorded and counted, and a written one must appear in the
    // layout and leave its context at the next position.
    task alloc_beat(pdl_wr_beat_t beat, int unsigned slot, int unsigned lead,
                    output bit taken_early, output bit written);
      int unsigned present, setup, taken_at, alloc_at, clock;
      logic [31:0] status;
      bit rearmed;
      host.irq_status(status);
      rearmed = (status & 32'h7E) == 0;
      if (status[IrqWrSlotErr]) pdl_log::error("stimulus: WR_SLOT_ERR set before an ALLOC");
      present = lead == 0 ? 1 : 0;
      setup = lead == 0 ? 0 : lead - 1;
      taken_at = 0;
      alloc_at = 0;
      host.apb.lock.get();
      for (clock = 0; alloc_at == 0 && clock < present + setup + 8; clock++) begin
        if (clock == present) begin
          env.wr_vif.valid = 1;
          env.wr_vif.beat = beat;
        end
        if (clock == setup) apb_setup(RegAlloc, slot);
        if (clock == setup + 1) host.apb.vif.penable = 1;
        @(negedge env.sys.clk_i);
        if (clock >= present && env.wr_vif.stall_q) wr.stall_cycles++;
        if (clock >= present && env.wr_vif.fire_q && taken_at == 0) begin
          taken_at = clock + 1;
          wr.idle();
        end
        if (host.apb.vif.done_q && alloc_at == 0) begin
          alloc_at = clock + 1;
          if (host.apb.vif.pslverr_q) pdl_log::error($sformatf("ALLOC of slot %0d: PSLVERR", slot));
          host.apb.idle();
        end
      end
      if (alloc_at == 0) pdl_log::error($sformatf("ALLOC of slot %0d not done", slot));
      host.apb.idle();
      host.apb.lock.put();
      while (taken_at == 0) begin
        @(negedge env.sys.clk_i);
        clock++;
        if (env.wr_vif.stall_q) wr.stall_cycles++;
        if (env.wr_vif.fire_q) begin
          taken_at = clock;
          wr.idle();
        end
      end
      taken_early = taken_at <= alloc_at;
      if (taken_at == alloc_at) coverage.sample_meet(pdl_coverage::MeetBeatAlloc);
      wr.accepted++;
      slots.push_back(slot);
      coverage.sample_slot(pdl_coverage::SlotAllocate);

      // A beat taken after the ALLOC must be written
      if (!taken_early) begin
        model.allocate(slot);
        scoreboard.beat_accepted(beat, pdl_ref_model::BeatOk);
        written = 1;
        return;
      end

      // The beat reaches the packer within six clocks
      env.wait_cycles(32);
      host.irq_status(status);
      written = !status[IrqWrSlotErr];
      pdl_log::info($sformatf("row start taken %0d clocks before its ALLOC: %s", alloc_at - taken_at,
                              written ? "written" : "dropped"));
      if (written) begin
        model.allocate(slot);
        scoreboard.beat_accepted(beat, pdl_ref_model::BeatOk);
        return;
      end
      scoreboard.beat_accepted(beat, pdl_ref_model::BeatSlotErr);
      model.allocate(slot);

      // With RD_ERR still set the record keeps an earlier error
      if (rearmed) begin
        expect_record(IrqWrSlotErr, 1, slot, beat.ctx, beat.plane, beat.x, beat.y,
                      "row start dropped at its ALLOC");
      end else begin
        scoreboard.first_error_seen = 0;
      end
    endtask

    task release_now(int unsigned slot, output int unsigned in_flight,
                     output int unsigned same_clock);
      host.release_slot(slot);
      past_edge();
      release_taken(slot, in_flight, same_clock);
    endtask

    // A port that has reads in flight and fewer than 32 takes a read below the
    // watermark in the clock it is presented. The read of the slot is therefore
    // presented in the access phase of the RELEASE on such a port, and both
    // meet at one edge whatever the read timing. Responses are held until that
    // edge so that the port cannot empty before it.
    task release_with_read(int unsigned slot, int unsigned port, pdl_rd_req_t ahead[$],
                           pdl_rd_req_t request, output int unsigned in_flight,
                           output int unsigned same_clock, output bit met);
      int unsigned ready_percent = rd.rsp_ready_percent, presented_with;
      longint unsigned start = pdl_log::cycle;
      pdl_rd_item_t item;

      // Responses held, then the reads ahead taken by the port
      rd.rsp_ready_percent = 0;
      foreach (ahead[i]) rd.add(port, ahead[i]);
      do begin
        @(negedge env.sys.clk_i);
        past_edge();
      end while ((rd.pending[port].size() != 0 || env.rd_vif.rsp_ready[port]) &&
                 pdl_log::cycle - start < 4000);
      presented_with = rd.expected[port].size();
      if (rd.pending[port].size() != 0 || presented_with == 0 || presented_with >= 32)
        pdl_log::error($sformatf(
                       "stimulus: port %0d holds %0d reads and has %0d in flight before the RELEASE",
                       port, rd.pending[port].size(), presented_with));

      // RELEASE setup, then the read with the access phase
      host.apb.lock.get();
      apb_setup(RegRelease, slot);
      @(negedge env.sys.clk_i);
      past_edge();
      host.apb.vif.penable = 1;
      item.request = request;
      item.probe = 0;
      rd.pending[port].push_back(item);
      env.rd_vif.req_valid[port] = 1;
      env.rd_vif.req[port] = request;
      @(negedge env.sys.clk_i);
      past_edge();
      if (!host.apb.vif.done_q) pdl_log::error($sformatf("RELEASE of slot %0d not done", slot));
      if (host.apb.vif.pslverr_q) pdl_log::error($sformatf("RELEASE of slot %0d: PSLVERR", slot));
      host.apb.idle();
      host.apb.lock.put();

      met = env.rd_vif.req_fire_q[port] && rd.expected[port].size() != 0 &&
            rd.expected[port][$].request == request &&
            rd.expected[port][$].accepted_cycle == pdl_log::cycle;
      if (met)
        pdl_log::info($sformatf("RELEASE of slot %0d met a read on port %0d with %0d in flight", slot,
                                port, presented_with));
      release_taken(slot, in_flight, same_clock);
      rd.rsp_ready_percent = ready_percent;
    endtask

    // Reads of the slot still unanswered, heads held at its watermark and
    // contexts inside it, all taken at the edge of the RELEASE
    task release_taken(int unsigned slot, output int unsigned in_flight,
                       output int unsigned same_clock);
      bit held = 0, mid_row = 0;
      in_flight = 0;
      same_clock = 0;
      for (int p = 0; p < int'(NumPorts); p++) begin
        for (int i = 0; i < rd.expected[p].size(); i++)
          if (rd.expected[p][i].request.slot == slot && !rd.expected[p][i].err) in_flight++;
        if (env.rd_vif.req_fire_q[p] && rd.expected[p].size() != 0 &&
            rd.expected[p][$].request.slot == slot && rd.expected[p][$].accepted_cycle == pdl_log::cycle)
          same_clock++;
        if (coverage.held_at_watermark(env, p) && rd.pending[p][0].request.slot == slot) held = 1;
      end
      for (int c = 0; c < int'(NumCtx); c++)
        if (model.row_open[c] && model.row_slot[c] == slot) mid_row = 1;
      if (offer_cycle == pdl_log::cycle && offer_slot == slot)
        coverage.sample_meet(pdl_coverage::MeetBeatRelease);
      if (same_clock != 0) coverage.sample_meet(pdl_coverage::MeetReadRelease);
      model.release_slot(slot);
      forget_slot(slot);
      coverage.sample_slot(pdl_coverage::SlotRelease);
      coverage.sample_release(in_flight, held, mid_row);
    endtask

    task wait_released(int unsigned slot, int unsigned timeout = 40_000);
      bit done;
      host.wait_free(slot, timeout, done);
      if (!done) pdl_log::error($sformatf("slot %0d not FREE %0d clocks after its release", slot,
                                          timeout));
      else coverage.sample_slot(pdl_coverage::SlotFreed);
    endtask

    // The DUT counters and the testbench counts restart at the edge of the clear
    task clear_counters();
      host.apb.write(RegCntCtrl, 1);
      past_edge();
      counts.clear();
      wr.accepted = 0;
      requests_base = rd.requests;
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
    endtask

    function void set_wake(int unsigned low, int unsigned high);
      foreach (env.banks[b]) begin
        env.banks[b].wake_min = low;
        env.banks[b].wake_max = high;
      end
    endfunction

    task mark_table_banks(pdl_geometry geometry);
      pdl_slot_view view;
      counts.table_bank.delete();
      counts.table_words = geometry.table_pages * PageWords;
      foreach (slots[i]) begin
        host.read_slot(slots[i], view);
        counts.table_bank[view.bank[0]] = 1;
      end
    endtask

    // ERROR RECORD AND INTERRUPT LINE

    task expect_record(pdl_irq_e kind, bit fields, int unsigned slot, int unsigned source,
                       int unsigned plane, int unsigned x, int unsigned y, string what,
                       bit check_plane = 1);
      logic [31:0] status, info, position;
      host.wait_irq(32'(1) << kind, 2000, status);
      if (!status[kind])
        pdl_log::error($sformatf("%s: IRQ_STATUS 0x%02h without bit %0d", what, status, kind));
      host.apb.read(RegErrInfo, info);
      host.apb.read(RegErrPos, position);
      if (info[3:0] != 4'(kind + 1))
        pdl_log::error($sformatf("%s: ERR_INFO 0x%08h, expected code %0d", what, info, kind + 1));
      if (!fields) begin
        if (info[11:8] != 0)
          pdl_log::error($sformatf("%s: ERR_INFO 0x%08h names slot %0d", what, info, info[11:8]));
        return;
      end
      if (info[11:8] != 4'(slot) || info[18:16] != 3'(source) ||
          (check_plane && info[21:20] != 2'(plane)) || position[9:0] != 10'(x) ||
          position[25:16] != 10'(y))
        pdl_log::error($sformatf(
                       "%s: ERR_INFO 0x%08h ERR_POS 0x%08h, expected slot %0d source %0d plane %0d x %0d y %0d",
                       what, info, position, slot, source, plane, x, y));
    endtask

    // irq_o against IRQ_STATUS and IRQ_ENABLE, two clocks after the enable write
    task check_line(logic [31:0] enable, string what);
      logic [31:0] status;
      bit expected;
      host.apb.write(RegIrqEnable, enable);
      env.wait_cycles(2);
      host.irq_status(status);
      expected = (status & enable & 32'h7F) != 0;
      if (env.apb_vif.irq !== expected)
        pdl_log::error($sformatf("%s: irq_o %0b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", what,
                                 env.apb_vif.irq, status, enable));
    endtask

    // The bit raises irq_o only while enabled, and W1C clears it and nothing else
    task check_irq_bit(pdl_irq_e kind, string what);
      logic [31:0] status, after, info_before, info_after;
      logic [31:0] mask = 32'(1) << kind;
      check_line(0, what);
      check_line(mask, what);
      check_line(32'h7F & ~mask, what);
      check_line(mask, what);
      host.irq_status(status);
      host.apb.read(RegErrInfo, info_before);
      host.clear_irq(32'h7F & ~mask & ~status);
      host.irq_status(after);
      if (!after[kind]) pdl_log::error($sformatf("%s: bit %0d cleared by a write of zero", what, kind));
      host.clear_irq(mask);
      host.irq_status(after);
      if (after[kind] || (after & ~mask) != (status & ~mask))
        pdl_log::error($sformatf("%s: IRQ_STATUS 0x%02h after clearing bit %0d of 0x%02h", what,
                                 after, kind, status));
      env.wait_cycles(2);
      if (env.apb_vif.irq !== 1'b0 && (after & mask) == 0)
        pdl_log::error($sformatf("%s: irq_o high after the enabled bit was cleared", what));
      host.apb.read(RegErrInfo, info_after);
      if (info_after != info_before)
        pdl_log::error($sformatf("%s: ERR_INFO 0x%08h changed to 0x%08h by the clear", what,
                                 info_before, info_after));
      host.apb.write(RegIrqEnable, 0);
    endtask

    // The scoreboard's error bookkeeping starts again from a cleared IRQ_STATUS,
    // with ERR_INFO keeping its last record
    task forget_errors(logic [31:0] mask = 32'h7E);
      host.clear_irq(mask);
      scoreboard.first_error_seen = 0;
      scoreboard.order_errors = 0;
      scoreboard.slot_errors = 0;
      scoreboard.record_held = 1;
      host.apb.read(RegErrInfo, scoreboard.record_info);
    endtask

    // Registers that no rejected access may change
    task snapshot(ref logic [31:0] values[$]);
      logic [ApbAddrW-1:0] fixed[13] = '{RegCtrl, RegSeqCfg, RegPicSize, RegWakeLatency,
                                         RegFillRate, RegWakeThreshold, RegGeometry, RegSlotState,
                                         RegReleased, RegIrqStatus, RegIrqEnable, RegErrInfo,
                                         RegErrPos};
      logic [ApbAddrW-1:0] addrs[$];
      logic [31:0] value;
      foreach (fixed[i]) addrs.push_back(fixed[i]);
      for (int s = 0; s < int'(NumSlots); s++) addrs.push_back(host.slot_reg(s, RegSlotInfo));
      values.delete();
      foreach (addrs[i]) begin
        host.apb.read(addrs[i], value);
        values.push_back(value);
      end
    endtask

    task rejected(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] data, string what,
                  pdl_coverage::error_e kind);
      logic [31:0] old_values[$], new_values[$];
      logic [31:0] value;
      snapshot(old_values);
      if (write) host.apb.write(addr, data, 1);
      else host.apb.read(addr, value, 1);
      snapshot(new_values);
      foreach (old_values[i])
        if (old_values[i] != new_values[i])
          pdl_log::error($sformatf("%s: register %0d of the snapshot went from 0x%08h to 0x%08h",
                                   what, i, old_values[i], new_values[i]));
      coverage.sample_error(kind);
    endtask

    // Threshold of exactly the given pages, with FILL_RATE at its largest
    function int unsigned latency_for(int unsigned pages);
      longint unsigned bits = longint'(pages - NumCtx - 2) * PageBits - pdl_host::run_ahead * 128 + 1;
      return int'((bits + 510) / 511);
    endfunction

    // TESTS

    // DR3: the release of a picture with reads in flight, a head held at its
    // watermark and a context in the middle of a row, then the slot again
    task dr3_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture old_picture, new_picture, other;
      int unsigned rows[$], contexts[$], positions[$];
      pdl_rd_req_t old_reads[$];
      pdl_rd_req_t request;
      int unsigned in_flight, same_clock, state;
      int unsigned x_slot = 4, y_slot = 9, last_ctx = NumCtx - 1;
      logic [31:0] value;
      start_reads(geometry);
      old_picture = picture("old", geometry, pdl_picture::ContentRandom);
      new_picture = picture("new", geometry, pdl_picture::ContentFull);
      other = picture("other", geometry, pdl_picture::ContentMixed);
      open_slot(y_slot, 0);
      open_slot(x_slot);

      // Rows 0 to 3 of both pictures
      all_rows(geometry, rows, 0, 3);
      contexts.push_back(0);
      contexts.push_back(2);
      assign_rows(x_slot, geometry, old_picture, contexts, rows, 0);
      contexts.delete();
      contexts.push_back(last_ctx);
      assign_rows(y_slot, geometry, other, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(x_slot, drain_timeout);
      scoreboard.wait_watermark(y_slot, drain_timeout);

      // Context 1 stops a third of the way into row 4 of X
      geometry.row_positions(4, positions);
      for (int i = 0; i < int'(positions.size()) / 3; i++)
        wr.send(beat_of(1, x_slot, positions[i], old_picture), pdl_ref_model::BeatOk);
      env.wait_cycles(200);

      // Port 0 holds a read of row 6, with reads of both pictures behind it.
      // The other ports fill up with reads of X whose responses are slow to go.
      rd.rsp_ready_percent = 2;
      rd.add(0, block_in_row(x_slot, 6));
      repeat (6) rd.add(0, block_in_row(x_slot, $urandom_range(3, 0)));
      repeat (6) rd.add(0, block_in_row(y_slot, $urandom_range(3, 0)));
      for (int p = 1; p < int'(NumPorts); p++) begin
        repeat (40) begin
          request = block_in_row(x_slot, $urandom_range(3, 0));
          old_reads.push_back(request);
          rd.add(p, request);
        end
      end
      env.wait_cycles(800);
      if (rd.expected[0].size() != 0 || rd.pending[0].size() != 13)
        pdl_log::error($sformatf("port 0 took %0d requests with its head held",
                                 13 - rd.pending[0].size()));

      release_now(x_slot, in_flight, same_clock);
      pdl_log::info($sformatf("X released with %0d reads in flight", in_flight));
      if (in_flight == 0) pdl_log::error("no read of X was in flight at its release");
      if (model.row_open[1]) pdl_log::error("model kept context 1 in the released picture");
      host.slot_state(x_slot, state);
      pdl_log::info($sformatf("X state %0d after the release command", state));

      // New reads of X are answered with errors, in order behind the old ones
      for (int p = 1; p < int'(NumPorts); p++) repeat (8) rd.add(p, random_block(x_slot));
      env.wait_cycles(300);
      rd.rsp_ready_percent = 70;
      drain(100_000);
      wait_released(x_slot);
      host.apb.read(RegReleased, value);
      if (!value[x_slot]) pdl_log::error($sformatf("RELEASED 0x%04h without slot %0d", value, x_slot));

      // Context 1 moves to Y without a row start error
      all_rows(geometry, rows, 4);
      contexts.delete();
      contexts.push_back(1);
      assign_rows(y_slot, geometry, other, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(y_slot, drain_timeout);
      host.irq_status(value);
      if (value[IrqWrOrderErr] || value[IrqWrSlotErr])
        pdl_log::error($sformatf("IRQ_STATUS 0x%02h after context 1 moved to another picture", value));

      // X again, with other samples. Reads of the blocks cached before the
      // release wait for the new rows and must carry the new samples.
      allocate_now(x_slot);
      env.wait_cycles(wake_latency + 8);
      for (int p = 0; p < int'(NumPorts); p++) begin
        for (int i = 0; i < 24; i++) begin
          if (i % 2 == 0 && old_reads.size() != 0)
            rd.add(p, old_reads[$urandom_range(old_reads.size() - 1, 0)]);
          else rd.add(p, block_in_row(x_slot, i % geometry.height_ctus));
        end
      end
      all_rows(geometry, rows);
      contexts.delete();
      contexts.push_back(1);
      contexts.push_back(2);
      assign_rows(x_slot, geometry, new_picture, contexts, rows, 1);
      wr.run();
      drain(100_000);
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqRdErr] = 1;
      check_all();
      close_reads(1);
      release_all();
    endtask

    // One row of the error table at a time, with its record and interrupt line
    task errors_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture image;
      int unsigned positions[$], rows[$], contexts[$];
      int unsigned last = NumPorts - 1, state, in_flight, same_clock;
      int unsigned data_pages, ports[$];
      longint unsigned stalls, taken;
      logic [31:0] value, late_before, late_after, held_before, held_after;
      longint unsigned held_count[2], not_ready_count[2];
      pdl_slot_view view;
      bit stopped;
      start_reads(geometry);
      image = picture("picture", geometry, pdl_picture::ContentRandom);
      rd.rsp_ready_percent = 100;
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqLateWake] = 1;
      check_line(0, "after reset");

      // Write slot error
      send(2, 9, 1, 3, 5, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatSlotErr);
      expect_record(IrqWrSlotErr, 1, 9, 2, 1, 3, 5, "beat for a free slot");
      coverage.sample_error(pdl_coverage::ErrWrSlot);

      // A later error of another kind leaves the record alone
      open_slot(5);
      send(1, 5, 0, 1, 0, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatOrderErr);
      expect_record(IrqWrSlotErr, 1, 9, 2, 1, 3, 5, "order error behind a slot error");
      check_irq_bit(IrqWrSlotErr, "write slot error");

      // Bit 2 still set: the next error is not recorded either
      send(3, 5, 0, 0, 4, 1, pdl_picture::ContentRandom, pdl_ref_model::BeatOrderErr);
      env.wait_cycles(50);
      host.apb.read(RegErrInfo, value);
      if (value[3:0] != IrqWrSlotErr + 1)
        pdl_log::error($sformatf("ERR_INFO 0x%08h replaced while an error bit was set", value));
      check_irq_bit(IrqWrOrderErr, "write order error");

      // Commit of a context with no open row keeps its own fields in the record
      send(3, 5, 2, 7, 1, 1, pdl_picture::ContentRandom, pdl_ref_model::BeatOrderErr);
      expect_record(IrqWrOrderErr, 1, 5, 3, 2, 7, 1, "commit with no open row");
      coverage.sample_error(pdl_coverage::ErrWrOrder);
      host.clear_irq(32'h7F);

      // A skipped position in row 0, then the row completed
      geometry.row_positions(0, positions);
      foreach (positions[i]) begin
        if (i == 9) begin
          wr.send(beat_of(0, 5, positions[i+1], image), pdl_ref_model::BeatOrderErr);
          expect_record(IrqWrOrderErr, 1, 5, 0, positions[i+1] >> 20,
                        (positions[i+1] >> 10) & 10'h3FF, positions[i+1] & 10'h3FF,
                        "skipped position");
          host.clear_irq(32'h7F);
        end
        wr.send(beat_of(0, 5, positions[i], image), pdl_ref_model::BeatOk);
      end
      wr.send(commit_of(0, 5, 0), pdl_ref_model::BeatOk);

      // A context number beyond the build, checked after the slot
      if (NumCtx < 8) begin
        send(NumCtx + 1, 5, 0, 0, 4, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatOrderErr);
        expect_record(IrqWrOrderErr, 1, 5, NumCtx + 1, 0, 0, 4, "context beyond the build");
        host.clear_irq(32'h7F);
        send(NumCtx + 1, 12, 0, 0, 4, 0, pdl_picture::ContentRandom, pdl_ref_model::BeatSlotErr);
        expect_record(IrqWrSlotErr, 1, 12, NumCtx + 1, 0, 0, 4,
                      "context beyond the build in a free slot");
        host.clear_irq(32'h7F);
      end

      // Read errors: a free slot, then outside the picture, then plane 3
      rd.add(last, rd.request_of(12, 2, 1, 1));
      drain(4000);
      expect_record(IrqRdErr, 1, 12, last, 2, 1, 1, "read of a free slot");
      coverage.sample_error(pdl_coverage::ErrRdSlot);
      check_irq_bit(IrqRdErr, "read error");
      rd.add(0, rd.request_of(5, 1, blocks_across(1) + 2, 0));
      drain(4000);
      expect_record(IrqRdErr, 1, 5, 0, 1, blocks_across(1) + 2, 0, "read beyond the right edge");
      coverage.sample_error(pdl_coverage::ErrRdOutside);
      host.clear_irq(32'h7F);
      rd.add(last, rd.request_of(5, 0, 2, blocks_down(0)));
      drain(4000);
      expect_record(IrqRdErr, 1, 5, last, 0, 2, blocks_down(0), "read below the picture");
      host.clear_irq(32'h7F);
      rd.add(1 % NumPorts, rd.request_of(5, 3, 1, 2));
      drain(4000);
      expect_record(IrqRdErr, 1, 5, 1 % NumPorts, 3, 1, 2, "read of plane 3", 0);
      host.clear_irq(32'h7F);

      // Late wake: a picture written as soon as it is allocated, every wake 4,096 clocks
      set_wake(4096, 4096);
      host.counter(RegCntLateWakes, late_before);
      stalls = wr.stall_cycles;
      open_slot(6, 0);
      env.wait_cycles(16);
      set_wake(0, env.wake_max);
      all_rows(geometry, rows, 0, 0);
      contexts.delete();
      contexts.push_back(2);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      expect_record(IrqLateWake, 0, 0, 0, 0, 0, 0, "first beat before the bank woke");
      coverage.sample_error(pdl_coverage::ErrLateWake);
      host.counter(RegCntLateWakes, late_after);
      if (late_after - late_before != 1)
        pdl_log::error($sformatf("CNT_LATE_WAKES went up by %0d for one stalled page take",
                                 late_after - late_before));
      if (wr.stall_cycles - stalls < 2000)
        pdl_log::error($sformatf("write port held for %0d clocks by a bank 4,096 clocks from waking",
                                 wr.stall_cycles - stalls));
      check_irq_bit(IrqLateWake, "late wake");

      // Threshold one page short of the first bank's data pages, then equal to them
      data_pages = bank_pages(Cfg) - geometry.table_pages;
      host.set_power(latency_for(data_pages - 1), 511);
      host.apb.read(RegGeometry, value);
      if (value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h with a threshold of %0d pages for %0d",
                                              value, data_pages - 1, data_pages));
      host.irq_status(value);
      if (value[IrqCfgErr]) pdl_log::error("CFG_ERR raised below the limit");
      host.set_power(latency_for(data_pages), 511);
      host.apb.read(RegGeometry, value);
      if (!value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h with a threshold of %0d pages for %0d",
                                               value, data_pages, data_pages));
      expect_record(IrqCfgErr, 0, 0, 0, 0, 0, 0, "threshold as large as the data pages");
      coverage.sample_error(pdl_coverage::ErrCfgThreshold);

      // The write port holds a beat until the threshold is corrected
      taken = wr.accepted;
      geometry.row_positions(1, positions);
      stopped = 0;
      fork
        begin
          foreach (positions[i]) wr.send(beat_of(3, 5, positions[i], image), pdl_ref_model::BeatOk);
          wr.send(commit_of(3, 5, 1), pdl_ref_model::BeatOk);
          stopped = 1;
        end
      join_none
      env.wait_cycles(500);
      if (wr.accepted != taken)
        pdl_log::error($sformatf("%0d beats taken under a configuration error", wr.accepted - taken));
      check_irq_bit(IrqCfgErr, "configuration error");
      host.set_power(wake_latency, 128);
      while (!stopped) @(negedge env.sys.clk_i);
      host.irq_status(value);
      if (value[IrqCfgErr]) pdl_log::error("CFG_ERR set again after the correction");

      // Held reads: port-clocks counted while the head waits, two lengths, one and two ports
      for (int run = 0; run < 2; run++) begin
        open_slot(7, 0);
        host.counter(RegCntHeldCycles, held_before);
        ports.delete();
        ports.push_back(0);
        if (run == 1) ports.push_back(last);
        counts.clear();
        foreach (ports[i]) rd.add(ports[i], rd.request_of(7, 0, 1, 1));
        env.wait_cycles(run == 0 ? 300 : 700);
        release_now(7, in_flight, same_clock);
        drain(4000);
        wait_released(7);
        host.counter(RegCntHeldCycles, held_after);
        held_count[run] = held_after - held_before;
        not_ready_count[run] = counts.not_ready_total();
        pdl_log::info($sformatf("CNT_HELD_CYCLES went up by %0d for %0d port-clocks not ready",
                                held_count[run], not_ready_count[run]));
        // The count starts once the request has been checked and ends when its
        // slot is released, so a few clocks per port are not held.
        if (held_count[run] > not_ready_count[run] ||
            held_count[run] + 8 * ports.size() < not_ready_count[run])
          pdl_log::error($sformatf("CNT_HELD_CYCLES up by %0d with %0d port-clocks not ready on %0d ports",
                                   held_count[run], not_ready_count[run], ports.size()));
      end
      host.clear_irq(32'h7F);

      // APB errors, each with a snapshot of the registers around it
      rejected(0, 12'h070, 0, "read of 0x070", pdl_coverage::ErrApbUnmapped);
      rejected(1, 12'h0FC, 32'hFFFF_FFFF, "write of 0x0FC", pdl_coverage::ErrApbUnmapped);
      rejected(0, 12'h200, 0, "read of 0x200", pdl_coverage::ErrApbUnmapped);
      rejected(1, 12'hFFC, 32'hFFFF_FFFF, "write of 0xFFC", pdl_coverage::ErrApbUnmapped);
      rejected(1, 12'h035, 32'h7F, "unaligned write", pdl_coverage::ErrApbUnmapped);
      rejected(1, RegAlloc, 5, "ALLOC of an allocated slot", pdl_coverage::ErrApbAllocBusy);
      coverage.sample_slot(pdl_coverage::SlotAllocRefusedAllocated);
      rejected(1, RegRelease, 12, "RELEASE of a free slot", pdl_coverage::ErrApbReleaseNotAllocated);
      coverage.sample_slot(pdl_coverage::SlotReleaseRefusedFree);
      rejected(1, RegSeqCfg, 32'h1, "SEQ_CFG with a slot allocated", pdl_coverage::ErrApbSequenceBusy);
      rejected(1, RegPicSize, 32'h0040_0040, "PIC_SIZE with a slot allocated",
               pdl_coverage::ErrApbSequenceBusy);

      // A release held at its last step by banks that are slow to power down
      host.read_slot(5, view);
      for (int e = 0; e < int'(view.chain_len) && e < ChainLen; e++) begin
        env.banks[view.bank[e]].fall_min = 3000;
        env.banks[view.bank[e]].fall_max = 3000;
      end
      scoreboard.wait_watermark(5, drain_timeout);
      forget_errors();
      check_all();
      release_now(5, in_flight, same_clock);
      env.wait_cycles(200);
      host.slot_state(5, state);
      if (state != SlotReleasing) begin
        pdl_log::error($sformatf("slot 5 in state %0d during its release", state));
      end else begin
        rejected(1, RegAlloc, 5, "ALLOC of a releasing slot", pdl_coverage::ErrApbAllocBusy);
        coverage.sample_slot(pdl_coverage::SlotAllocRefusedReleasing);
        rejected(1, RegRelease, 5, "RELEASE of a releasing slot",
                 pdl_coverage::ErrApbReleaseNotAllocated);
        coverage.sample_slot(pdl_coverage::SlotReleaseRefusedReleasing);
        rejected(1, RegSeqCfg, 32'h1, "SEQ_CFG with a slot releasing",
                 pdl_coverage::ErrApbSequenceBusy);
      end
      wait_released(5);
      foreach (env.banks[b]) begin
        env.banks[b].fall_min = 0;
        env.banks[b].fall_max = 64;
      end

      // RELEASED is write-one-to-clear, per slot
      host.apb.read(RegReleased, value);
      if (!value[5] || !value[7]) pdl_log::error($sformatf("RELEASED 0x%04h, slots 5 and 7 released", value));
      host.apb.write(RegReleased, 32'h0000_0020);
      host.apb.read(RegReleased, value);
      if (value[5] || !value[7]) pdl_log::error($sformatf("RELEASED 0x%04h after clearing bit 5", value));
      host.apb.write(RegReleased, 32'h0000_FFFF);
      host.apb.read(RegReleased, value);
      if (value[15:0] != 0) pdl_log::error($sformatf("RELEASED 0x%04h after clearing all", value));

      // With every slot free: CTU code 3, then geometry beyond the build
      release_all();
      rejected(1, RegSeqCfg, 32'h3, "CTU code 3", pdl_coverage::ErrApbCtuCode);
      host.clear_irq(32'h7F);
      host.apb.write(RegPicSize, {3'b0, 13'(geometry.height), 3'b0, 13'd1004});
      env.wait_cycles(16);
      host.apb.read(RegGeometry, value);
      if (!value[25] || !value[24])
        pdl_log::error($sformatf("GEOMETRY 0x%08h for a width of 1004", value));
      expect_record(IrqCfgErr, 0, 0, 0, 0, 0, 0, "width not a multiple of 8");
      coverage.sample_error(pdl_coverage::ErrCfgGeometry);
      host.configure(geometry);
      env.wait_cycles(16);
      host.check_geometry(geometry);
      if (Cfg.MaxBitDepth == 8) begin
        host.clear_irq(32'h7F);
        host.apb.write(RegSeqCfg, 32'h0000_0010);
        env.wait_cycles(16);
        host.apb.read(RegGeometry, value);
        if (!value[25] || !value[24])
          pdl_log::error($sformatf("GEOMETRY 0x%08h for 10-bit samples on an 8-bit build", value));
        expect_record(IrqCfgErr, 0, 0, 0, 0, 0, 0, "10-bit samples on an 8-bit build");
        host.configure(geometry);
        env.wait_cycles(16);
        host.check_geometry(geometry);
      end
      host.clear_irq(32'h7F);
      check_line(32'h7F, "at the end");
      host.apb.write(RegIrqEnable, 0);
      env.wait_cycles(8);
      host.irq_status(value);
      if ((value & 32'h7F) != 0) pdl_log::error($sformatf("IRQ_STATUS 0x%02h at the end", value));
    endtask

    // No bank left when a picture needs the next one of its chain. The
    // threshold is set one page below the first bank's data pages, so every
    // picture takes its second bank with its first page and half the pool goes
    // to the first bank of each picture.
    task pool_empty_test();
      pdl_geometry geometry;
      pdl_picture big, flat;
      int unsigned rows[$], contexts[$], pictures, data_pages, others[$], freed;
      int unsigned in_flight, same_clock;
      longint unsigned taken;
      logic [31:0] value;
      pdl_slot_view view;
      bit stopped;

      // Slot 0 must fill its first two banks: 242 pages here, 1,962 on the large build
      if (BuildName == "large") geometry = new(16, 2560, 2176, 1);
      else geometry = new(16, 768, 1088, 0);
      bring_up(geometry);
      data_pages = bank_pages(Cfg) - geometry.table_pages;
      host.set_power(latency_for(data_pages - 1), 511);
      host.apb.read(RegGeometry, value);
      if (value[24]) pdl_log::error($sformatf("GEOMETRY 0x%08h at a threshold of %0d pages", value,
                                              data_pages - 1));
      big = picture("big", geometry, pdl_picture::ContentFull);
      flat = picture("flat", geometry, pdl_picture::ContentFlat);
      pictures = NumBanks / 2;
      for (int s = 0; s < int'(pictures); s++) open_slot(s, s == int'(pictures) - 1);

      // Slot 0 is written in full by context 0, every other slot gets one row
      all_rows(geometry, rows);
      contexts.push_back(0);
      assign_rows(0, geometry, big, contexts, rows, 0);
      for (int s = 1; s < int'(pictures); s++) begin
        others.push_back(s);
        rows.delete();
        rows.push_back(0);
        contexts.delete();
        contexts.push_back(1 + s % (NumCtx - 1));
        assign_rows(s, geometry, flat, contexts, rows, 0);
      end
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none

      host.wait_irq(32'(1) << IrqPoolEmpty, 1_500_000, value);
      if (!value[IrqPoolEmpty]) begin
        pdl_log::error($sformatf("IRQ_STATUS 0x%02h: pool never empty", value));
      end else begin
        expect_record(IrqPoolEmpty, 0, 0, 0, 0, 0, 0, "no bank for the next page");
        coverage.sample_error(pdl_coverage::ErrPoolEmpty);
        host.read_slot(0, view);
        pdl_log::info($sformatf("pool empty with slot 0 at chain length %0d, %0d pages taken",
                                view.chain_len, model.pages_taken(0)));

        // The flag may come from the wake-ahead take. The writer must stall at
        // the latest when the second bank is full.
        while (model.pages_taken(0) <= data_pages + bank_pages(Cfg) && !stopped)
          @(negedge env.sys.clk_i);
        env.wait_cycles(500);
        taken = wr.accepted;
        env.wait_cycles(3000);
        if (stopped || wr.accepted != taken)
          pdl_log::error($sformatf("%0d beats taken with the pool empty", wr.accepted - taken));
        check_irq_bit(IrqPoolEmpty, "pool empty");
      end

      // One finished picture goes back to the pool and the writer resumes
      freed = others[0];
      foreach (others[i]) begin
        if (model.watermark(others[i]) == 1) begin
          freed = others[i];
          break;
        end
      end
      if (model.watermark(freed) != 1)
        pdl_log::error("no other picture had its row committed when the pool ran dry");
      scoreboard.wait_watermark(freed, drain_timeout);
      release_now(freed, in_flight, same_clock);
      wait_released(freed);
      while (!stopped) @(negedge env.sys.clk_i);
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqPoolEmpty] = 1;
      irq_allowed[IrqLateWake] = 1;
      check_all();
      host.read_slot(0, view);
      if (view.chain_len < 3)
        pdl_log::error($sformatf("slot 0 has %0d banks after the pool ran dry", view.chain_len));
      release_all();
    endtask

    // Cache enable switched under read traffic
    task cache_toggle_test();
      pdl_geometry geometry = new(32, 640, 360, 0);
      pdl_rd_req_t recent[$];
      pdl_rd_req_t request;
      logic [31:0] hits_before, hits_after, misses, value;
      longint unsigned write_cycle;
      bit traffic_done, older_pending;
      start_reads(geometry);
      write_picture(geometry, 7, picture("picture", geometry, pdl_picture::ContentImage,
                                         "mandelbrot"));
      rd.rsp_ready_percent = 85;

      // Cache on: every accepted request is looked up at least once
      clear_counters();
      for (int p = 0; p < int'(NumPorts); p++) begin
        repeat (300) begin
          if (recent.size() > 8 && $urandom_range(99, 0) < 40)
            request = recent[$urandom_range(recent.size() - 1, 0)];
          else request = random_block(7);
          rd.add(p, request);
          recent.push_back(request);
          if (recent.size() > 48) void'(recent.pop_front());
        end
      end
      drain(200_000);
      host.counter(RegCntHits, hits_after);
      host.counter(RegCntMisses, misses);
      pdl_log::info($sformatf("cache on: %0d hits and %0d misses for %0d requests", hits_after,
                              misses, rd.requests - requests_base));
      if (longint'(hits_after) + misses < rd.requests - requests_base)
        pdl_log::error($sformatf("%0d hits and %0d misses for %0d requests", hits_after, misses,
                                 rd.requests - requests_base));
      if (hits_after == 0) pdl_log::error("no hit with the cache on and repeated blocks");

      // Switched off and on while requests keep coming
      traffic_done = 0;
      fork
        begin
          for (int p = 0; p < int'(NumPorts); p++) begin
            repeat (1500) begin
              if ($urandom_range(99, 0) < 50) request = recent[$urandom_range(recent.size() - 1, 0)];
              else request = random_block(7);
              rd.add(p, request);
            end
          end
          while (rd.busy()) @(negedge env.sys.clk_i);
          traffic_done = 1;
        end
      join_none
      for (int round = 0; round < 6 && !traffic_done; round++) begin
        env.wait_cycles($urandom_range(400, 100));
        host.apb.write(RegCtrl, 0);
        past_edge();
        write_cycle = pdl_log::cycle;

        // Requests accepted up to the write may still hit; wait for their answers
        do begin
          @(negedge env.sys.clk_i);
          older_pending = 0;
          for (int p = 0; p < int'(NumPorts); p++)
            if (rd.expected[p].size() != 0 && rd.expected[p][0].accepted_cycle <= write_cycle)
              older_pending = 1;
        end while (older_pending);
        host.counter(RegCntHits, hits_before);
        env.wait_cycles($urandom_range(600, 200));
        host.counter(RegCntHits, hits_after);
        if (hits_after != hits_before)
          pdl_log::error($sformatf("CNT_HITS went from %0d to %0d with the cache disabled",
                                   hits_before, hits_after));
        pdl_log::info($sformatf("cache off from clock %0d, hits held at %0d to clock %0d", write_cycle,
                                hits_after, pdl_log::cycle));
        host.apb.write(RegCtrl, 1);
      end
      while (!traffic_done) @(negedge env.sys.clk_i);

      // Lines stayed valid: the recent blocks hit again
      host.counter(RegCntHits, hits_before);
      foreach (recent[i]) rd.add(i % NumPorts, recent[i]);
      drain(50_000);
      host.counter(RegCntHits, hits_after);
      if (hits_after == hits_before) pdl_log::error("no hit after the cache was enabled again");
      host.apb.read(RegCtrl, value);
      if (value != 1) pdl_log::error($sformatf("CTRL 0x%08h", value));
      close_reads(0);
      release_all();
    endtask

    // Counters against the port monitors, with a clear in mid-traffic
    task counters_test();
      pdl_geometry geometry = new(32, 640, 360, 0);
      pdl_picture first, second;
      int unsigned rows[$], low[$], high[$], total;
      logic [31:0] value, hits, misses;
      longint unsigned clear_cycle;
      bit written;
      start_reads(geometry);
      first = picture("first", geometry, pdl_picture::ContentImage, "testsrc2");
      second = picture("second", geometry, pdl_picture::ContentMixed);
      irq_allowed[IrqLateWake] = 1;

      // A quiet clear zeroes every counter but the bank-on count, which goes on
      clear_counters();
      clear_cycle = pdl_log::cycle;
      for (logic [ApbAddrW-1:0] addr = RegCntWrBeats; addr <= RegCntHeldCycles; addr += 4) begin
        host.counter(addr, value);
        if (value != 0) pdl_log::error($sformatf("counter 0x%03h is %0d after a clear", addr, value));
      end
      host.counter(RegCntBankOnLo, value);
      if (longint'(value) > (pdl_log::cycle - clear_cycle + 2) * NumBanks)
        pdl_log::error($sformatf("CNT_BANK_ON_LO %0d, %0d clocks after a clear", value,
                                 pdl_log::cycle - clear_cycle));

      // Slot 2 woken in time, slot 11 written as soon as it is allocated
      open_slot(2);
      set_wake(4096, 4096);
      open_slot(11, 0);
      env.wait_cycles(16);
      set_wake(0, env.wake_max);
      mark_table_banks(geometry);
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (c == 0) high.push_back(c);
        else low.push_back(c);
      end
      all_rows(geometry, rows);
      assign_rows(2, geometry, first, low, rows, 1);
      all_rows(geometry, rows, 0, 1);
      assign_rows(11, geometry, second, high, rows, 0);
      for (int p = 0; p < int'(NumPorts); p++)
        for (int i = 0; i < 150; i++) rd.add(p, block_in_row(2, (i * geometry.height_ctus) / 150));
      rd.rsp_ready_percent = 70;
      total = geometry.stream_length() * (geometry.height_ctus + 2);
      written = 0;
      fork
        begin
          wr.run();
          written = 1;
        end
      join_none
      while (wr.accepted < total / 2 && !written) @(negedge env.sys.clk_i);
      host.counter(RegCntLateWakes, value);
      if (value != 1) pdl_log::error($sformatf("CNT_LATE_WAKES %0d for one late first page", value));
      clear_counters();
      pdl_log::info($sformatf("counters cleared at clock %0d with %0d reads outstanding",
                              pdl_log::cycle, rd.outstanding()));
      while (!written) @(negedge env.sys.clk_i);
      drain(200_000);
      check_all();

      // Every counter against its monitor
      mark_table_banks(geometry);
      for (int p = 0; p < int'(NumPorts); p++) repeat (200) rd.add(p, random_block(2));
      for (int p = 0; p < int'(NumPorts); p++) repeat (100) rd.add(p, block_in_row(11, $urandom_range(1, 0)));
      drain(200_000);
      env.wait_cycles(64);
      host.counter(RegCntWrBeats, value);
      if (value != 32'(counts.wr_beats))
        pdl_log::error($sformatf("CNT_WR_BEATS %0d, port saw %0d", value, counts.wr_beats));
      host.counter(RegCntRdReqs, value);
      if (value != 32'(counts.rd_requests) || counts.rd_requests != rd.requests - requests_base)
        pdl_log::error($sformatf("CNT_RD_REQS %0d, ports saw %0d", value, counts.rd_requests));
      host.counter(RegCntTableReads, value);
      if (value != 32'(counts.table_reads))
        pdl_log::error($sformatf("CNT_TABLE_READS %0d, banks saw %0d", value, counts.table_reads));
      host.counter(RegCntDataReads, value);
      if (value != 32'(counts.data_reads))
        pdl_log::error($sformatf("CNT_DATA_READS %0d, banks saw %0d", value, counts.data_reads));
      host.counter(RegCntWordWrites, value);
      if (value != 32'(counts.word_writes))
        pdl_log::error($sformatf("CNT_WORD_WRITES %0d, banks saw %0d", value, counts.word_writes));
      host.counter(RegCntHits, hits);
      host.counter(RegCntMisses, misses);
      if (longint'(hits) + misses < counts.rd_requests)
        pdl_log::error($sformatf("%0d hits and %0d misses for %0d requests", hits, misses,
                                 counts.rd_requests));
      pdl_log::info($sformatf("since the clear: %0d beats, %0d reads, %0d hits, %0d misses, %0d table and %0d data word reads, %0d word writes",
                              counts.wr_beats, counts.rd_requests, hits, misses,
                              counts.table_reads, counts.data_reads, counts.word_writes));
      host.clear_irq(32'h3E);
      close_reads(0);
      release_all();
    endtask

    // Two releases back to back finish in command order, whichever is slower
    task release_order_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      int unsigned pairs[2][2];
      int unsigned in_flight, same_clock, first, second, state;
      logic [31:0] value, released;
      longint unsigned first_free, second_free;
      pdl_slot_view view;
      start_reads(geometry);
      pairs[0] = '{3, 10};
      pairs[1] = '{12, 1};
      for (int round = 0; round < 2; round++) begin
        first = pairs[round][0];
        second = pairs[round][1];
        open_slot(first, 0);
        open_slot(second);
        write_pictures_again(geometry, first, second);
        host.clear_irq(32'h1);
        host.apb.write(RegReleased, 32'hFFFF);

        // The first slot's banks take 3,000 clocks to power down
        host.read_slot(first, view);
        for (int e = 0; e < int'(view.chain_len) && e < ChainLen; e++) begin
          env.banks[view.bank[e]].fall_min = 3000;
          env.banks[view.bank[e]].fall_max = 3000;
        end
        release_now(first, in_flight, same_clock);
        release_now(second, in_flight, same_clock);
        rejected(1, RegRelease, second, "RELEASE of a releasing slot",
                 pdl_coverage::ErrApbReleaseNotAllocated);
        rejected(1, RegAlloc, first, "ALLOC of a releasing slot", pdl_coverage::ErrApbAllocBusy);
        host.apb.read(RegSlotState, value);
        if (value[2*first+:2] != SlotReleasing || value[2*second+:2] != SlotReleasing)
          pdl_log::error($sformatf("SLOT_STATE 0x%08h after releasing slots %0d and %0d", value,
                                   first, second));

        // RELEASED and SLOT_STATE polled until both are free
        first_free = 0;
        second_free = 0;
        while ((first_free == 0 || second_free == 0) && pdl_log::cycle < env.budget) begin
          host.apb.read(RegReleased, released);
          host.apb.read(RegSlotState, value);
          if (released[second] && !released[first])
            pdl_log::error($sformatf("RELEASED 0x%04h: slot %0d finished before slot %0d", released,
                                     second, first));
          if (value[2*second+:2] == SlotFree && value[2*first+:2] != SlotFree)
            pdl_log::error($sformatf("SLOT_STATE 0x%08h: slot %0d free before slot %0d", value,
                                     second, first));
          if (released[first] && first_free == 0) first_free = pdl_log::cycle;
          if (released[second] && second_free == 0) second_free = pdl_log::cycle;
        end
        pdl_log::info($sformatf("slot %0d free at clock %0d, slot %0d at %0d", first, first_free,
                                second, second_free));
        coverage.sample_slot(pdl_coverage::SlotFreed);
        host.irq_status(value);
        if (!value[IrqReleased]) pdl_log::error("IRQ_STATUS.RELEASED not set by two releases");
        foreach (env.banks[b]) begin
          env.banks[b].fall_min = 0;
          env.banks[b].fall_max = 64;
        end

        // Commands refused on free and allocated slots
        rejected(1, RegRelease, first, "RELEASE of a free slot",
                 pdl_coverage::ErrApbReleaseNotAllocated);
        open_slot(first, 0);
        rejected(1, RegAlloc, first, "ALLOC of an allocated slot", pdl_coverage::ErrApbAllocBusy);
        release_all();
      end
      irq_allowed[IrqReleased] = 1;
      check_all();
    endtask

    task write_pictures_again(pdl_geometry geometry, int unsigned first, int unsigned second);
      int unsigned rows[$], low[$], high[$];
      all_rows(geometry, rows);
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (c % 2 == 0) low.push_back(c);
        else high.push_back(c);
      end
      assign_rows(first, geometry, picture("first", geometry, pdl_picture::ContentRandom), low,
                  rows, 1);
      assign_rows(second, geometry, picture("second", geometry, pdl_picture::ContentMixed), high,
                  rows, 1);
      wr.run();
      foreach (slots[i]) scoreboard.wait_watermark(slots[i], drain_timeout);
    endtask

    // Optionally an ALLOC with a beat of its slot in the same clock, then reads
    // and a beat of the slot in the clock of its RELEASE
    task meet_test(bit alloc_meet);
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture image;
      int unsigned positions[$], rows[$], contexts[$];
      int unsigned slot, in_flight, same_clock, same_reads = 0, same_beats = 0, beats_before = 0;
      int unsigned beats_written = 0, last_ctx = NumCtx - 1;
      logic [31:0] info;
      int unsigned meet_port;
      pdl_rd_req_t ahead[$];
      bit slot_live, stream_stop, early_taken, early_written, read_met;
      start_reads(geometry);
      set_wake(0, 32);
      irq_allowed[IrqLateWake] = 1;
      irq_allowed[IrqWrSlotErr] = 1;
      irq_allowed[IrqReleased] = 1;
      irq_allowed[IrqRdErr] = 1;
      for (int round = 0; round < 8; round++) begin
        slot = 4 + round % 3;
        image = picture("picture", geometry, round % 2 == 0 ? pdl_picture::ContentRandom :
                                                            pdl_picture::ContentMixed);

        // Context 0 sends the start of row 0 from six clocks before the ALLOC
        // to its own clock. Every offer carries other samples, so the layout
        // shows which one was kept.
        geometry.row_positions(0, positions);
        if (!alloc_meet) begin
          allocate_now(slot);
          env.wait_cycles(40);
          do begin
            offer(beat_of(0, slot, positions[0], image), slot_live);
            if (!slot_live) beats_before++;
          end while (!slot_live);
        end else begin
          alloc_beat(beat_of(0, slot, positions[0], image), slot, round % 7, early_taken,
                     early_written);
          if (early_taken) beats_before++;
          if (early_written) beats_written++;
          if (!early_written) wr.send(beat_of(0, slot, positions[0], image), pdl_ref_model::BeatOk);
        end
        for (int i = 1; i < int'(positions.size()); i++)
          wr.send(beat_of(0, slot, positions[i], image), pdl_ref_model::BeatOk);
        wr.send(commit_of(0, slot, 0), pdl_ref_model::BeatOk);

        // Rows 1 to the last but one, then a check of the layout
        all_rows(geometry, rows, 1, geometry.height_ctus - 2);
        contexts.delete();
        for (int c = 1; c < int'(NumCtx) - 1; c++) contexts.push_back(c);
        assign_rows(slot, geometry, image, contexts, rows, 1);
        wr.run();
        check_all();

        // The last row streams and reads pour in while the slot is released
        geometry.row_positions(geometry.height_ctus - 1, positions);
        stream_stop = 0;
        fork
          begin
            foreach (positions[i]) begin
              if (stream_stop) break;
              offer(beat_of(last_ctx, slot, positions[i], image), slot_live);
            end
          end
        join_none

        // The meeting port gets a short batch, so that it can take them all
        // with fewer than 32 in flight
        meet_port = round % NumPorts;
        rd.rsp_ready_percent = 100;
        for (int p = 0; p < int'(NumPorts); p++)
          repeat (p == meet_port ? $urandom_range(20, 1) : 150)
            rd.add(p, block_in_row(slot, $urandom_range(geometry.height_ctus - 2, 0)));
        env.wait_cycles($urandom_range(120, 20));
        ahead.delete();
        repeat ($urandom_range(8, 1))
          ahead.push_back(block_in_row(slot, $urandom_range(geometry.height_ctus - 2, 0)));
        release_with_read(slot, meet_port, ahead,
                          block_in_row(slot, $urandom_range(geometry.height_ctus - 2, 0)),
                          in_flight, same_clock, read_met);
        if (!read_met)
          pdl_log::error($sformatf("round %0d: port %0d did not take the read presented with the RELEASE",
                                   round, meet_port));
        same_reads += same_clock;
        if (offer_cycle == pdl_log::cycle && offer_slot == slot) same_beats++;
        env.wait_cycles(40);
        stream_stop = 1;
        env.wait_cycles(4);
        drain(40_000);
        wait_released(slot);

        // Beats taken before the release and dropped in the block are slot
        // errors the model cannot foresee, so the record is checked for its
        // kind here and the bookkeeping starts again. RD_ERR stays set.
        host.apb.read(RegErrInfo, info);
        if (round == 0 && !alloc_meet &&
            !(info[3:0] == IrqWrSlotErr + 1 && info[11:8] == slot && info[18:16] == last_ctx) &&
            !(info[3:0] == IrqRdErr + 1 && info[11:8] == slot))
          pdl_log::error($sformatf("ERR_INFO 0x%08h after the release of slot %0d with context %0d writing",
                                   info, slot, last_ctx));
        forget_errors(32'h3E);
      end
      pdl_log::info($sformatf("%0d reads and %0d beats met a command of their slot in its clock",
                              same_reads, same_beats));
      if (alloc_meet)
        pdl_log::info($sformatf("%0d beats taken up to six clocks before their ALLOC took effect, %0d of them written",
                                beats_before, beats_written));
      if (same_reads == 0) pdl_log::error("no read was taken in the clock of its slot's RELEASE");
      if (alloc_meet && beats_before == 0)
        pdl_log::error("no beat was taken before or in the clock of its ALLOC");
      irq_required[IrqRdErr] = 1;
      check_all();
      host.clear_irq(32'h3E);
      close_reads(1);
    endtask

    // WRITE BOUNDS AND RATE

    // Polls INFO of a slot. The sample edge is the edge that ends the setup
    // phase, where the register value is taken.
    task poll_info(int unsigned slot, output logic [31:0] value,
                   output longint unsigned sample_edge);
      host.apb.lock.get();
      @(negedge env.sys.clk_i);
      host.apb.vif.psel = 1;
      host.apb.vif.penable = 0;
      host.apb.vif.pwrite = 0;
      host.apb.vif.paddr = host.slot_reg(slot, RegSlotInfo);
      host.apb.vif.pstrb = 4'h0;
      sample_edge = pdl_wr_timing::edge_now() + 1;
      @(negedge env.sys.clk_i);
      host.apb.vif.penable = 1;
      do @(negedge env.sys.clk_i); while (!host.apb.vif.done_q);
      value = host.apb.vif.prdata_q;
      if (host.apb.vif.pslverr_q) pdl_log::error($sformatf("INFO of slot %0d: PSLVERR", slot));
      host.apb.idle();
      host.apb.lock.put();
    endtask

    // Keeps every port supplied with reads of the given rows while feeding is set
    task feed_reads(int unsigned slot, int unsigned last_row);
      while (feeding) begin
        for (int p = 0; p < int'(NumPorts); p++)
          while (rd.pending[p].size() < 48)
            rd.add(p, block_in_row(slot, $urandom_range(last_row, 0)));
        env.wait_cycles(16);
      end
    endtask

    // Every word of the logged beats against its bound: the write bound from
    // the beat's acceptance, or for a bank that turned on after the beat, the
    // wake bound from that clock
    task check_write_bounds(int unsigned slot, int unsigned first_beat, string what,
                            output longint unsigned worst);
      pdl_slot_view view;
      longint unsigned accepted, written_at, bound, latency;
      int unsigned bank, checked = 0, late = 0;
      worst = 0;
      env.wait_cycles(WriteBound + 8);
      host.read_slot(slot, view);
      foreach (model.word_log[i]) begin
        pdl_ref_model::word_t word = model.word_log[i];
        if (word.slot != slot || word.beat < first_beat) continue;
        if (word.beat >= timing.accept_edges.size()) begin
          pdl_log::error($sformatf("%s: beat %0d has no acceptance edge", what, word.beat));
          continue;
        end
        bank = view.bank[word.chain];
        accepted = timing.accept_edges[word.beat];
        bound = accepted + WriteBound;
        if (timing.on_edge[bank] > accepted && timing.on_edge[bank] + WakeBound > bound)
          bound = timing.on_edge[bank] + WakeBound;
        checked++;
        if (!timing.written(bank, word.addr, written_at)) begin
          pdl_log::error($sformatf("%s: word 0x%0h of bank %0d (beat %0d) never written", what,
                                   word.addr, bank, word.beat));
          continue;
        end
        latency = written_at - accepted;
        if (latency > worst) worst = latency;
        if (written_at > bound) begin
          late++;
          if (late <= 8)
            pdl_log::error($sformatf(
                           "%s: word 0x%0h of bank %0d written %0d clocks after its beat, bound %0d",
                           what, word.addr, bank, latency, bound - accepted));
        end
      end
      pdl_log::info($sformatf("%s: %0d words, longest %0d clocks from beat to bank, %0d late",
                              what, checked, worst, late));
      if (checked == 0) pdl_log::error($sformatf("%s: no word to check", what));
    endtask

    // A row start of the same context for the row it has just committed,
    // before and after the commit is reported, and one of another context for
    // a row that is open, must be dropped as order errors, and the picture
    // must read back whole
    task commit_rowstart_test();
      pdl_geometry geometry = new(16, 256, 128, Cfg.MaxBitDepth > 8);
      pdl_picture image;
      int unsigned positions[$], gaps[$] = '{0, 0, 1, 2, 3, 5, 8, 40};
      int unsigned ctx, mark, unreported = 0;
      pdl_wr_beat_t start;
      start_reads(geometry);
      image = picture("picture", geometry, pdl_picture::ContentImage, "mandelbrot");
      open_slot(5);
      for (int unsigned row = 0; row < geometry.height_ctus; row++) begin
        ctx = row % NumCtx;
        geometry.row_positions(row, positions);
        foreach (positions[i]) begin
          wr.send(beat_of(ctx, 5, positions[i], image), pdl_ref_model::BeatOk);

          // Another context may not start a row that is open
          if (i == positions.size() / 2) begin
            start = beat_of((ctx + 1) % NumCtx, 5, positions[0], image);
            wr.send(start, pdl_ref_model::BeatOrderErr);
            expect_record(IrqWrOrderErr, 1, 5, (ctx + 1) % NumCtx, PlaneY, 0,
                          row * geometry.ctu / 4, $sformatf("row start of open row %0d", row));
            forget_errors();
          end
        end
        wr.send(commit_of(ctx, 5, row), pdl_ref_model::BeatOk);
        env.wait_cycles(gaps[row%gaps.size()]);
        start = beat_of(ctx, 5, positions[0], image);
        wr.send(start, pdl_ref_model::BeatOrderErr);

        // A watermark still at the row shows the commit was not yet reported
        host.watermark(5, mark);
        if (mark <= row) unreported++;
        expect_record(IrqWrOrderErr, 1, 5, ctx, PlaneY, 0, row * geometry.ctu / 4,
                      $sformatf("row start of committed row %0d", row));
        forget_errors();
      end
      pdl_log::info($sformatf("%0d of %0d row starts were taken before their commit was reported",
                              unreported, geometry.height_ctus));
      if (unreported == 0) pdl_log::error("stimulus: every commit was reported before its row start");
      scoreboard.wait_watermark(5, drain_timeout);
      add_reads(5, geometry, 200 * NumPorts);
      wait_reads(100_000);
      check_all();
      close_reads(0);
      release_all();
    endtask

    // Sparse writes into a bank that reads keep busy, with the cache off so
    // that every read reaches the bank
    task age_reads_test();
      pdl_geometry geometry = new(16, 256, 128, Cfg.MaxBitDepth > 8);
      pdl_picture image;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], positions[$];
      int unsigned first_beat, bank;
      longint unsigned worst, window_start, window_end, busy;
      start_reads(geometry);
      model.log_words = 1;
      image = picture("picture", geometry, pdl_picture::ContentFull);
      open_slot(6);
      all_rows(geometry, rows, 0, 3);
      contexts.push_back(0);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(6, drain_timeout);
      host.read_slot(6, view);
      bank = view.bank[0];

      host.apb.write(RegCtrl, 0);
      rd.rsp_ready_percent = 100;
      feeding = 1;
      fork
        feed_reads(6, 3);
      join_none
      env.wait_cycles(300);
      timing.watch_reads(bank);
      window_start = pdl_wr_timing::edge_now();
      first_beat = model.beats_seen;

      // The first 60 blocks of row 4 in threes, with pauses longer than the age limit
      geometry.row_positions(4, positions);
      for (int i = 0; i < 60; i++) begin
        wr.send(beat_of(1, 6, positions[i], image), pdl_ref_model::BeatOk);
        if (i % 3 == 2) env.wait_cycles($urandom_range(4 * AgeLimit, AgeLimit + 16));
      end
      env.wait_cycles(WriteBound);
      window_end = pdl_wr_timing::edge_now();
      busy = timing.reads_between(window_start, window_end);
      pdl_log::info($sformatf("bank %0d issued reads in %0d of %0d clocks while the writes waited",
                              bank, busy, window_end - window_start));
      if (busy * 10 < (window_end - window_start) * 9)
        pdl_log::error("stimulus: reads kept the bank busy in less than 90% of the clocks");
      check_write_bounds(6, first_beat, "writes behind reads", worst);

      // The rest of the picture with the reads still running
      for (int i = 60; i < int'(positions.size()); i++)
        wr.send(beat_of(1, 6, positions[i], image), pdl_ref_model::BeatOk);
      wr.send(commit_of(1, 6, 4), pdl_ref_model::BeatOk);
      all_rows(geometry, rows, 5);
      assign_rows(6, geometry, image, contexts, rows, 0);
      wr.run();
      check_write_bounds(6, first_beat, "all writes of rows 4 on", worst);
      feeding = 0;
      drain(100_000);
      check_all();
      close_reads(0);
      release_all();
    endtask

    // A picture written as soon as it is allocated, with every wake 4,096
    // clocks, while reads of another picture keep its bank busy
    task age_wake_test();
      pdl_geometry geometry = new(16, 256, 128, Cfg.MaxBitDepth > 8);
      pdl_picture image, other;
      int unsigned rows[$], contexts[$];
      int unsigned first_beat;
      longint unsigned worst;
      logic [31:0] value;
      start_reads(geometry);
      model.log_words = 1;
      image = picture("picture", geometry, pdl_picture::ContentRandom);
      other = picture("other", geometry, pdl_picture::ContentMixed);
      open_slot(2);
      all_rows(geometry, rows);
      contexts.push_back(0);
      assign_rows(2, geometry, other, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(2, drain_timeout);
      host.apb.write(RegCtrl, 0);
      rd.rsp_ready_percent = 100;
      feeding = 1;
      fork
        feed_reads(2, geometry.height_ctus - 1);
      join_none
      env.wait_cycles(300);

      fixed_wake(4096);
      irq_allowed[IrqLateWake] = 1;
      irq_required[IrqLateWake] = 1;
      first_beat = model.beats_seen;
      open_slot(7, 0);
      contexts.delete();
      for (int c = 1; c < int'(NumCtx); c++) contexts.push_back(c);
      assign_rows(7, geometry, image, contexts, rows, 1);
      wr.gap_percent = 0;
      wr.run();
      check_write_bounds(7, first_beat, "writes across a late wake", worst);
      if (worst < 4096 - 2 * WriteBound)
        pdl_log::error($sformatf("stimulus: no write waited for the late wake (longest %0d clocks)",
                                 worst));
      host.counter(RegCntLateWakes, value);
      if (value == 0) pdl_log::error("CNT_LATE_WAKES 0 after a write to a bank still waking");
      feeding = 0;
      drain(100_000);
      check_all();
      host.clear_irq(32'(1) << IrqLateWake);
      irq_required[IrqLateWake] = 0;
      close_reads(0);
      release_all();
    endtask

    // Reads keep slot 1's bank busy while full-range rows of slot 1 fill its
    // share of the write pool. The last context writes slot 2 one row at a
    // time and waits for each commit to be reported.
    task commit_bound_test();
      pdl_geometry geometry = new(16, 640, BuildName == "large" ? 768 : 384, Cfg.MaxBitDepth > 8);
      pdl_picture busy_picture, timed_picture;
      pdl_row_job job;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], timed_ctx = NumCtx - 1, late = 0;
      longint unsigned accepted, sample_edge, worst = 0, stalls_before, clocks_before;
      logic [31:0] info;
      bit stopped, seen, flagged;
      start_reads(geometry);
      busy_picture = picture("busy", geometry, pdl_picture::ContentFull);
      timed_picture = picture("timed", geometry, pdl_picture::ContentImage, "testsrc2");
      open_slot(2, 0);
      open_slot(1);
      all_rows(geometry, rows, 0, 3);
      contexts.push_back(0);
      assign_rows(1, geometry, busy_picture, contexts, rows, 0);
      wr.run();
      scoreboard.wait_watermark(1, drain_timeout);

      host.apb.write(RegCtrl, 0);
      rd.rsp_ready_percent = 100;
      feeding = 1;
      fork
        feed_reads(1, 3);
      join_none
      env.wait_cycles(300);
      all_rows(geometry, rows, 4);
      for (int c = 1; c < timed_ctx; c++) contexts.push_back(c);
      assign_rows(1, geometry, busy_picture, contexts, rows, 1);
      wr.gap_percent = 0;
      stopped = 0;
      fork
        begin
          wr.run();
          stopped = 1;
        end
      join_none
      env.wait_cycles(500);
      stalls_before = wr.stall_cycles;
      clocks_before = pdl_log::cycle;
      host.read_slot(1, view);
      timing.watch_reads(view.bank[0]);

      for (int unsigned row = 0; row < 6; row++) begin
        job = new(2, row, geometry, timed_picture);
        wr.add_job(timed_ctx, job);
        while (!model.row_committed(2, row)) @(negedge env.sys.clk_i);
        @(negedge env.sys.clk_i);
        for (int i = model.commits.size() - 1; i >= 0; i--)
          if (model.commits[i].slot == 2 && model.commits[i].row == row) begin
            accepted = timing.accept_edges[model.commits[i].beat];
            break;
          end
        if (stopped) pdl_log::error("stimulus: slot 1 was written before the timed commit");

        // The first sample taken two clocks after the bound must show the row
        seen = 0;
        flagged = 0;
        while (!seen) begin
          poll_info(2, info, sample_edge);
          seen = info[15:8] > row;
          if (!seen && !flagged && sample_edge >= accepted + CommitBound + 2) begin
            late++;
            flagged = 1;
            pdl_log::error($sformatf("commit of row %0d not reported %0d clocks after its beat, bound %0d",
                                     row, sample_edge - accepted, CommitBound));
          end
        end
        if (sample_edge - accepted > worst) worst = sample_edge - accepted;
      end
      pdl_log::info($sformatf("commits reported within %0d clocks of their beat (bound %0d plus 2 for the watermark and the sample), %0d late",
                              worst, CommitBound, late));
      pdl_log::info($sformatf("write port held in %0d of %0d clocks while the timed rows went, slot 1's bank reading in %0d",
                              wr.stall_cycles - stalls_before, pdl_log::cycle - clocks_before,
                              timing.read_busy.sum() with (int'(item))));
      if (wr.stall_cycles == stalls_before)
        pdl_log::error("stimulus: the write port was never held, so no bank's writes backed up");
      while (!stopped) @(negedge env.sys.clk_i);
      all_rows(geometry, rows, 6);
      contexts.delete();
      contexts.push_back(timed_ctx);
      assign_rows(2, geometry, timed_picture, contexts, rows, 0);
      wr.run();
      feeding = 0;
      drain(200_000);
      check_all();
      close_reads(0);
      release_all();
    endtask

    // Words each chain bank of a slot received, from the model
    function int unsigned busiest_bank_words(int unsigned slot);
      int unsigned words[int unsigned], most = 0;
      foreach (model.store[slot][key]) begin
        int unsigned chain = int'(key >> 32);
        if (words.exists(chain)) words[chain]++;
        else words[chain] = 1;
      end
      foreach (words[chain]) if (words[chain] > most) most = words[chain];
      return most;
    endfunction

    // One picture from every context, beats offered back to back. The port
    // must take them within the clocks the busiest bank needs plus 2 D.
    task rate_phase(pdl_geometry geometry, int unsigned slot, pdl_picture image, string what);
      int unsigned rows[$], contexts[$], busiest;
      longint unsigned beats, clocks, stalls, allowed_clocks;
      open_slot(slot);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(slot, geometry, image, contexts, rows, 1);
      wr.gap_percent = 0;
      beats = wr.accepted;
      stalls = wr.stall_cycles;
      wr.run();
      beats = wr.accepted - beats;
      stalls = wr.stall_cycles - stalls;
      clocks = beats + stalls;
      busiest = busiest_bank_words(slot);
      allowed_clocks = (beats > busiest ? beats : busiest) + 32;
      $display("WRITE_RATE %s %s: %0d beats in %0d clocks, %.3f beats per clock; the busiest bank takes %0d words, so the banks allow %.3f",
               BuildName, what, beats, clocks, real'(beats) / real'(clocks), busiest,
               real'(beats) / real'(beats > busiest ? beats : busiest));
      if (clocks > allowed_clocks)
        pdl_log::error($sformatf("%s: %0d beats took %0d clocks, the specification allows %0d",
                                 what, beats, clocks, allowed_clocks));
      check_all();
      release_all();
      irq_allowed[IrqReleased] = 1;
    endtask

    task rate_test();
      pdl_geometry geometry = new(16, 640, 368, Cfg.MaxBitDepth > 8);
      bring_up(geometry);
      rate_phase(geometry, 3, picture("noisy", geometry, pdl_picture::ContentImage, "testsrc2_noisy"),
                 "noisy testsrc2");
      rate_phase(geometry, 4, picture("full", geometry, pdl_picture::ContentFull), "full range");
    endtask

    // Banks a geometry can need, by the chain bound of the specification
    function int unsigned chain_bound(pdl_geometry geometry);
      longint unsigned row_pages, pages;
      row_pages = (longint'(geometry.width_ctus) * geometry.groups_per_ctu * 408 * geometry.depth +
                   PageBits - 1) / PageBits;
      pages = geometry.table_pages + longint'(geometry.height_ctus) * row_pages;
      return int'((pages + bank_pages(Cfg) - 1) / bank_pages(Cfg));
    endfunction

    // A geometry whose chain bound is over 8 banks holds the write port
    // until an ordinary full-size one replaces it, and a picture whose bound
    // is one bank takes no bank ahead, however large the threshold
    task chain_bound_test();
      pdl_geometry beyond, full, single;
      pdl_picture image;
      pdl_slot_view view;
      pdl_wr_beat_t beat;
      int unsigned rows[$], contexts[$], data_pages;
      logic [31:0] value;
      bit stopped;
      if (BuildName == "large") begin
        beyond = new(16, 3840, 4240, 1);
        full = new(64, 3840, 2176, 1);
      end else begin
        beyond = new(16, 1920, 2176, 0);
        full = new(64, 1920, 1088, 0);
      end
      single = new(16, 256, 128, Cfg.MaxBitDepth > 8);
      bring_up(full);
      pdl_log::info($sformatf("chain bounds: %0d banks beyond the build, %0d at full size, %0d for 256x128",
                              chain_bound(beyond), chain_bound(full), chain_bound(single)));
      if (chain_bound(beyond) <= ChainLen || chain_bound(full) > ChainLen || chain_bound(single) != 1)
        pdl_log::error("stimulus: the geometries do not have the chain bounds the test needs");

      // Over 8 banks: the port holds a beat until the geometry is corrected
      irq_allowed[IrqCfgErr] = 1;
      host.configure(beyond);

      // CFG_ERR comes from a pipeline whose latency the registers do not state
      env.wait_cycles(16);
      host.apb.read(RegGeometry, value);
      if (!value[24] || !value[25])
        pdl_log::error($sformatf("GEOMETRY 0x%08h for a chain bound of %0d banks", value,
                                 chain_bound(beyond)));
      expect_record(IrqCfgErr, 0, 0, 0, 0, 0, 0, "chain bound over 8 banks");
      beat = beat_at(1, 3, PlaneY, 0, 0, picture("noise", full, pdl_picture::ContentRandom));
      stopped = 0;
      fork
        begin
          wr.send(beat, pdl_ref_model::BeatSlotErr);
          stopped = 1;
        end
      join_none
      env.wait_cycles(2000);
      if (stopped || wr.stall_cycles < 1900)
        pdl_log::error($sformatf("the write port took a beat under a configuration error (held %0d clocks)",
                                 wr.stall_cycles));
      host.configure(full);
      env.wait_cycles(16);
      host.check_geometry(full);
      host.apb.read(RegGeometry, value);
      if (value[25]) pdl_log::error($sformatf("GEOMETRY 0x%08h keeps GEOM_ERR", value));
      while (!stopped) @(negedge env.sys.clk_i);
      host.wait_irq(32'(1) << IrqWrSlotErr, 256, value);
      if (!value[IrqWrSlotErr]) pdl_log::error("the held beat of a free slot was not flagged");
      forget_errors();

      // The full-size geometry takes pictures again
      model.set_geometry(full.ctu, full.width, full.height, full.bd10);
      image = picture("picture", full, pdl_picture::ContentMixed);
      open_slot(3);
      all_rows(full, rows, 0, 0);
      all_contexts(contexts);
      assign_rows(3, full, image, contexts, rows, 1);
      wr.run();
      check_all();
      release_all();
      irq_allowed[IrqReleased] = 1;

      // One bank at most, with a threshold that would take the next one at the first take
      host.configure(single);
      env.wait_cycles(16);
      host.check_geometry(single);
      model.set_geometry(single.ctu, single.width, single.height, single.bd10);
      data_pages = bank_pages(Cfg) - single.table_pages;
      host.set_power(latency_for(data_pages - 1), 511);
      image = picture("full", single, pdl_picture::ContentFull);
      open_slot(6);
      all_rows(single, rows);
      assign_rows(6, single, image, contexts, rows, 1);
      wr.run();
      check_all();
      host.read_slot(6, view);
      if (view.chain_len != 1 || banks_requested() != 1)
        pdl_log::error($sformatf("chain length %0d and %0d banks powered for a chain bound of one bank",
                                 view.chain_len, banks_requested()));
      release_all();
      host.set_power(wake_latency, 128);
    endtask

    // COUNTER LAG

    // Beats offered from a falling edge, one per clock, with an APB transfer
    // whose setup phase starts at the falling edge given by setup_at (counted
    // from the first beat's edge, negative before it). Returns the rising edges
    // that took the beats and the one that ended the setup phase.
    task beats_with_transfer(pdl_wr_beat_t beats[$], int setup_at, bit write,
                             logic [ApbAddrW-1:0] addr, logic [31:0] data,
                             output longint unsigned taken[$], output longint unsigned setup_edge,
                             output logic [31:0] rdata);
      int unsigned next_beat = 0;
      int clock;
      bit done = 0;
      taken.delete();
      host.apb.lock.get();
      for (clock = setup_at < 0 ? setup_at : 0; !done || next_beat < beats.size(); clock++) begin
        if (clock >= 0 && next_beat < beats.size()) begin
          env.wr_vif.valid = 1;
          env.wr_vif.beat = beats[next_beat];
        end
        if (clock == setup_at) begin
          host.apb.vif.psel = 1;
          host.apb.vif.penable = 0;
          host.apb.vif.pwrite = write;
          host.apb.vif.paddr = addr;
          host.apb.vif.pwdata = data;
          host.apb.vif.pstrb = write ? 4'hF : 4'h0;
          host.apb.vif.pprot = '0;
        end
        if (clock == setup_at + 1) host.apb.vif.penable = 1;
        @(negedge env.sys.clk_i);
        if (clock == setup_at) setup_edge = pdl_wr_timing::edge_now();
        if (env.wr_vif.stall_q) wr.stall_cycles++;
        if (env.wr_vif.fire_q && next_beat < beats.size() && clock >= 0) begin
          taken.push_back(pdl_wr_timing::edge_now());
          wr.accepted++;
          scoreboard.beat_accepted(beats[next_beat], pdl_ref_model::BeatOk);
          next_beat++;
          if (next_beat == beats.size()) wr.idle();
        end
        if (host.apb.vif.done_q && clock > setup_at) begin
          rdata = host.apb.vif.prdata_q;
          if (host.apb.vif.pslverr_q) pdl_log::error($sformatf("APB 0x%03h: PSLVERR", addr));
          host.apb.idle();
          done = 1;
        end
      end
      host.apb.idle();
      host.apb.lock.put();
    endtask

    // The next beats of context 0 in slot 4, commits included
    function void next_beats(int unsigned count, pdl_geometry geometry, pdl_picture image,
                             ref int unsigned row, ref int unsigned positions[$],
                             ref pdl_wr_beat_t beats[$]);
      beats.delete();
      while (beats.size() < count && row < geometry.height_ctus) begin
        if (positions.size() == 0) begin
          beats.push_back(commit_of(0, 4, row));
          row++;
          if (row < geometry.height_ctus) geometry.row_positions(row, positions);
        end else begin
          beats.push_back(beat_of(0, 4, positions.pop_front(), image));
        end
      end
    endfunction

    // A counter read with its setup phase ending 0 to 3 clocks after the last
    // beat of a run, and beats in the clocks around a clear
    task counter_lag_test();
      pdl_geometry geometry = new(16, 64, 256, Cfg.MaxBitDepth > 8);
      pdl_picture image;
      pdl_wr_beat_t beats[$];
      int unsigned row = 0, positions[$], counted;
      longint unsigned taken[$], setup_edge, clear_edge;
      logic [31:0] base_count, value;
      int offsets[5] = '{-2, -1, 0, 1, 2};
      int unsigned checked = 0;
      bring_up(geometry);
      image = picture("picture", geometry, pdl_picture::ContentImage, "testsrc2");
      open_slot(4);
      geometry.row_positions(0, positions);

      // A read right after the last event: events of clock c are in the counter
      // from edge c + 1, and a read returns the value before its setup edge
      for (int lag = 0; lag < 4; lag++) begin
        for (int unsigned run = 1; run <= 3; run++) begin
          env.wait_cycles(40);
          host.counter(RegCntWrBeats, base_count);
          next_beats(run, geometry, image, row, positions, beats);
          beats_with_transfer(beats, int'(run) - 1 + lag, 0, RegCntWrBeats, 0, taken, setup_edge,
                              value);
          counted = 0;
          foreach (taken[i]) if (taken[i] + 2 <= setup_edge) counted++;
          checked++;
          if (taken.size() != run || taken[$] != taken[0] + run - 1)
            pdl_log::error($sformatf("stimulus: %0d beats taken at edges %p", run, taken));
          if (value != base_count + counted)
            pdl_log::error($sformatf(
                           "CNT_WR_BEATS %0d read with its setup ending %0d clocks after the last of %0d beats, expected %0d",
                           value, setup_edge - taken[$], run, base_count + counted));
        end
      end

      // Beats in the clocks around a clear, and a run across it: only beats of
      // the clocks after the clear's access clock count
      foreach (offsets[k]) begin
        env.wait_cycles(40);
        next_beats(1, geometry, image, row, positions, beats);
        beats_with_transfer(beats, -offsets[k] - 1, 1, RegCntCtrl, 1, taken, setup_edge, value);
        clear_edge = setup_edge + 1;
        past_edge();
        counts.clear();
        bank_writes_base = 0;
        foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
        counted = taken[0] > clear_edge ? 1 : 0;
        wr.accepted = counted;
        env.wait_cycles(4);
        host.counter(RegCntWrBeats, value);
        checked++;
        if (value != counted)
          pdl_log::error($sformatf("CNT_WR_BEATS %0d for a beat %0d clocks from the clear's edge, expected %0d",
                                   value, int'(taken[0]) - int'(clear_edge), counted));
      end
      env.wait_cycles(40);
      next_beats(7, geometry, image, row, positions, beats);
      beats_with_transfer(beats, 2, 1, RegCntCtrl, 1, taken, setup_edge, value);
      clear_edge = setup_edge + 1;
      past_edge();
      bank_writes_base = 0;
      foreach (env.banks[b]) bank_writes_base += env.banks[b].writes_total;
      counted = 0;
      foreach (taken[i]) if (taken[i] > clear_edge) counted++;
      wr.accepted = counted;
      env.wait_cycles(4);
      host.counter(RegCntWrBeats, value);
      checked++;
      if (value != counted || counted != 3)
        pdl_log::error($sformatf("CNT_WR_BEATS %0d after a clear inside a run of 7 beats, expected %0d (3)",
                                 value, counted));
      pdl_log::info($sformatf("%0d counter reads checked against the one-clock lag", checked));

      // The rest of the picture, then the usual checks
      forever begin
        next_beats(1, geometry, image, row, positions, beats);
        if (beats.size() == 0) break;
        wr.send(beats[0], pdl_ref_model::BeatOk);
      end
      check_all();
      release_all();
    endtask

    // WAKE THRESHOLD UNDER READS

    // Committed rows of the slot whose data lies in the chain bank being filled,
    // read by every port with the cache off
    task feed_filling_bank(int unsigned slot, pdl_geometry geometry);
      int unsigned chains[$], addrs[$], candidates[$], last;
      while (feeding) begin
        candidates.delete();
        for (int unsigned r = 0; r < geometry.height_ctus; r++) begin
          if (!model.row_committed(slot, r)) continue;
          model.row_words(slot, r, chains, addrs);
          last = 0;
          foreach (chains[i]) if (chains[i] > last) last = chains[i];
          if (last == model.current_chain[slot]) candidates.push_back(r);
        end
        if (candidates.size() != 0)
          for (int p = 0; p < int'(NumPorts); p++)
            while (rd.pending[p].size() < 48)
              rd.add(p, block_in_row(slot, candidates[$urandom_range(candidates.size() - 1, 0)]));
        env.wait_cycles(32);
      end
    endtask

    // Every context writes full-range rows into a picture whose later chain
    // banks wake at the longest wake latency the configuration check accepts,
    // while every port reads rows of the bank being filled
    task wake_reads_test();
      bit large_build = BuildName == "large";
      pdl_geometry geometry = new(16, large_build ? 3840 : 1920, large_build ? 1152 : 384,
                                  large_build);
      pdl_picture image;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], bank, threshold_pages, reads_before[int unsigned];
      int unsigned latency = 65535;
      logic [31:0] value, status;
      longint signed slack, least = -1;

      // Longest latency at the reset fill rate whose threshold leaves a data page
      while (host.threshold(latency, 128) + geometry.table_pages >= bank_pages(Cfg)) latency--;
      threshold_pages = host.threshold(latency, 128);
      wake_latency = latency;
      fixed_wake(latency);
      start_monitor();
      start_reads(geometry);
      monitor.clear_counts();
      pdl_log::info($sformatf("wake latency %0d clocks, threshold %0d pages, %0d table pages",
                              latency, threshold_pages, geometry.table_pages));
      image = picture("picture", geometry, pdl_picture::ContentFull);
      open_slot(3);
      host.apb.write(RegCtrl, 0);
      rd.rsp_ready_percent = 100;
      foreach (env.banks[b]) reads_before[b] = env.banks[b].reads;
      feeding = 1;
      fork
        feed_filling_bank(3, geometry);
      join_none
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(3, geometry, image, contexts, rows, 0);
      wr.gap_percent = 0;
      wr.run();
      feeding = 0;
      drain(400_000);
      check_all();

      // Stimulus: the chain reached its third bank, and every later bank was read
      // while it filled
      host.read_slot(3, view);
      if (view.chain_len < 3)
        pdl_log::error($sformatf("stimulus: chain of %0d banks, the test needs three", view.chain_len));
      for (int e = 1; e < int'(view.chain_len); e++) begin
        bank = view.bank[e];
        if (env.banks[bank].power_cycles.size() == 0) continue;
        slack = longint'(env.banks[bank].power_cycles[$].first_write) -
            longint'(env.banks[bank].power_cycles[$].ack_rise);
        if (env.banks[bank].power_cycles[$].first_write != 0 && (least < 0 || slack < least))
          least = slack;
        pdl_log::info($sformatf("chain bank %0d (bank %0d): awake %0d clocks before its first write, %0d reads",
                                e, bank, slack, env.banks[bank].reads - reads_before[bank]));
        if (e + 1 < int'(view.chain_len) && env.banks[bank].reads == reads_before[bank])
          pdl_log::error($sformatf("stimulus: chain bank %0d was not read while it filled", e));
      end

      late_wakes(value);
      host.irq_status(status);
      pdl_log::info($sformatf("WAKE_READS %s: latency %0d, threshold %0d pages, CNT_LATE_WAKES %0d, IRQ LATE_WAKE %0b, wake stalls %0d, least margin %0d clocks",
                              BuildName, latency, threshold_pages, value, status[IrqLateWake],
                              monitor.wake_stalls, least));
      if (value != 0 || status[IrqLateWake] || monitor.wake_stalls != 0)
        pdl_log::error("a later chain bank woke late at a wake latency the configuration accepts");
      close_reads(0);
      release_all();
      wake_latency = 4096;
      host.set_power(wake_latency, 128);
    endtask

    // LATE WAKE OF A LATER CHAIN BANK

    // The banks wake three times slower than WAKE_LATENCY says, and the first
    // bank is given that time, so the first late wake is at a later bank
    task age_wake_chain_test();
      bit large_build = BuildName == "large";
      pdl_geometry geometry = new(16, large_build ? 3840 : 1920, large_build ? 576 : 384,
                                  large_build);
      pdl_picture image;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], late_banks = 0;
      logic [31:0] value, status, info;
      longint unsigned first_beat_cycle;
      start_monitor();
      start_reads(geometry);
      image = picture("picture", geometry, pdl_picture::ContentFull);
      fixed_wake(3 * wake_latency);
      irq_allowed[IrqLateWake] = 1;
      irq_required[IrqLateWake] = 1;
      open_slot(5, 0);
      env.wait_cycles(3 * wake_latency + 16);
      first_beat_cycle = pdl_log::cycle;
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(5, geometry, image, contexts, rows, 1);
      wr.gap_percent = 0;
      wr.run();
      check_all();

      // Every later bank was asked for at the threshold and woke after the writer
      // had reached it
      host.read_slot(5, view);
      if (view.chain_len < 2)
        pdl_log::error($sformatf("stimulus: chain of %0d banks", view.chain_len));
      if (env.banks[view.bank[0]].power_cycles[$].ack_rise > first_beat_cycle)
        pdl_log::error("stimulus: the first bank was not awake before the first beat");
      for (int e = 1; e < int'(view.chain_len); e++) begin
        pdl_bank_model bank = env.banks[view.bank[e]];
        if (bank.power_cycles[$].first_write != 0 &&
            bank.power_cycles[$].first_write < bank.power_cycles[$].ack_rise + 64)
          late_banks++;
      end
      late_wakes(value);
      host.irq_status(status);
      host.apb.read(RegErrInfo, info);
      pdl_log::info($sformatf("%0d chain banks, %0d written within 64 clocks of waking, CNT_LATE_WAKES %0d, wake stalls %0d",
                              view.chain_len, late_banks, value, monitor.wake_stalls));
      if (late_banks == 0) pdl_log::error("stimulus: no later bank was written as soon as it woke");
      if (value < late_banks)
        pdl_log::error($sformatf("CNT_LATE_WAKES %0d for %0d late chain banks", value, late_banks));
      if (!status[IrqLateWake]) pdl_log::error("IRQ_STATUS.LATE_WAKE clear after a late wake");
      if (info[3:0] != 4'(IrqLateWake + 1) || info[11:8] != 0)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected the late wake", info));
      if (monitor.wake_stalls == 0) pdl_log::error("the writer did not wait for a later bank");
      host.clear_irq(32'(1) << IrqLateWake);
      irq_required[IrqLateWake] = 0;
      close_reads(0);
      release_all();
    endtask

    // ROW START WITH TWO COMMITS UNREPORTED

    // One context writes two one-CTU rows back to back and starts the first of
    // them again. Reads of the committed rows keep the bank busy, so the
    // context's words queue up. A trailer is written before its row is
    // reported, so a row start taken while neither trailer has reached the
    // bank meets two unreported commits.
    task rowstart_two_commits_test();
      pdl_geometry geometry = new(16, 8, 512, Cfg.MaxBitDepth > 8);
      pdl_picture image;
      pdl_slot_view view;
      int unsigned first_positions[$], second_positions[$], ctx, first, second, both = 0;
      longint unsigned start_edge, commit_edge, first_at, second_at;
      bit first_written, second_written;
      start_reads(geometry);
      image = picture("picture", geometry, pdl_picture::ContentFull);
      open_slot(6);
      host.read_slot(6, view);
      host.apb.write(RegCtrl, 0);
      rd.rsp_ready_percent = 100;
      feeding = 1;
      fork
        feed_filling_bank(6, geometry);
      join_none
      for (int unsigned pair = 0; pair < geometry.height_ctus / 2; pair++) begin
        ctx = pair % NumCtx;
        first = 2 * pair;
        second = 2 * pair + 1;
        geometry.row_positions(first, first_positions);
        geometry.row_positions(second, second_positions);
        foreach (first_positions[i])
          wr.send(beat_of(ctx, 6, first_positions[i], image), pdl_ref_model::BeatOk);
        wr.send(commit_of(ctx, 6, first), pdl_ref_model::BeatOk);
        commit_edge = timing.accept_edges[$];
        foreach (second_positions[i])
          wr.send(beat_of(ctx, 6, second_positions[i], image), pdl_ref_model::BeatOk);
        wr.send(commit_of(ctx, 6, second), pdl_ref_model::BeatOk);
        wr.send(beat_of(ctx, 6, first_positions[0], image), pdl_ref_model::BeatOrderErr);
        start_edge = timing.accept_edges[$];
        expect_record(IrqWrOrderErr, 1, 6, ctx, PlaneY, 0, first * geometry.ctu / 4,
                      $sformatf("row start of row %0d behind the commit of row %0d", first, second));
        forget_errors();

        // The trailers can still be queued behind read turns, so wait for
        // them up to the commit bound before judging the stimulus
        for (int unsigned waited = 0; waited <= CommitBound; waited++) begin
          first_written = timing.written(view.bank[0], first * geometry.row_words +
                                         geometry.row_words - 1, first_at);
          second_written = timing.written(view.bank[0], second * geometry.row_words +
                                          geometry.row_words - 1, second_at);
          if (first_written && second_written) break;
          env.wait_cycles(1);
        end
        if (!first_written || !second_written)
          pdl_log::error($sformatf("trailers of rows %0d and %0d not written", first, second));
        else if (first_at > start_edge && second_at > start_edge) both++;
        pdl_log::info($sformatf("rows %0d and %0d: row start %0d clocks after the first commit, trailers %0d and %0d clocks after it",
                                first, second, start_edge - commit_edge,
                                longint'(first_at) - longint'(commit_edge),
                                longint'(second_at) - longint'(commit_edge)));
        env.wait_cycles($urandom_range(60, 20));
      end
      feeding = 0;
      pdl_log::info($sformatf("%0d of %0d row starts were taken with both commits of their context unreported",
                              both, geometry.height_ctus / 2));
      if (both == 0) pdl_log::error("stimulus: no row start met two unreported commits");
      scoreboard.wait_watermark(6, drain_timeout);
      add_reads(6, geometry, 100 * NumPorts);
      drain(100_000);
      check_all();
      close_reads(0);
      release_all();
    endtask

    virtual task run();
      fork
        counts.run();
        counts.count_not_ready();
      join_none
`ifdef PDL_COVERAGE
      coverage.run(env);
`endif
      case (env.test_name)
        "wr_age_reads", "wr_age_wake", "wr_commit_bound", "wr_rowstart_two_commits": begin
          fork
            timing.run();
          join_none
        end
        default: ;
      endcase
      case (env.test_name)
        "life_dr3": dr3_test();
        "life_errors": errors_test();
        "life_pool_empty": pool_empty_test();
        "life_cache_toggle": cache_toggle_test();
        "life_counters": counters_test();
        "life_release_order": release_order_test();
        "life_meet_alloc": meet_test(1);
        "life_meet_release": meet_test(0);
        "wr_commit_rowstart": commit_rowstart_test();
        "wr_age_reads": age_reads_test();
        "wr_age_wake": age_wake_test();
        "wr_commit_bound": commit_bound_test();
        "wr_rate": rate_test();
        "wr_chain_bound": chain_bound_test();
        "life_counter_lag": counter_lag_test();
        "pwr_wake_reads": wake_reads_test();
        "wr_age_wake_chain": age_wake_chain_test();
        "wr_rowstart_two_commits": rowstart_two_commits_test();
        default: super.run();
      endcase
    endtask
  endclass
