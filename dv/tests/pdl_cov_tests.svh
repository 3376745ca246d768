  // Directed tests for RTL lines and branches that the other lists leave unrun
  class pdl_cov_tests extends pdl_life_tests;
    function new(pdl_env env);
      super.new(env);
    endfunction

    static task start(pdl_env env);
      pdl_cov_tests test = new(env);
      test.run_cov();
    endtask

    task free_slot(int unsigned slot);
      bit done;
      release_and_note(slot);
      drop_slot(slot);
      host.wait_free(slot, 40_000, done);
      if (!done) pdl_log::error($sformatf("slot %0d not FREE after its release", slot));
    endtask

    // ALLOC with the pool empty. The slot's first bank is handed out only
    // once a release returns banks, and the slot is then written as usual.
    task alloc_empty_pool_test();
      pdl_geometry geometry = new(16, 960, 544, 0);
      pdl_pwr_stream writer;
      pdl_picture flat;
      pdl_row_job job;
      pdl_slot_view view;
      bit stalled;

      start_monitor();
      power_up(geometry);
      writer = new(0, 0, geometry);
      irq_required[IrqPoolEmpty] = 1;
      irq_allowed[IrqPoolEmpty] = 1;
      irq_allowed[IrqLateWake] = 1;
      fill_pool(geometry, writer, stalled);

      // Slot 15 holds its first bank only, which the stalled writer takes
      free_slot(15);
      env.wait_cycles(64);
      if (banks_requested() != NumBanks)
        pdl_log::error($sformatf("stimulus: %0d of %0d banks owned after slot 15 left",
                                 banks_requested(), NumBanks));
      open_slot(15, 0);
      env.wait_cycles(256);
      host.read_slot(15, view);
      if (view.chain_len != 0)
        pdl_log::error($sformatf("slot 15 has %0d chain banks with the pool empty",
                                 view.chain_len));

      // Two releases return two banks, one for the writer and one for slot 15
      free_slot(13);
      free_slot(14);
      while (!writer.done()) @(negedge env.sys.clk_i);

      // A bank the writer took ahead and left unused comes back after its own wake
      for (int unsigned waited = 0; waited < 4 * wake_latency; waited += 64) begin
        host.read_slot(15, view);
        if (view.chain_len != 0) break;
        env.wait_cycles(64);
      end
      if (view.chain_len != 1)
        pdl_log::error($sformatf("slot 15 has %0d chain banks after two releases",
                                 view.chain_len));

      flat = picture("flat", geometry, pdl_picture::ContentFlat);
      job = new(15, 0, geometry, flat);
      wr.add_job(1, job);
      wr.run();
      check_all();
      release_all();
    endtask

    // RELEASE with a few reads of the slot accepted and not yet answered.
    // They complete normally, and the slot is freed after them.
    task release_some_reads_test();
      pdl_geometry geometry = new(16, 256, 128, 0);
      pdl_picture image;
      int unsigned rows[$], contexts[$];
      int unsigned in_flight, same_clock;
      start_reads(geometry);
      image = picture("image", geometry, pdl_picture::ContentRandom);
      open_slot(6);
      all_rows(geometry, rows);
      all_contexts(contexts);
      assign_rows(6, geometry, image, contexts, rows, 1);
      wr.run();
      scoreboard.wait_watermark(6, drain_timeout);

      // Port 0 takes its responses slowly
      rd.rsp_ready_percent = 2;
      repeat (12) rd.add(0, random_block(6));
      env.wait_cycles(100);
      release_now(6, in_flight, same_clock);
      pdl_log::info($sformatf("slot 6 released with %0d reads in flight", in_flight));
      if (in_flight == 0 || in_flight > 31)
        pdl_log::error($sformatf("stimulus: %0d reads in flight at the release, not 1 to 31",
                                 in_flight));
      rd.rsp_ready_percent = 70;
      drain(100_000);
      wait_released(6);
      irq_allowed[IrqReleased] = 1;
      check_all();
      close_reads(0);
      release_all();
    endtask

    task run_cov();
      case (env.test_name)
        "cov_alloc_empty_pool": alloc_empty_pool_test();
        "cov_release_some_reads": release_some_reads_test();
        default: pdl_log::error($sformatf("unknown test %s", env.test_name));
      endcase
    endtask
  endclass
