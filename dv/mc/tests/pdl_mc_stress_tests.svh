class pdl_mc_stress_tests extends pdl_mc_test_base;
  function new(pdl_mc_env env);
    super.new(env);
  endfunction

  task run(output bit found);
    found = 1;
    case (env.test_name)
      "mc_extreme": extreme(8);
      "mc_extreme10": extreme(10);
      "mc_weights": weights(8);
      "mc_weights10": weights(10);
      "mc_illegal": illegal();
      "mc_errors": errors();
      "mc_errors_traffic": errors_traffic();
      "mc_backpressure": backpressure();
      "mc_port_hold": port_hold();
      "mc_port_hold_traffic": port_hold_traffic();
      "mc_random": random_traffic(8, "");
      "mc_random10": random_traffic(10, "mandelbrot");
      "mc_reset": reset_traffic();
      "mc_soak": soak();
      "mc_long_latency": long_latency();
      "mc_full_edges": full_edges();
      "mc_edge_errors": edge_errors();
      default: found = 0;
    endcase
  endtask

  function void pattern_pictures(pdl_mc_picture::pattern_e pattern, int unsigned boundary);
    pdl_mc_picture first = env.new_picture();
    pdl_mc_picture second = env.new_picture();
    first.fill_pattern(pattern, 0, 1, boundary, first.max_value());
    second.fill_pattern(pattern, 0, 1, boundary + 1, second.max_value());
    env.model.set_picture(0, first);
    env.model.set_picture(1, second);
  endfunction

  // Extreme weights of one command, cycled by index
  function void extreme_weights(ref pdl_mc_cmd_t cmd, input int unsigned index);
    int weights[4] = '{-128, 255, 64, 1};
    int offsets[4] = '{-2048, 2047, 0, -1};
    if (index % 3 == 0) return;
    cmd.explicit = 1;
    cmd.luma_denom = index % 2 ? 7 : 0;
    cmd.chroma_denom = index % 4 < 2 ? 0 : 7;
    for (int l = 0; l < 2; l++)
      for (int c = 0; c < 3; c++) begin
        cmd.list[l].wt[c].weight = McWeightW'(weights[(index + l + c) % 4]);
        cmd.list[l].wt[c].offset = McOffsetW'(offsets[(index / 2 + l + 2 * c) % 4]);
      end
  endfunction

  // 0/max checkerboards and steps, and the widest predSample patterns, at every fraction
  task extreme(int unsigned depth);
    pdl_mc_picture::pattern_e patterns[7] = '{
        pdl_mc_picture::PatternChecker, pdl_mc_picture::PatternChecker,
        pdl_mc_picture::PatternChecker, pdl_mc_picture::PatternStepX, pdl_mc_picture::PatternStepY,
        pdl_mc_picture::PatternExtremeHigh, pdl_mc_picture::PatternExtremeLow};
    int unsigned boundaries[7] = '{1, 2, 4, 37, 21, 1, 1};
    int unsigned index = 0;
    pdl_mc_cmd_t cmd;
    env.ports.set_random(4, 20);
    env.out.ready_percent = 80;
    setup(256, 128, depth);
    foreach (patterns[p]) begin
      env.wait_done();
      pattern_pictures(patterns[p], boundaries[p]);
      for (int fx = 0; fx < 8; fx++)
        for (int fy = 0; fy < 8; fy++) begin
          // Integer parts 0 to 7 line the window up with every phase of the pattern
          cmd = bi(64, 32, 8, 8, 8 * int'(index % 8) + fx, 8 * int'((index / 8) % 8) + fy,
                   8 * int'((index + 3) % 8) + 2, 8 * int'((index + 5) % 8) + 2);
          extreme_weights(cmd, index);
          env.send(cmd);
          cmd = uni(96 + 4 * (index % 4), 48, 16, 8, index % 2, 4 * int'(index % 8) + fx % 4 +
                    4 * (fx / 4), 4 * int'((index / 8) % 8) + fy % 4);
          extreme_weights(cmd, index + 1);
          env.send(cmd);
          index++;
          throttle();
        end
      for (int n = 0; n < 64; n++) begin
        cmd = bi(4 * (n % 8) + 128, 4 * (n / 8) + 64, 8, 8, 2 + 4 * (n % 8), 2 + 4 * (n / 8),
                 2 + 4 * ((n + 1) % 8), 2 + 4 * ((n / 8 + 1) % 8));
        extreme_weights(cmd, n);
        env.send(cmd);
        throttle();
      end
    end
    env.wait_done();
  endtask

  // Default and explicit weighting at the extremes of weights, offsets and denominators
  task weights(int unsigned depth);
    int weight_values[7] = '{-128, -1, 0, 1, 64, 127, 255};
    int offset_values[5] = '{-2048, -512, 0, 511, 2047};
    int unsigned x, y, w, h;
    pdl_mc_cmd_t cmd;
    random_timing();
    setup(640, 368, depth);
    foreach (weight_values[i])
      foreach (offset_values[j])
        for (int denom = 0; denom < 8; denom += 7)
          for (int kind = 0; kind < 3; kind++) begin
            env.gen.random_shape(w, h, kind == 2);
            random_position(w, h, x, y);
            if (kind == 2)
              cmd = bi(x, y, w, h, mv_with_frac($urandom_range(3)), mv_with_frac($urandom_range(3)),
                       mv_with_frac($urandom_range(3)), mv_with_frac($urandom_range(3)));
            else
              cmd = uni(x, y, w, h, kind, mv_with_frac($urandom_range(3)),
                        mv_with_frac($urandom_range(3)));
            cmd.explicit = 1;
            cmd.luma_denom = denom;
            cmd.chroma_denom = 7 - denom;
            for (int l = 0; l < 2; l++)
              for (int c = 0; c < 3; c++) begin
                cmd.list[l].wt[c].weight = McWeightW'(weight_values[(i + l * 3 + c) % 7]);
                cmd.list[l].wt[c].offset = McOffsetW'(offset_values[(j + l + c) % 5]);
              end
            env.send(cmd);
            throttle();
          end
    for (int n = 0; n < 60; n++) begin
      cmd = env.gen.random_legal();
      if (n % 2) env.gen.random_weights(cmd);
      else cmd.explicit = 0;
      env.send(cmd);
      throttle();
    end
    env.wait_done();
  endtask

  // ILLEGAL COMMANDS
  // Each legality rule broken alone, between legal commands. The model's verdict must
  // agree with the rule broken, and the engine must answer with one status-2 beat.
  function pdl_mc_cmd_t broken(int unsigned rule);
    pdl_mc_cmd_t cmd;
    int unsigned width = env.scoreboard.pic_width, height = env.scoreboard.pic_height;
    cmd = bi(64, 32, 16, 16, mv_with_frac(1), mv_with_frac(2), mv_with_frac(3), mv_with_frac(0));
    case (rule)
      0: cmd.w = 10;
      1: cmd.h = 6;
      2: cmd.w = 0;
      3: cmd.h = 0;
      4: cmd.w = 68;
      5: cmd.h = 124;
      6: begin
        cmd = uni(64, 32, 4, 4, 0, 5, 5);
      end
      7: cmd.x = 66;
      8: cmd.y = 33;
      9: cmd.x = McPosW'(width - 12);
      10: cmd.y = McPosW'(height - 8);
      11: begin
        cmd.list[0].pred = 0;
        cmd.list[1].pred = 0;
      end
      12: begin
        cmd.w = 8;
        cmd.h = 4;
      end
      13: begin
        cmd.w = 4;
        cmd.h = 12;
      end
      14: begin
        cmd.explicit = 1;
        cmd.list[0].wt[0].weight = -9'sd129;
      end
      15: begin
        cmd.explicit = 1;
        cmd.list[1].wt[2].weight = -9'sd256;
      end
      16: begin
        cmd.list[0].pred = 0;
        cmd.explicit = 1;
        cmd.list[0].wt[1].weight = -9'sd200;
      end
      17: cmd.x = 4092;
      default: cmd.y = 4088;
    endcase
    return cmd;
  endfunction

  // Commands that sit at the edge of a rule and are legal
  function pdl_mc_cmd_t edge_legal(int unsigned rule);
    pdl_mc_cmd_t cmd;
    int unsigned width = env.scoreboard.pic_width, height = env.scoreboard.pic_height;
    cmd = bi(64, 32, 16, 16, mv_with_frac(3), mv_with_frac(1), mv_with_frac(2), mv_with_frac(2));
    case (rule)
      0: cmd = uni(64, 32, 4, 8, 1, 7, 9);
      1: cmd = uni(64, 32, 8, 4, 0, 7, 9);
      2: cmd.x = McPosW'(width - 16);
      3: cmd.y = McPosW'(height - 16);
      4: begin
        cmd.list[0].pred = 0;
        cmd.explicit = 1;
        cmd.list[0].wt[0].weight = -9'sd256;  // list not predicting, weight ignored
      end
      5: begin
        cmd.explicit = 0;
        cmd.list[1].wt[0].weight = -9'sd200;  // default weighting, weight ignored
      end
      6: begin
        cmd.explicit = 1;
        cmd.list[0].wt[0].weight = -9'sd128;
        cmd.list[1].wt[2].weight = -9'sd128;
      end
      7: begin
        cmd.w = 64;
        cmd.h = 64;
        cmd.x = McPosW'(width - 64);
        cmd.y = McPosW'(height - 64);
      end
      default: begin
        cmd.w = 16;
        cmd.h = 4;
      end
    endcase
    return cmd;
  endfunction

  task illegal();
    pdl_mc_cmd_t cmd;
    int unsigned width, height;
    random_timing();
    setup(320, 192);
    width = env.scoreboard.pic_width;
    height = env.scoreboard.pic_height;
    for (int round = 0; round < 3; round++) begin
      for (int rule = 0; rule < 19; rule++) begin
        cmd = broken(rule);
        if (rule == 16) begin
          // The one predicting list has no bad weight, so this one is legal
          if (!env.model.legal(cmd, width, height, 8))
            pdl_mc_log::error("model rejects a command whose bad weight is on a list that does not predict");
        end else if (env.model.legal(cmd, width, height, 8))
          pdl_mc_log::error($sformatf("model accepts the command breaking rule %0d", rule));
        env.send(cmd);
        if (round == 1) env.send(broken((rule * 7) % 19));
        cmd = edge_legal(rule % 9);
        if (!env.model.legal(cmd, width, height, 8))
          pdl_mc_log::error($sformatf("model rejects the legal edge case %0d", rule % 9));
        env.send(cmd);
        if (round == 2) env.send(env.gen.random_legal());
        throttle();
      end
      env.wait_done();
    end
  endtask

  // READ ERRORS
  // One error block at a time, at the first, middle and last block of each plane and list
  task errors();
    int unsigned shapes[6][3] = '{'{8, 8, 0}, '{16, 16, 1}, '{64, 64, 1}, '{12, 24, 1}, '{64, 4, 0},
                                  '{24, 12, 1}};
    pdl_rd_req_t reads[$], plane_reads[$];
    pdl_mc_cmd_t cmd;
    int unsigned x, y, lists;
    random_timing();
    setup(320, 192);
    foreach (shapes[s]) begin
      for (int variant = 0; variant < 2; variant++) begin
        random_position(shapes[s][0], shapes[s][1], x, y);
        if (shapes[s][2])
          cmd = bi(x, y, shapes[s][0], shapes[s][1], mv_with_frac(variant ? 2 : 0),
                   mv_with_frac(1), mv_with_frac(3), mv_with_frac(variant ? 0 : 2));
        else cmd = uni(x, y, shapes[s][0], shapes[s][1], variant, mv_with_frac(3), mv_with_frac(2));
        for (int list = 0; list < 2; list++) begin
          if (!cmd.list[list].pred) continue;
          reads.delete();
          env.model.expect_reads(cmd, list, env.scoreboard.pic_width, env.scoreboard.pic_height,
                                 8, reads);
          for (int plane = 0; plane < 3; plane++) begin
            plane_reads.delete();
            foreach (reads[r]) if (reads[r].plane == plane) plane_reads.push_back(reads[r]);
            if (plane_reads.size() == 0) begin
              pdl_mc_log::error($sformatf("model reads no block of plane %0d", plane));
              continue;
            end
            for (int at = 0; at < 3; at++) begin
              pdl_rd_req_t block;
              block = plane_reads[at == 0 ? 0 : at == 1 ? plane_reads.size() / 2 :
                                  plane_reads.size() - 1];
              env.model.add_error_block(block.slot, block.plane, block.x, block.y);
              cmd.id = McIdW'(env.gen.take_id());
              env.send(cmd);
              env.wait_done();
              env.model.clear_error_blocks();
            end
          end
        end
      end
    end

    // Every block an error: a slot with no picture
    cmd = bi(64, 64, 16, 16, 3, 5, 7, 1);
    cmd.list[1].slot = 9;
    env.send(cmd);
    cmd = uni(128, 64, 32, 8, 0, 1, 2);
    cmd.list[0].slot = 9;
    env.send(cmd);
    env.wait_done();
  endtask

  // Error blocks scattered under random traffic
  task errors_traffic();
    random_timing();
    setup(320, 192);
    for (int n = 0; n < 40; n++)
      env.model.add_error_block($urandom_range(1), $urandom_range(2), $urandom_range(39),
                                $urandom_range(23));
    for (int n = 0; n < 600; n++) begin
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
    env.model.clear_error_blocks();
  endtask

  // OUTPUT BACK-PRESSURE
  task backpressure();
    random_timing();
    setup(640, 368);
    for (int phase = 0; phase < 8; phase++) begin
      env.out.ready_percent = phase % 2 ? 15 : 60;
      for (int n = 0; n < 80; n++) begin
        env.send(env.gen.random_legal());
        if (n % 40 == 20) env.out.hold_until = pdl_mc_log::cycle + 1000 + $urandom_range(2000);
        throttle();
      end
    end
    env.wait_done();
  endtask

  // READS HELD AT THE PORT
  // One port of each pipe is held as a watermark would hold it. The first command cannot
  // finish until the release, the later ones wait behind it, and nothing is lost.
  task port_hold();
    longint unsigned start, length = 6000;
    longint unsigned finished_before;
    env.ports.set_ideal();
    setup(320, 192);
    for (int round = 0; round < 3; round++) begin
      start = env.ports.cycle + 50;
      env.ports.add_hold(0, start, length);
      env.ports.add_hold(NumPorts / 2, start, length);
      if (round == 2) env.ports.add_hold(NumPorts - 1, start + 20, length);
      env.wait_cycles(60);
      finished_before = env.scoreboard.finished;
      env.send(round == 1 ? uni(64, 64, 32, 32, 0, 9, 3) : bi(64, 64, 32, 32, 9, 3, -2, 7));
      for (int n = 0; n < 12; n++) env.send(env.gen.random_legal());
      while (env.ports.cycle < start + length - 20) begin
        env.wait_cycles(1);
        if (env.scoreboard.finished != finished_before) begin
          pdl_mc_log::error($sformatf("a command finished at clock %0d, inside the port hold",
                                      env.ports.cycle));
          break;
        end
      end
      env.wait_done();
      if (env.scoreboard.finished != finished_before + 13)
        pdl_mc_log::error($sformatf("%0d commands finished after the hold, expected 13",
                                    env.scoreboard.finished - finished_before));
    end
  endtask

  // A port held for thousands of clocks in the middle of random traffic
  task port_hold_traffic();
    random_timing();
    setup(640, 368);
    for (int n = 0; n < 800; n++) begin
      if (n % 200 == 100)
        env.ports.add_hold($urandom_range(NumPorts - 1), env.ports.cycle + 10,
                           2000 + $urandom_range(3000));
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
  endtask

  // RANDOM MIXED TRAFFIC
  // Random shapes, vectors, weights and illegal commands, with random latency, port stalls
  // and output back-pressure
  task random_traffic(int unsigned depth, string source);
    pdl_mc_cmd_t cmd;
    random_timing();
    setup(Cfg.MaxWidth, Cfg.MaxHeight, depth, source);
    env.gen.far_percent = 5;
    for (int n = 0; n < 10; n++)
      env.model.add_error_block($urandom_range(1), $urandom_range(2), $urandom_range(200),
                                $urandom_range(100));
    for (int n = 0; n < 1500; n++) begin
      if (n % 300 == 0) begin
        env.ports.set_random(1, 1 + $urandom_range(80));
        env.ports.set_stalls(40 + $urandom_range(60));
        env.out.ready_percent = 30 + $urandom_range(70);
      end
      if ($urandom_range(99) < 5) cmd = broken($urandom_range(18));
      else cmd = env.gen.random_legal();
      env.send(cmd);
      throttle();
    end
    env.wait_done();
    env.model.clear_error_blocks();
  endtask

  // A write whose access phase falls in the first clock after reset is ignored
  task reset_with_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    env.apb.lock.get();
    env.vif.rst_n = 0;
    env.cmd.flush();
    env.scoreboard.restart();
    env.reads.restart();
    env.wait_cycles(3);
    env.vif.psel = 1;
    env.vif.penable = 0;
    env.vif.pwrite = 1;
    env.vif.paddr = addr;
    env.vif.pwdata = data;
    env.vif.pstrb = 4'hF;
    @(posedge env.vif.clk_i);
    #0.2 env.vif.rst_n = 1;
    env.reads.restart();
    @(negedge env.vif.clk_i);
    env.vif.penable = 1;
    @(negedge env.vif.clk_i);
    if (env.vif.pslverr_q) pdl_mc_log::error("PSLVERR in the first clock after reset");
    env.apb.idle();
    env.apb.lock.put();
  endtask

  // Answers 100 to 700 clocks late, so the ports run at the in-flight limit
  task long_latency();
    random_timing();
    env.ports.set_random(100, 700);
    env.ports.set_stalls(80);
    env.out.ready_percent = 60;
    setup(Cfg.MaxWidth, Cfg.MaxHeight, Cfg.SampleW);
    for (int n = 0; n < 500; n++) begin
      if (n % 125 == 60)
        env.ports.add_hold($urandom_range(NumPorts - 1), env.ports.cycle + 10,
                           1000 + $urandom_range(3000));
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
    for (int p = 0; p < int'(NumPorts); p++)
      pdl_mc_log::info($sformatf("port %0d: at most %0d reads in flight", p,
                                 env.ports.most_in_flight[p]));
  endtask

  // A random legal command placed on an edge or in a corner of the picture
  function pdl_mc_cmd_t edge_command(int unsigned range);
    pdl_mc_cmd_t cmd = env.gen.random_legal();
    int unsigned width = env.scoreboard.pic_width, height = env.scoreboard.pic_height;
    int unsigned side = $urandom_range(3);
    if (side == 0 || $urandom_range(3) == 0) cmd.x = 0;
    if (side == 1 || $urandom_range(3) == 0) cmd.x = McPosW'(width - cmd.w);
    if (side == 2 || $urandom_range(3) == 0) cmd.y = 0;
    if (side == 3 || $urandom_range(3) == 0) cmd.y = McPosW'(height - cmd.h);
    for (int l = 0; l < 2; l++) begin
      int mv_x = int'($urandom_range(2 * range)) - int'(range);
      int mv_y = int'($urandom_range(2 * range)) - int'(range);
      if ($urandom_range(4) == 0) mv_x = int'($urandom_range(65535)) - 32768;
      if ($urandom_range(4) == 0) mv_y = int'($urandom_range(65535)) - 32768;
      cmd.list[l].mv.x = McMvW'(mv_x);
      cmd.list[l].mv.y = McMvW'(mv_y);
    end
    return cmd;
  endfunction

  // PUs on the edges and in the corners of the build's largest picture
  task full_edges();
    random_timing();
    setup(Cfg.MaxWidth, Cfg.MaxHeight, Cfg.SampleW, "mandelbrot");
    for (int n = 0; n < 1000; n++) begin
      env.send(edge_command(128));
      throttle();
    end
    env.wait_done();
  endtask

  // Error blocks at the edges of small pictures, under windows clamped at those edges
  task edge_errors();
    int unsigned sizes[6][2] = '{'{8, 8}, '{16, 8}, '{24, 16}, '{64, 32}, '{128, 64}, '{40, 24}};
    int unsigned width, height, columns, rows;
    random_timing();
    foreach (sizes[s]) begin
      env.wait_done();
      env.model.clear_error_blocks();
      width = sizes[s][0];
      height = sizes[s][1];
      setup(width, height, Cfg.SampleW);
      for (int slot = 0; slot < 2; slot++)
        for (int plane = 0; plane < 3; plane++) begin
          columns = (plane == 0 ? width : width / 2) / 4;
          rows = (plane == 0 ? height : height / 2) / 4;
          case ((s + slot + plane) % 4)
            0: env.model.add_error_block(slot, plane, 0, 0);
            1: env.model.add_error_block(slot, plane, columns - 1, rows - 1);
            2: env.model.add_error_block(slot, plane, columns - 1, 0);
            default: env.model.add_error_block(slot, plane, 0, rows - 1);
          endcase
          if (columns > 2 && rows > 2)
            env.model.add_error_block(slot, plane, $urandom_range(columns - 1), rows - 1);
        end
      for (int n = 0; n < 250; n++) begin
        env.send(edge_command(4 * width));
        throttle();
      end
    end
    env.wait_done();
    env.model.clear_error_blocks();
  endtask

  // SOAK
  // Phases of random traffic with a new geometry, bit depth and pictures each, and port holds,
  // error blocks, illegal commands and back-pressure at once
  task soak();
    int unsigned widths[5] = '{8 * ((Cfg.MaxWidth / 8) - $urandom_range(3)), 640, 352, 104, 64};
    int unsigned heights[5] = '{8 * ((Cfg.MaxHeight / 8) - $urandom_range(3)), 368, 200, 56, 136};
    int unsigned width, height, depth;
    pdl_mc_cmd_t cmd;
    for (int phase = 0; phase < 6; phase++) begin
      env.wait_done();
      env.model.clear_error_blocks();
      width = widths[phase % 5];
      height = heights[(phase + 2) % 5];
      depth = Cfg.SampleW == 10 && phase % 2 ? 10 : 8;
      env.ports.set_random(1, 1 + $urandom_range(60));
      env.ports.set_stalls(50 + $urandom_range(50));
      env.out.ready_percent = 20 + $urandom_range(80);
      env.cmd.gap_percent = $urandom_range(30);
      setup(width, height, depth, phase == 2 ? "testsrc2_noisy" : "");
      env.gen.far_percent = 5;
      env.gen.explicit_percent = 40;
      for (int n = 0; n < 12; n++)
        env.model.add_error_block($urandom_range(1), $urandom_range(2),
                                  $urandom_range((width / 4) - 1), $urandom_range((height / 4) - 1));
      for (int n = 0; n < 400; n++) begin
        if (n % 150 == 75)
          env.ports.add_hold($urandom_range(NumPorts - 1), env.ports.cycle + $urandom_range(50),
                             500 + $urandom_range(2500));
        if ($urandom_range(99) < 5) cmd = broken($urandom_range(18));
        else cmd = env.gen.random_legal();
        env.send(cmd);
        throttle();
      end
    end
    env.wait_done();
    env.model.clear_error_blocks();
  endtask

  // RESET IN TRAFFIC
  // Reset at random points of a run, then a fresh setup whose run must check clean
  task reset_traffic();
    logic [31:0] value;
    random_timing();
    for (int round = 0; round < 4; round++) begin
      setup(320, 192);
      for (int n = 0; n < 40; n++) env.send(env.gen.random_legal());
      if (round == 3) env.ports.add_hold(0, env.ports.cycle + 10, 3000);
      env.wait_cycles(100 + $urandom_range(1500));
      env.reset(1 + $urandom_range(5));

      // First clock after reset: registers at their reset values
      env.apb.check(McRegCtrl, 0, "CTRL after reset");
      env.apb.check(McRegStatus, 1, "STATUS after reset");
      env.apb.check(McRegCntCommands, 0, "CNT_COMMANDS after reset");
      env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH after reset");
      env.apb.check(McRegIrqStatus, 0, "IRQ_STATUS after reset");
      env.apb.check(McRegFailId, 0, "FAIL_ID after reset");
      env.ports.holds.delete();
    end
    reset_with_write(McRegCtrl, 1);
    env.apb.check(McRegCtrl, 0, "CTRL after a write in the first clock after reset");
    reset_with_write(McRegPicWidth, 320);
    env.apb.check(McRegPicWidth, Cfg.MaxWidth, "PIC_WIDTH after a write in the first clock after reset");
    env.reset(2);
    setup(320, 192);
    for (int n = 0; n < 200; n++) begin
      env.send(env.gen.random_legal());
      throttle();
    end
    env.wait_done();
    env.apb.read(McRegCntCommands, value);
    if (value != 200) pdl_mc_log::error($sformatf("CNT_COMMANDS %0d after the clean run, expected 200", value));
  endtask
endclass
