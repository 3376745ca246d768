// Layout build: the engine's command unit at the small build's sizes.
module pdl_mc_cmd_small
  import pdl_mc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        enable_i,
    input logic        bd10_i,
    input logic [12:0] pic_width_i,
    input logic [12:0] pic_height_i,
    input logic        hold_i,

    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  pdl_mc_cmd_t cmd_i,

    output logic        [McPipes-1:0] job_valid_o,
    input  logic        [McPipes-1:0] job_ready_i,
    output pdl_mc_job_t [McPipes-1:0] job_o,

    output logic          order_valid_o,
    input  logic          order_ready_i,
    output pdl_mc_order_t order_o,

    output logic busy_o,
    output logic accepted_o,
    output logic illegal_o
);

  pdl_mc_cmd #(
      .Cfg  (McCfgSmall),
      .cmd_t(pdl_mc_cmd_t)
  ) u_cmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .bd10_i       (bd10_i),
      .pic_width_i  (pic_width_i),
      .pic_height_i (pic_height_i),
      .hold_i       (hold_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .job_valid_o  (job_valid_o),
      .job_ready_i  (job_ready_i),
      .job_o        (job_o),
      .order_valid_o(order_valid_o),
      .order_ready_i(order_ready_i),
      .order_o      (order_o),
      .busy_o       (busy_o),
      .accepted_o   (accepted_o),
      .illegal_o    (illegal_o)
  );

endmodule
