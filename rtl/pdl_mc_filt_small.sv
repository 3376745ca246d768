// Layout build: one filter of the engine at the small build's sizes.
module pdl_mc_filt_small
  import pdl_mc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         bd10_i,
    input  logic         seg_valid_i,
    output logic         seg_ready_o,
    input  pdl_mc_seg_t  seg_i,
    output logic         pred_valid_o,
    input  logic         pred_ready_i,
    output pdl_mc_pred_t pred_o
);

  pdl_mc_filt #(
      .Cfg(McCfgSmall)
  ) u_filt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bd10_i      (bd10_i),
      .seg_valid_i (seg_valid_i),
      .seg_ready_o (seg_ready_o),
      .seg_i       (seg_i),
      .pred_valid_o(pred_valid_o),
      .pred_ready_i(pred_ready_i),
      .pred_o      (pred_o)
  );

endmodule
