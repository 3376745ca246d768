package pdl_mc_tb_build_pkg;
  import pdl_mc_pkg::*;

`ifdef PDL_MC_BUILD_LARGE
  localparam pdl_mc_cfg_t Cfg = McCfgLarge;
  localparam string BuildName = "large";
`elsif PDL_MC_BUILD_DUAL
  localparam pdl_mc_cfg_t Cfg = McCfgDual;
  localparam string BuildName = "dual";
`else
  localparam pdl_mc_cfg_t Cfg = McCfgSmall;
  localparam string BuildName = "small";
`endif

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned MaxDepth = Cfg.SampleW;

endpackage
