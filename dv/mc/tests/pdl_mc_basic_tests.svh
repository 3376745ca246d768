class pdl_mc_basic_tests extends pdl_mc_test_base;
  function new(pdl_mc_env env);
    super.new(env);
  endfunction

  task run(output bit found);
    found = 1;
    case (env.test_name)
      "mc_smoke": smoke();
      "mc_shapes_uni": shapes(0);
      "mc_shapes_bi": shapes(1);
      "mc_fractions": fractions();
      "mc_frac_kinds": frac_kinds();
      "mc_far_mv": far_mv();
      "mc_tiny": tiny();
      "mc_far_max": far_max();
      "mc_widths": widths();
      "mc_order_depth": order_depth();
      "mc_content": content(8);
      "mc_content10": content(10);
      "mc_depth10": depth10();
      "mc_latency": latency();
      default: found = 0;
    endcase
  endtask

  // A few uni and bi 8x8 commands on ideal ports
  task smoke();
    env.ports.set_ideal();
    setup(256, 128);
    env.send(uni(64, 32, 8, 8, 0, 0, 0));
    env.send(uni(64, 32, 8, 8, 1, 5, -3));
    env.send(bi(64, 32, 8, 8, 8, 8, -4, 12));
    env.send(bi(120, 64, 8, 8, 2, 2, 0, 0));
    env.send(bi(0, 0, 8, 8, -11, -7, 13, 29));
    env.send(uni(248, 120, 8, 8, 0, 99, 101));
    env.wait_done(20000);
  endtask

  // Every legal PU shape, uni on each list or bi, at random positions and fractions
  task shapes(bit bi_pred);
    int unsigned x, y;
    random_timing();
    setup(640, 368);
    for (int w = 4; w <= 64; w += 4)
      for (int h = 4; h <= 64; h += 4) begin
        if (!pdl_mc_cmd_gen::legal_shape(w, h)) continue;
        if (bi_pred && w * h < 64) continue;
        random_position(w, h, x, y);
        if (bi_pred) begin
          env.send(bi(x, y, w, h, mv_with_frac($urandom_range(3)), mv_with_frac($urandom_range(3)),
                      mv_with_frac($urandom_range(3)), mv_with_frac($urandom_range(3))));
        end else begin
          env.send(uni(x, y, w, h, 0, mv_with_frac($urandom_range(3)),
                       mv_with_frac($urandom_range(3))));
          random_position(w, h, x, y);
          env.send(uni(x, y, w, h, 1, mv_with_frac($urandom_range(3)),
                       mv_with_frac($urandom_range(3))));
        end
        throttle();
      end
    env.wait_done();
  endtask

  // Every chroma fraction pair, and with it every luma pair, on each list and bi
  task fractions();
    int unsigned x, y, w, h;
    int mv_x, mv_y;
    random_timing();
    setup(640, 368);
    for (int fx = 0; fx < 8; fx++)
      for (int fy = 0; fy < 8; fy++) begin
        mv_x = mv_with_frac(fx, 16, 8);
        mv_y = mv_with_frac(fy, 16, 8);
        random_position(16, 8, x, y);
        env.send(uni(x, y, 16, 8, 0, mv_x, mv_y));
        env.send(uni(x, y, 16, 8, 1, mv_x, mv_y));
        env.send(bi(x, y, 16, 8, mv_x, mv_y, mv_with_frac(7 - fx, 16, 8), mv_with_frac(fy, 16, 8)));
        env.gen.random_shape(w, h, 1);
        random_position(w, h, x, y);
        env.send(bi(x, y, w, h, mv_with_frac(fy, 16, 8), mv_with_frac(fx, 16, 8), mv_x, mv_y));
        throttle();
      end
    env.wait_done();
  endtask

  // Both lists with every pairing of fraction kinds, over every bi shape
  task frac_kinds();
    int unsigned x, y, pairing = 0;
    int mv0_x, mv0_y, mv1_x, mv1_y;
    int unsigned sizes[6][2] = '{'{8, 8}, '{16, 16}, '{64, 64}, '{8, 64}, '{64, 8}, '{12, 16}};
    random_timing();
    setup(640, 368);
    foreach (sizes[s])
      for (int kinds = 0; kinds < 16; kinds++) begin
        mv_of_kind(kinds / 4, mv0_x, mv0_y);
        mv_of_kind(kinds % 4, mv1_x, mv1_y);
        random_position(sizes[s][0], sizes[s][1], x, y);
        env.send(bi(x, y, sizes[s][0], sizes[s][1], mv0_x, mv0_y, mv1_x, mv1_y));
        throttle();
      end
    for (int w = 4; w <= 64; w += 4)
      for (int h = 4; h <= 64; h += 4) begin
        if (!pdl_mc_cmd_gen::legal_shape(w, h) || w * h < 64) continue;
        mv_of_kind(pairing / 4, mv0_x, mv0_y);
        mv_of_kind(pairing % 4, mv1_x, mv1_y);
        pairing = (pairing + 1) % 16;
        random_position(w, h, x, y);
        env.send(bi(x, y, w, h, mv0_x, mv0_y, mv1_x, mv1_y));
        throttle();
      end
    env.wait_done();
  endtask

  // Vectors far outside every edge and corner, over the full 16-bit range
  task far_mv();
    int unsigned width = 320, height = 192;
    int unsigned positions[5][2];
    int unsigned shapes[4][3] = '{'{8, 8, 0}, '{16, 16, 1}, '{64, 64, 1}, '{64, 4, 0}};
    int values_x[$], values_y[$];
    int unsigned w, h, x, y;
    random_timing();
    setup(width, height);
    foreach (shapes[s]) begin
      w = shapes[s][0];
      h = shapes[s][1];
      positions = '{'{0, 0}, '{width - w, 0}, '{0, height - h}, '{width - w, height - h},
                    '{width / 2, height / 2}};
      foreach (positions[p]) begin
        x = positions[p][0];
        y = positions[p][1];
        values_x = '{-32768, -9001, -4 * int'(x) - 4 * int'(w) - 13, -4 * int'(x) - 29, 0, 6,
                     4 * int'(width - x) + 21, 9001, 32767};
        values_y = '{-32768, -7003, -4 * int'(y) - 4 * int'(h) - 11, -4 * int'(y) - 30, 0, 3,
                     4 * int'(height - y) + 17, 7003, 32767};
        foreach (values_x[i])
          foreach (values_y[j]) begin
            if (shapes[s][2])
              env.send(bi(x, y, w, h, values_x[i], values_y[j], values_x[values_x.size() - 1 - i],
                          values_y[(j + 3) % values_y.size()]));
            else env.send(uni(x, y, w, h, (i + j) % 2, values_x[i], values_y[j]));
            throttle();
          end
      end
    end
    for (int n = 0; n < 200; n++) begin
      env.gen.random_shape(w, h, n % 2);
      random_position(w, h, x, y);
      if (n % 2)
        env.send(bi(x, y, w, h, int'($urandom_range(65535)) - 32768, int'($urandom_range(65535)) - 32768,
                    int'($urandom_range(65535)) - 32768, int'($urandom_range(65535)) - 32768));
      else
        env.send(uni(x, y, w, h, n % 4 / 2, int'($urandom_range(65535)) - 32768,
                     int'($urandom_range(65535)) - 32768));
      throttle();
    end
    env.wait_done();
  endtask

  // Far vectors at the corners of the build's largest picture, where block coordinates
  // reach their highest values
  task far_max();
    int unsigned width = Cfg.MaxWidth, height = Cfg.MaxHeight;
    int values[5] = '{-32768, -1027, 0, 1029, 32767};
    int unsigned corners[4][2];
    random_timing();
    setup(width, height, Cfg.SampleW);
    foreach (corners[c]) begin
      corners[c][0] = c % 2 ? width - 64 : 0;
      corners[c][1] = c / 2 ? height - 64 : 0;
    end
    foreach (corners[c])
      foreach (values[i])
        foreach (values[j]) begin
          env.send(bi(corners[c][0], corners[c][1], 64, 64, values[i] + 2, values[j] + 1,
                      values[4 - j] + 3, values[i] + 2));
          env.send(uni(corners[c][0] + 56, corners[c][1] + 60, 8, 4, (i + j) % 2, values[j] + 5,
                       values[i] + 6));
          throttle();
        end
    env.wait_done();
  endtask

  // Pictures down to 8x8, so windows are clamped on both sides at once and a chroma plane
  // can be one block
  task tiny();
    int unsigned sizes[8][2] = '{'{8, 8}, '{16, 8}, '{8, 16}, '{24, 16}, '{40, 24}, '{64, 8},
                                 '{8, 64}, '{72, 40}};
    random_timing();
    foreach (sizes[s]) begin
      env.wait_done();
      setup(sizes[s][0], sizes[s][1], Cfg.SampleW);
      env.gen.far_percent = 20;
      env.gen.mv_range = 64;
      for (int n = 0; n < 150; n++) begin
        env.send(env.gen.random_legal());
        throttle();
      end
    end
    env.wait_done();
  endtask

  // Widths 12, 24, 48 and 64 at every height, under output back-pressure
  task widths();
    int unsigned widths[4] = '{12, 24, 48, 64};
    int unsigned x, y;
    random_timing();
    env.out.ready_percent = 50;
    setup(640, 368);
    foreach (widths[i])
      for (int h = 4; h <= 64; h += 4) begin
        random_position(widths[i], h, x, y);
        env.send(uni(x, y, widths[i], h, h % 8 / 4, mv_with_frac($urandom_range(3)),
                     mv_with_frac($urandom_range(3))));
        if (widths[i] * h >= 64) begin
          random_position(widths[i], h, x, y);
          env.send(bi(x, y, widths[i], h, mv_with_frac($urandom_range(3)),
                      mv_with_frac($urandom_range(3)), mv_with_frac($urandom_range(3)),
                      mv_with_frac($urandom_range(3))));
        end
        throttle();
      end
    env.wait_done();
  endtask

  // Small commands behind a held output, to fill the engine up to OrderDepth commands. The
  // testbench top checks that cmd_ready_o is low whenever OrderDepth commands are unfinished.
  task order_depth();
    env.ports.set_ideal();
    env.out.ready_percent = 100;
    setup(256, 128);
    for (int round = 0; round < 4; round++) begin
      env.out.hold_until = pdl_mc_log::cycle + 3000;
      for (int n = 0; n < 40; n++)
        env.send(n % 2 ? uni(4 * (n % 16), 64, 8, 4, round % 2, 5, 3) :
                         uni(4 * (n % 16), 32, 4, 8, 1 - round % 2, -7, 2));
      env.wait_done();
    end
    pdl_mc_log::info($sformatf("at most %0d commands unfinished, OrderDepth %0d",
                               env.scoreboard.most_unfinished, Cfg.OrderDepth));
    if (env.scoreboard.most_unfinished < Cfg.OrderDepth)
      pdl_mc_log::error("OrderDepth never reached, so its command-ready rule went unchecked");
  endtask

  // Random legal traffic over ffmpeg content at full picture size
  task content(int unsigned depth);
    random_timing();
    setup(Cfg.MaxWidth, Cfg.MaxHeight, depth, "testsrc2_noisy");
    env.gen.far_percent = 2;
    for (int n = 0; n < 600; n++) begin
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
  endtask

  // 10-bit random samples, every fraction pair and the weighting modes
  task depth10();
    int unsigned x, y, w, h;
    pdl_mc_cmd_t cmd;
    random_timing();
    setup(640, 368, 10);
    for (int fx = 0; fx < 8; fx++)
      for (int fy = 0; fy < 8; fy++) begin
        env.gen.random_shape(w, h, 1);
        random_position(w, h, x, y);
        cmd = bi(x, y, w, h, mv_with_frac(fx, 16, 8), mv_with_frac(fy, 16, 8),
                 mv_with_frac(fy, 16, 8), mv_with_frac(fx, 16, 8));
        if ((fx + fy) % 2) env.gen.random_weights(cmd);
        env.send(cmd);
        cmd = uni(x, y, w, h, fx % 2, mv_with_frac(fx, 16, 8), mv_with_frac(fy, 16, 8));
        if (fx % 2 == fy % 2) env.gen.random_weights(cmd);
        env.send(cmd);
        throttle();
      end
    for (int n = 0; n < 200; n++) begin
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
  endtask

  // Command-to-first-beat latency of a lone 8x8 command on ideal ports
  task latency();
    int unsigned latencies[$];
    env.ports.set_ideal();
    setup(256, 128);
    for (int n = 0; n < 8; n++) begin
      env.scoreboard.latency_min = '1;
      env.scoreboard.latency_max = 0;
      if (n % 2) env.send(bi(64, 32, 8, 8, mv_with_frac(2), mv_with_frac(1), mv_with_frac(3), mv_with_frac(2)));
      else env.send(uni(64, 32, 8, 8, n % 4 / 2, mv_with_frac(1), mv_with_frac(3)));
      env.wait_done(10000);
      env.wait_cycles(20);
      latencies.push_back(env.scoreboard.latency_max);
    end
    pdl_mc_log::info($sformatf(
                     "FIGURE latency %s: lone 8x8 command to first beat, uni %0d %0d %0d %0d, bi %0d %0d %0d %0d clocks",
                     BuildName, latencies[0], latencies[2], latencies[4], latencies[6],
                     latencies[1], latencies[3], latencies[5], latencies[7]));
  endtask
endclass
