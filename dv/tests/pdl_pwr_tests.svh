  class pdl_pwr_tests extends pdl_rd_tests;

    function new(pdl_env env);
      super.new(env);
    endfunction

    virtual task run();
      case (env.test_name)
        default: super.run();
      endcase
    endtask
  endclass

