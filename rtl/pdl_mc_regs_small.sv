// Layout build: the engine's register block at the small build's sizes.
module pdl_mc_regs_small
  import pdl_pkg::ApbAddrW;
  import pdl_pkg::ApbDataW;
  import pdl_mc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,

    input  pdl_mc_events_t        events_i,
    input  logic                  busy_i,
    output logic                  enable_o,
    output logic                  bd10_o,
    output logic           [12:0] pic_width_o,
    output logic           [12:0] pic_height_o,
    output logic                  hold_o
);

  pdl_mc_regs #(
      .Cfg(McCfgSmall)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .events_i    (events_i),
      .busy_i      (busy_i),
      .enable_o    (enable_o),
      .bd10_o      (bd10_o),
      .pic_width_o (pic_width_o),
      .pic_height_o(pic_height_o),
      .hold_o      (hold_o)
  );

endmodule
