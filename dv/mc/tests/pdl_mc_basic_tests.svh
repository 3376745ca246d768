class pdl_mc_basic_tests extends pdl_mc_test_base;
  function new(pdl_mc_env env);
    super.new(env);
  endfunction

  task run(output bit found);
    found = 1;
    case (env.test_name)
      "mc_smoke": smoke();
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
endclass
