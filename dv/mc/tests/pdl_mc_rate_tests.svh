class pdl_mc_rate_tests extends pdl_mc_test_base;
  // Target 1: clocks per luma sample of the CU on ideal ports with no output back-pressure
  real         limit = 0.669;
  int unsigned samples_per_mode = 65536;

  function new(pdl_mc_env env);
    super.new(env);
  endfunction

  task run(output bit found);
    found = 1;
    case (env.test_name)
      "mc_rate_cu8": rate(8);
      "mc_rate_cu16": rate(16);
      "mc_rate_cu32": rate(32);
      "mc_rate_cu64": rate(64);
      default: found = 0;
    endcase
  endtask

  // PUs of one CU as x, y, w, h offsets, by partition mode
  function void partition(int unsigned cu, string mode, ref int unsigned pus[$][4]);
    int unsigned half = cu / 2, quarter = cu / 4;
    pus.delete();
    case (mode)
      "2Nx2N": pus.push_back('{0, 0, cu, cu});
      "2NxN": begin
        pus.push_back('{0, 0, cu, half});
        pus.push_back('{0, half, cu, half});
      end
      "Nx2N": begin
        pus.push_back('{0, 0, half, cu});
        pus.push_back('{half, 0, half, cu});
      end
      "NxN": begin
        pus.push_back('{0, 0, half, half});
        pus.push_back('{half, 0, half, half});
        pus.push_back('{0, half, half, half});
        pus.push_back('{half, half, half, half});
      end
      "2NxnU": begin
        pus.push_back('{0, 0, cu, quarter});
        pus.push_back('{0, quarter, cu, cu - quarter});
      end
      "2NxnD": begin
        pus.push_back('{0, 0, cu, cu - quarter});
        pus.push_back('{0, cu - quarter, cu, quarter});
      end
      "nLx2N": begin
        pus.push_back('{0, 0, quarter, cu});
        pus.push_back('{quarter, 0, cu - quarter, cu});
      end
      default: begin  // nRx2N
        pus.push_back('{0, 0, cu - quarter, cu});
        pus.push_back('{cu - quarter, 0, quarter, cu});
      end
    endcase
  endfunction

  // The most expensive legal prediction: bi where allowed, fractional in both directions
  function pdl_mc_cmd_t costly(int unsigned x, int unsigned y, int unsigned w, int unsigned h);
    int mv[4];
    foreach (mv[i]) mv[i] = mv_with_frac($urandom_range(1, 3), 64);
    if (w * h >= 64) return bi(x, y, w, h, mv[0], mv[1], mv[2], mv[3]);
    return uni(x, y, w, h, $urandom_range(1), mv[0], mv[1]);
  endfunction

  task rate(int unsigned cu);
    string modes[$] = '{"2Nx2N", "2NxN", "Nx2N"};
    int unsigned pus[$][4];
    int unsigned cus, x, y, columns;
    longint unsigned clocks, luma;
    real per_sample;
    if (cu > 8) modes = '{"2Nx2N", "2NxN", "Nx2N", "NxN", "2NxnU", "2NxnD", "nLx2N", "nRx2N"};
    env.ports.set_ideal();
    env.out.ready_percent = 100;
    env.cmd.gap_percent = 0;
    setup();
    cus = samples_per_mode / (cu * cu);
    columns = Cfg.MaxWidth / cu;
    foreach (modes[m]) begin
      partition(cu, modes[m], pus);
      env.wait_done();
      env.wait_cycles(10);
      env.scoreboard.batch_armed = 1;
      for (int n = 0; n < int'(cus); n++) begin
        x = cu * (n % columns);
        y = cu * ((n / columns) % (Cfg.MaxHeight / cu));
        foreach (pus[p]) env.send(costly(x + pus[p][0], y + pus[p][1], pus[p][2], pus[p][3]));
        throttle(40000);
      end
      env.wait_done();
      clocks = env.scoreboard.last_beat_cycle - env.scoreboard.batch_start_cycle + 1;
      luma = longint'(cus) * cu * cu;
      per_sample = real'(clocks) / real'(luma);
      pdl_mc_log::info($sformatf(
                       "FIGURE rate %s CU %0d %s: %0d clocks for %0d CUs, %0.3f clocks per luma sample (limit %0.3f)",
                       BuildName, cu, modes[m], clocks, cus, per_sample, limit));
      if (per_sample > limit)
        pdl_mc_log::error($sformatf("CU %0d %s: %0.3f clocks per luma sample, above %0.3f", cu,
                                    modes[m], per_sample, limit));
    end
  endtask
endclass
