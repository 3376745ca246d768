// Two-port 1080p 8-bit engine, two of which share the small frame store's read ports.
module pdl_mc_dual
  import pdl_pkg::ApbAddrW;
  import pdl_pkg::ApbDataW;
  import pdl_pkg::pdl_rd_req_t;
  import pdl_pkg::pdl_rd_rsp_t;
  import pdl_mc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  pdl_mc_cmd_t cmd_i,

    output logic        [McCfgDual.NumPorts-1:0] rd_req_valid_o,
    input  logic        [McCfgDual.NumPorts-1:0] rd_req_ready_i,
    output pdl_rd_req_t [McCfgDual.NumPorts-1:0] rd_req_o,
    input  logic        [McCfgDual.NumPorts-1:0] rd_rsp_valid_i,
    output logic        [McCfgDual.NumPorts-1:0] rd_rsp_ready_o,
    input  pdl_rd_rsp_t [McCfgDual.NumPorts-1:0] rd_rsp_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output pdl_mc_beat8_t out_o,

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
    output logic                irq_o
);

  pdl_mc #(
      .Cfg     (McCfgDual),
      .cmd_t   (pdl_mc_cmd_t),
      .beat_t  (pdl_mc_beat8_t),
      .rd_req_t(pdl_rd_req_t),
      .rd_rsp_t(pdl_rd_rsp_t)
  ) u_mc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_o         (out_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

endmodule
