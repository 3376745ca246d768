  // Word reads seen at the bank scheduler's read lanes, from acceptance to
  // return, matched by lane and tag. The testbench top records them.
  class pdl_bsch_reads;
    static longint unsigned accepted[longint unsigned][$];
    static int unsigned     bank_of[longint unsigned][$];
    static int              watch_bank = -1;
    static bit              present = 0;
    static longint unsigned bound = 0;
    static longint unsigned measured = 0;
    static longint unsigned watched = 0;
    static longint unsigned late = 0;
    static longint unsigned worst = 0;
    static longint unsigned watched_worst = 0;

    static function longint unsigned key(int unsigned lane, int unsigned tag);
      return (longint'(lane) << 32) | longint'(tag);
    endfunction

    static function void reset();
      accepted.delete();
      bank_of.delete();
    endfunction

    static function void accept(int unsigned lane, int unsigned tag, int unsigned bank);
      accepted[key(lane, tag)].push_back(pdl_log::cycle);
      bank_of[key(lane, tag)].push_back(bank);
    endfunction

    static function void returned(int unsigned lane, int unsigned tag);
      longint unsigned wait_clocks;
      int unsigned bank;
      if (!accepted.exists(key(lane, tag)) || accepted[key(lane, tag)].size() == 0) begin
        pdl_log::error($sformatf("scheduler lane %0d: return of tag 0x%0h never accepted", lane,
                                 tag));
        return;
      end
      wait_clocks = pdl_log::cycle - accepted[key(lane, tag)].pop_front();
      bank = bank_of[key(lane, tag)].pop_front();
      measured++;
      if (wait_clocks > worst) worst = wait_clocks;
      if (int'(bank) == watch_bank) begin
        watched++;
        if (wait_clocks > watched_worst) watched_worst = wait_clocks;
      end
      if (bound != 0 && wait_clocks > bound) begin
        late++;
        if (late <= 8)
          pdl_log::error($sformatf("scheduler lane %0d: read of bank %0d returned %0d clocks after its acceptance, bound %0d",
                                   lane, bank, wait_clocks, bound));
      end
    endfunction
  endclass

  class pdl_bsch_tests extends pdl_life_tests;

    // Read bound of the bank scheduler, in clocks from acceptance to return
    localparam int unsigned RdAgeLimit = 16;
    localparam int unsigned RdReturn = 4;
    localparam int unsigned ReadBound = RdAgeLimit + (2 * 2 * Cfg.NumLookupBanks +
        Cfg.RdQueueDepth) * (NumBanks + 1) + 2 + RdReturn;

    function new(pdl_env env);
      super.new(env);
    endfunction

    // One port reads every block of each CTU row once the row is committed,
    // raster order, luma then chroma
    task read_rows(int unsigned slot, int unsigned port, pdl_geometry geometry);
      for (int unsigned row = 0; row < geometry.height_ctus && feeding; row++) begin
        while (model.watermark(slot) <= row && feeding) @(negedge env.sys.clk_i);
        for (int plane = 0; plane < 3; plane++) begin
          int unsigned rows_per_ctu = plane == 0 ? geometry.ctu / 4 : geometry.ctu / 8;
          for (int unsigned y = row * rows_per_ctu; y < (row + 1) * rows_per_ctu; y++) begin
            if (y >= blocks_down(plane)) continue;
            for (int unsigned x = 0; x < blocks_across(plane); x++)
              rd.add(port, rd.request_of(slot, plane, x, y));
          end
        end
        while (rd.pending[port].size() > 64) @(negedge env.sys.clk_i);
      end
    endtask

    // Full-range blocks of one picture go into its first bank at the rate the
    // write port allows, while one port reads the committed rows of that same
    // picture from that bank. Every word read must return within the read
    // bound and every word written must reach its bank within the write bound.
    task starve_test();
      pdl_geometry geometry = new(16, 640, 368, Cfg.MaxBitDepth > 8);
      pdl_picture image;
      pdl_slot_view view;
      int unsigned rows[$], contexts[$], first_beat, busiest;
      longint unsigned worst, start, clocks, stalls, beats, overlap;
      bit written;
      if (!pdl_bsch_reads::present)
        pdl_log::error("the scheduler read monitor is not in this testbench");
      pdl_bsch_reads::bound = ReadBound;
      start_reads(geometry);
      model.log_words = 1;
      image = picture("full", geometry, pdl_picture::ContentFull);
      open_slot(4);
      host.read_slot(4, view);
      pdl_bsch_reads::watch_bank = int'(view.bank[0]);
      rd.rsp_ready_percent = 100;
      first_beat = model.beats_seen;

      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(4, geometry, image, contexts, rows, 0);
      wr.gap_percent = 0;
      start = pdl_log::cycle;
      stalls = wr.stall_cycles;
      beats = wr.accepted;
      written = 0;
      feeding = 1;
      fork
        begin
          wr.run();
          written = 1;
        end
        read_rows(4, 0, geometry);
      join_none

      // Word reads of the written bank that came back while the writes ran
      while (!written) @(negedge env.sys.clk_i);
      overlap = pdl_bsch_reads::watched;
      clocks = pdl_log::cycle - start;
      stalls = wr.stall_cycles - stalls;
      beats = wr.accepted - beats;
      feeding = 0;
      check_write_bounds(4, first_beat, "writes beside reads of their bank", worst);
      drain(100_000);
      busiest = busiest_bank_words(4);
      pdl_log::info($sformatf("%0d beats in %0d clocks with the port held in %0d, the busiest bank took %0d words",
                              beats, clocks, stalls, busiest));
      pdl_log::info($sformatf("scheduler reads: %0d returned, longest %0d clocks (bound %0d); bank %0d: %0d, %0d of them while the writes ran, longest %0d clocks",
                              pdl_bsch_reads::measured, pdl_bsch_reads::worst, ReadBound,
                              pdl_bsch_reads::watch_bank, pdl_bsch_reads::watched, overlap,
                              pdl_bsch_reads::watched_worst));
      host.read_slot(4, view);
      if (view.chain_len != 1)
        pdl_log::error($sformatf("stimulus: the picture took %0d banks, not one", view.chain_len));
      if (stalls == 0) pdl_log::error("stimulus: the write port was never held by its bank");
      if (overlap < 200)
        pdl_log::error($sformatf("stimulus: only %0d reads of the written bank returned while it was written",
                                 overlap));
      check_all();
      close_reads(0);
      release_all();
      pdl_bsch_reads::watch_bank = -1;
    endtask

    task run_bsch();
      fork
        timing.run();
      join_none
      case (env.test_name)
        "rd_starve": starve_test();
        default: pdl_log::error($sformatf("unknown test %s", env.test_name));
      endcase
    endtask
  endclass
