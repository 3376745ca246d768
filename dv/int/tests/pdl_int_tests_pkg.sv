package pdl_int_tests_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_tb_build_pkg::NumPorts;
  import pdl_tb_build_pkg::NumCtx;
  import pdl_ref_pkg::*;
  import pdl_env_pkg::*;
  import pdl_top_tests_pkg::*;
  import pdl_mc_ref_pkg::*;
  import pdl_mc_env_pkg::*;
  import pdl_int_env_pkg::*;

  `include "pdl_int_tests.svh"

endpackage
