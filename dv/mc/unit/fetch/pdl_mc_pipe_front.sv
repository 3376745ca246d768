// Fetch and band of one pipe, joined as in the engine, for the unit testbench and lint.
module pdl_mc_pipe_front
  import pdl_mc_pkg::*;
#(
    parameter int unsigned Build = 0,  // 0 large, 1 small, 2 dual, 3 six ports
    localparam pdl_mc_cfg_t Cfg = (Build == 1) ? McCfgSmall : (Build == 2) ? McCfgDual :
        (Build == 3) ?
    '{
        NumPorts: 6,
        SampleW: 10,
        MaxWidth: 3840,
        MaxHeight: 2176,
        PortFifoDepth: 36,
        OutFifoDepth: 8,
        OrderDepth: 16,
        JobDepth: 6
    }
    : McCfgLarge,
    localparam int unsigned Ports = Cfg.NumPorts / 2,
    localparam int unsigned TakeW = $clog2(Ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  pdl_mc_job_t job_i,

    output logic                 [Ports-1:0] rd_req_valid_o,
    input  logic                 [Ports-1:0] rd_req_ready_i,
    output pdl_pkg::pdl_rd_req_t [Ports-1:0] rd_req_o,
    input  logic                 [Ports-1:0] rd_rsp_valid_i,
    output logic                 [Ports-1:0] rd_rsp_ready_o,
    input  pdl_pkg::pdl_rd_rsp_t [Ports-1:0] rd_rsp_i,

    output logic        seg_valid_o,
    input  logic        seg_ready_i,
    output pdl_mc_seg_t seg_o,

    output logic             wait_o,
    output logic [TakeW-1:0] requested_o,
    output logic [TakeW-1:0] read_errors_o
);

  logic                    band_job_valid;
  logic                    band_job_ready;
  pdl_mc_job_t             band_job;
  logic        [TakeW-1:0] blk_avail;
  pdl_mc_blk_t [Ports-1:0] blk;
  logic        [TakeW-1:0] blk_take;

  pdl_mc_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_ready_o  (rd_rsp_ready_o),
      .rd_rsp_i        (rd_rsp_i),
      .band_job_valid_o(band_job_valid),
      .band_job_ready_i(band_job_ready),
      .band_job_o      (band_job),
      .blk_avail_o     (blk_avail),
      .blk_o           (blk),
      .blk_take_i      (blk_take),
      .requested_o     (requested_o),
      .read_errors_o   (read_errors_o)
  );

  pdl_mc_band #(
      .Cfg(Cfg)
  ) u_band (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(band_job_valid),
      .job_ready_o(band_job_ready),
      .job_i      (band_job),
      .blk_avail_i(blk_avail),
      .blk_i      (blk),
      .blk_take_o (blk_take),
      .seg_valid_o(seg_valid_o),
      .seg_ready_i(seg_ready_i),
      .seg_o      (seg_o),
      .wait_o     (wait_o)
  );

endmodule
