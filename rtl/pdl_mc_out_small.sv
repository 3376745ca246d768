// Layout build: the engine's output unit at the small build's sizes.
module pdl_mc_out_small
  import pdl_mc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          [McPipes-1:0] obeat_valid_i,
    output logic          [McPipes-1:0] obeat_ready_o,
    input  pdl_mc_obeat_t [McPipes-1:0] obeat_i,

    input  logic          order_valid_i,
    output logic          order_ready_o,
    input  pdl_mc_order_t order_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output pdl_mc_beat8_t out_o,

    output logic                       done_o,
    output logic           [McIdW-1:0] done_id_o,
    output pdl_mc_status_e             done_status_o,
    output logic                       held_o
);

  pdl_mc_out #(
      .Cfg   (McCfgSmall),
      .beat_t(pdl_mc_beat8_t)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .obeat_valid_i(obeat_valid_i),
      .obeat_ready_o(obeat_ready_o),
      .obeat_i      (obeat_i),
      .order_valid_i(order_valid_i),
      .order_ready_o(order_ready_o),
      .order_i      (order_i),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_o        (out_o),
      .done_o       (done_o),
      .done_id_o    (done_id_o),
      .done_status_o(done_status_o),
      .held_o       (held_o)
  );

endmodule
