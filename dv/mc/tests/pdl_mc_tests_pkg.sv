package pdl_mc_tests_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_tb_build_pkg::*;
  import pdl_mc_ref_pkg::*;
  import pdl_mc_env_pkg::*;

  import "DPI-C" function int pdl_mc_hdr_lookup(
    input string name,
    output int unsigned value
  );

  `include "pdl_mc_test_base.svh"
  `include "pdl_mc_basic_tests.svh"
  `include "pdl_mc_stress_tests.svh"
  `include "pdl_mc_reg_tests.svh"
  `include "pdl_mc_rate_tests.svh"

  task automatic run_test(pdl_mc_env env);
    pdl_mc_basic_tests basic = new(env);
    pdl_mc_stress_tests stress = new(env);
    pdl_mc_reg_tests regs = new(env);
    pdl_mc_rate_tests rates = new(env);
    bit found;
    basic.run(found);
    if (!found) stress.run(found);
    if (!found) regs.run(found);
    if (!found) rates.run(found);
    if (found) return;
    pdl_mc_log::error($sformatf("unknown test %s", env.test_name));
  endtask

endpackage
