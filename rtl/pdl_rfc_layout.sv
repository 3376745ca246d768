// Layout build: the small build at reduced sizes for the layout flow.
module pdl_rfc_layout
  import pdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         wr_valid_i,
    output logic         wr_ready_o,
    input  pdl_wr_beat_t wr_beat_i,

    input  logic        [CfgLayout.NumPorts-1:0] rd_req_valid_i,
    output logic        [CfgLayout.NumPorts-1:0] rd_req_ready_o,
    input  pdl_rd_req_t [CfgLayout.NumPorts-1:0] rd_req_i,
    output logic        [CfgLayout.NumPorts-1:0] rd_rsp_valid_o,
    input  logic        [CfgLayout.NumPorts-1:0] rd_rsp_ready_i,
    output pdl_rd_rsp_t [CfgLayout.NumPorts-1:0] rd_rsp_o,

    output pdl_bank_req_t [CfgLayout.NumBanks-1:0]               bank_req_o,
    input  logic          [CfgLayout.NumBanks-1:0][WordBits-1:0] bank_rdata_i,
    output logic          [CfgLayout.NumBanks-1:0]               bank_pwr_req_o,
    input  logic          [CfgLayout.NumBanks-1:0]               bank_pwr_ack_i,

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

  pdl_rfc #(
      .Cfg(CfgLayout)
  ) u_rfc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid_i),
      .wr_ready_o    (wr_ready_o),
      .wr_beat_i     (wr_beat_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_ready_i(rd_rsp_ready_i),
      .rd_rsp_o      (rd_rsp_o),
      .bank_req_o    (bank_req_o),
      .bank_rdata_i  (bank_rdata_i),
      .bank_pwr_req_o(bank_pwr_req_o),
      .bank_pwr_ack_i(bank_pwr_ack_i),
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
