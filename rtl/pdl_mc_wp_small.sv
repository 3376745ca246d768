// Layout build: the engine's weighted prediction at the small build's sizes.
module pdl_mc_wp_small
  import pdl_mc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        bd10_i,
    input  logic          [McPipes-1:0] pred_valid_i,
    output logic          [McPipes-1:0] pred_ready_o,
    input  pdl_mc_pred_t  [McPipes-1:0] pred_i,
    output logic          [McPipes-1:0] obeat_valid_o,
    input  logic          [McPipes-1:0] obeat_ready_i,
    output pdl_mc_obeat_t [McPipes-1:0] obeat_o
);

  pdl_mc_wp #(
      .Cfg(McCfgSmall)
  ) u_wp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bd10_i       (bd10_i),
      .pred_valid_i (pred_valid_i),
      .pred_ready_o (pred_ready_o),
      .pred_i       (pred_i),
      .obeat_valid_o(obeat_valid_o),
      .obeat_ready_i(obeat_ready_i),
      .obeat_o      (obeat_o)
  );

endmodule
