package pdl_tb_build_pkg;
  import pdl_pkg::*;

`ifdef PDL_BUILD_LARGE
  localparam pdl_cfg_t Cfg = CfgLarge;
  localparam string BuildName = "large";
`elsif PDL_BUILD_LAYOUT
  localparam pdl_cfg_t Cfg = CfgLayout;
  localparam string BuildName = "layout";
`else
  localparam pdl_cfg_t Cfg = CfgSmall;
  localparam string BuildName = "small";
`endif

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumCtx = Cfg.NumCtx;

endpackage
