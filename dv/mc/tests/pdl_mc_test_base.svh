class pdl_mc_test_base;
  pdl_mc_env env;

  function new(pdl_mc_env env);
    this.env = env;
  endfunction

  // Geometry, bit depth, reference pictures in slots 0 and 1, and enable
  task setup(int unsigned width = Cfg.MaxWidth, int unsigned height = Cfg.MaxHeight,
             int unsigned depth = 8, string source = "");
    env.configure(width, height, depth);
    if (source == "") begin
      env.random_picture(0, 1000 + $urandom_range(999));
      env.random_picture(1, 2000 + $urandom_range(999));
    end else begin
      env.content_picture(0, source);
      env.content_picture(1, source == "mandelbrot" ? "testsrc2_noisy" : "mandelbrot");
    end
    env.gen.slots = '{0, 1};
    env.enable();
  endtask

  function pdl_mc_cmd_t uni(int unsigned x, int unsigned y, int unsigned w, int unsigned h,
                            int unsigned list, int mv_x, int mv_y);
    pdl_mc_cmd_t cmd = env.gen.base(x, y, w, h);
    cmd.list[0].pred = 0;
    env.gen.set_mv(cmd, list, mv_x, mv_y);
    cmd.list[list].slot = SlotW'(list);
    return cmd;
  endfunction

  function pdl_mc_cmd_t bi(int unsigned x, int unsigned y, int unsigned w, int unsigned h,
                           int mv0_x, int mv0_y, int mv1_x, int mv1_y);
    pdl_mc_cmd_t cmd = env.gen.base(x, y, w, h);
    env.gen.set_mv(cmd, 0, mv0_x, mv0_y);
    env.gen.set_mv(cmd, 1, mv1_x, mv1_y);
    cmd.list[0].slot = 0;
    cmd.list[1].slot = 1;
    return cmd;
  endfunction

  // VECTORS
  // A vector component with the given fraction, within range samples of the PU
  function int mv_with_frac(int unsigned frac, int unsigned range = 32, int unsigned unit = 4);
    return int'(unit) * (int'($urandom_range(2 * range)) - int'(range)) + int'(frac);
  endfunction

  // Fraction kinds: 0 integer, 1 horizontal only, 2 vertical only, 3 both
  function void mv_of_kind(int unsigned kind, output int mv_x, output int mv_y);
    mv_x = mv_with_frac(kind[0] ? $urandom_range(1, 3) : 0);
    mv_y = mv_with_frac(kind[1] ? $urandom_range(1, 3) : 0);
  endfunction

  function void random_position(int unsigned w, int unsigned h, output int unsigned x,
                                output int unsigned y);
    x = 4 * $urandom_range((env.scoreboard.pic_width - w) / 4);
    y = 4 * $urandom_range((env.scoreboard.pic_height - h) / 4);
  endfunction

  // Traffic shape of the random tests
  function void random_timing();
    env.ports.set_random(1, 40);
    env.ports.set_stalls(75);
    env.out.ready_percent = 70;
    env.cmd.gap_percent = 10;
  endfunction

  // Commands kept below this many outstanding beats, so that the model's queue stays short
  task throttle(int unsigned beats = 4000);
    while (env.scoreboard.expected.size() + 64 * env.cmd.queue.size() > beats)
      env.wait_cycles(16);
  endtask
endclass
