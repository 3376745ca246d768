package pdl_env_pkg;
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;
  import pdl_ref_pkg::*;

  `include "pdl_log.svh"
  `include "pdl_geometry.svh"
  `include "pdl_picture.svh"
  `include "pdl_planner.svh"
  `include "pdl_bank_model.svh"
  `include "pdl_apb_driver.svh"
  `include "pdl_host.svh"
  `include "pdl_scoreboard.svh"
  `include "pdl_wr_driver.svh"
  `include "pdl_rd_driver.svh"
  `include "pdl_pwr_monitor.svh"
  `include "pdl_env.svh"

endpackage
