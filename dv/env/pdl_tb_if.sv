interface pdl_wr_if (
    input logic clk_i
);
  import pdl_pkg::*;

  logic         valid;
  logic         ready;
  pdl_wr_beat_t beat;

  logic         fire_q;
  logic         stall_q;

  // The classes drive and look on the falling edge, so every interface keeps
  // what its rising edge transferred
  always @(posedge clk_i) begin
    fire_q  <= valid && ready;
    stall_q <= valid && !ready;
  end
endinterface

interface pdl_rd_if (
    input logic clk_i
);
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;

  logic        [NumPorts-1:0] req_valid;
  logic        [NumPorts-1:0] req_ready;
  pdl_rd_req_t [NumPorts-1:0] req;
  logic        [NumPorts-1:0] rsp_valid;
  logic        [NumPorts-1:0] rsp_ready;
  pdl_rd_rsp_t [NumPorts-1:0] rsp;

  logic        [NumPorts-1:0] req_fire_q;
  logic        [NumPorts-1:0] rsp_fire_q;
  pdl_rd_rsp_t [NumPorts-1:0] rsp_q;

  always @(posedge clk_i) begin
    req_fire_q <= req_valid & req_ready;
    rsp_fire_q <= rsp_valid & rsp_ready;
    rsp_q      <= rsp;
  end
endinterface

interface pdl_bank_if (
    input logic clk_i
);
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;

  pdl_bank_req_t [NumBanks-1:0]               req;
  logic          [NumBanks-1:0][WordBits-1:0] rdata;
  logic          [NumBanks-1:0]               pwr_req;
  logic          [NumBanks-1:0]               pwr_ack;

  pdl_bank_req_t [NumBanks-1:0]               req_q;
  logic          [NumBanks-1:0]               pwr_req_q;
  logic          [NumBanks-1:0]               pwr_ack_q;

  always @(posedge clk_i) begin
    req_q     <= req;
    pwr_req_q <= pwr_req;
    pwr_ack_q <= pwr_ack;
  end
endinterface

interface pdl_apb_if (
    input logic clk_i
);
  import pdl_pkg::*;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;

  logic                done_q;
  logic [ApbDataW-1:0] prdata_q;
  logic                pslverr_q;

  always @(posedge clk_i) begin
    done_q    <= psel && penable && pready;
    prdata_q  <= prdata;
    pslverr_q <= pslverr;
  end
endinterface

interface pdl_sys_if (
    input logic clk_i
);
  logic rst_n;
  logic rst_n_q;

  always @(posedge clk_i) rst_n_q <= rst_n;
endinterface
