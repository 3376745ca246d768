interface pdl_mc_port_if (
    input logic clk,
    input logic rst_n
);
  import pdl_pkg::*;

  logic        [7:0] req_valid;
  logic        [7:0] req_ready;
  pdl_rd_req_t [7:0] req;
  logic        [7:0] rsp_valid;
  logic        [7:0] rsp_ready;
  pdl_rd_rsp_t [7:0] rsp;

  // The port model drives and looks on the falling edge, so the interface
  // keeps what each rising edge saw
  logic              rst_n_q;
  logic        [7:0] req_valid_q;
  logic        [7:0] req_ready_q;
  pdl_rd_req_t [7:0] req_q;
  logic        [7:0] rsp_valid_q;
  logic        [7:0] rsp_ready_q;

  always @(posedge clk) begin
    rst_n_q     <= rst_n;
    req_valid_q <= req_valid;
    req_ready_q <= req_ready;
    req_q       <= req;
    rsp_valid_q <= rsp_valid;
    rsp_ready_q <= rsp_ready;
  end
endinterface
