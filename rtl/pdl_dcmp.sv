// Block decompressor, one lane per lookup bank.
module pdl_dcmp
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type desc_t = pdl_dcmp_desc_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter type fill_t = pdl_fill_t,
    localparam int unsigned NumLanes = Cfg.NumLookupBanks
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  [NumLanes-1:0] desc_valid_i,
    output logic  [NumLanes-1:0] desc_ready_o,
    input  desc_t [NumLanes-1:0] desc_i,

    input logic     [NumLanes-1:0] data_valid_i,
    input brd_rsp_t [NumLanes-1:0] data_i,

    output logic  [NumLanes-1:0] fill_valid_o,
    output fill_t [NumLanes-1:0] fill_o
);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    pdl_dcmp_lane #(
        .desc_t   (desc_t),
        .brd_rsp_t(brd_rsp_t),
        .fill_t   (fill_t)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .desc_valid_i(desc_valid_i[l]),
        .desc_ready_o(desc_ready_o[l]),
        .desc_i      (desc_i[l]),
        .data_valid_i(data_valid_i[l]),
        .data_i      (data_i[l]),
        .fill_valid_o(fill_valid_o[l]),
        .fill_o      (fill_o[l])
    );
  end

endmodule
