package pdl_mc_tests_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_tb_build_pkg::*;
  import pdl_mc_ref_pkg::*;
  import pdl_mc_env_pkg::*;

  `include "pdl_mc_test_base.svh"
  `include "pdl_mc_basic_tests.svh"

  task automatic run_test(pdl_mc_env env);
    pdl_mc_basic_tests basic = new(env);
    bit found;
    basic.run(found);
    if (found) return;
    pdl_mc_log::error($sformatf("unknown test %s", env.test_name));
  endtask

endpackage
