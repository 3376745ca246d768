  // Directed tests for RTL lines and branches that the other lists leave unrun
  class pdl_cov_tests extends pdl_life_tests;
    function new(pdl_env env);
      super.new(env);
    endfunction

    static task start(pdl_env env);
      pdl_cov_tests test = new(env);
      test.run_cov();
    endtask

    task run_cov();
      case (env.test_name)
        default: pdl_log::error($sformatf("unknown test %s", env.test_name));
      endcase
    endtask
  endclass
