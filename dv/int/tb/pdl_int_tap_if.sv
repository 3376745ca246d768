interface pdl_int_tap_if (
    input logic clk_i
);
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;

  logic                       rst_n;
  logic        [NumPorts-1:0] req_valid;
  logic        [NumPorts-1:0] req_ready;
  pdl_rd_req_t [NumPorts-1:0] req;
  logic        [NumPorts-1:0] rsp_valid;
  logic        [NumPorts-1:0] rsp_ready;
  pdl_rd_rsp_t [NumPorts-1:0] rsp;

  // The monitor looks on the falling edge, so the interface keeps what the
  // last rising edge transferred
  logic        [NumPorts-1:0] req_fire_q;
  logic        [NumPorts-1:0] req_wait_q;
  pdl_rd_req_t [NumPorts-1:0] req_q;
  logic        [NumPorts-1:0] rsp_fire_q;
  pdl_rd_rsp_t [NumPorts-1:0] rsp_q;

  always @(posedge clk_i) begin
    req_fire_q <= rst_n ? req_valid & req_ready : '0;
    req_wait_q <= rst_n ? req_valid & ~req_ready : '0;
    req_q      <= req;
    rsp_fire_q <= rst_n ? rsp_valid & rsp_ready : '0;
    rsp_q      <= rsp;
  end
endinterface
