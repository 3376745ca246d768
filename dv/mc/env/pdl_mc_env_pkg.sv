package pdl_mc_env_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_tb_build_pkg::*;
  import pdl_mc_ref_pkg::*;

  `include "pdl_mc_regs.svh"
  `include "pdl_mc_log.svh"
  `include "pdl_mc_port_model.svh"
  `include "pdl_mc_apb_driver.svh"
  `include "pdl_mc_read_checker.svh"
  `include "pdl_mc_scoreboard.svh"
  `include "pdl_mc_cmd_driver.svh"
  `include "pdl_mc_out_monitor.svh"
  `include "pdl_mc_cmd_gen.svh"
`ifdef PDL_MC_COVERAGE
  `include "pdl_mc_coverage.svh"
`endif
  `include "pdl_mc_env.svh"

endpackage
