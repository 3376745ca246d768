// Layout build: one fetch unit of the engine at the small build's sizes.
module pdl_mc_fetch_small
  import pdl_pkg::pdl_rd_req_t;
  import pdl_pkg::pdl_rd_rsp_t;
  import pdl_mc_pkg::*;
#(
    localparam int unsigned Ports = McCfgSmall.NumPorts / McPipes,
    localparam int unsigned TakeW = $clog2(Ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  pdl_mc_job_t job_i,

    output logic        [Ports-1:0] rd_req_valid_o,
    input  logic        [Ports-1:0] rd_req_ready_i,
    output pdl_rd_req_t [Ports-1:0] rd_req_o,
    input  logic        [Ports-1:0] rd_rsp_valid_i,
    output logic        [Ports-1:0] rd_rsp_ready_o,
    input  pdl_rd_rsp_t [Ports-1:0] rd_rsp_i,

    output logic                    band_job_valid_o,
    input  logic                    band_job_ready_i,
    output pdl_mc_job_t             band_job_o,
    output logic        [TakeW-1:0] blk_avail_o,
    output pdl_mc_blk_t [Ports-1:0] blk_o,
    input  logic        [TakeW-1:0] blk_take_i,

    output logic [TakeW-1:0] requested_o,
    output logic [TakeW-1:0] read_errors_o
);

  pdl_mc_fetch #(
      .Cfg     (McCfgSmall),
      .rd_req_t(pdl_rd_req_t),
      .rd_rsp_t(pdl_rd_rsp_t)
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
      .band_job_valid_o(band_job_valid_o),
      .band_job_ready_i(band_job_ready_i),
      .band_job_o      (band_job_o),
      .blk_avail_o     (blk_avail_o),
      .blk_o           (blk_o),
      .blk_take_i      (blk_take_i),
      .requested_o     (requested_o),
      .read_errors_o   (read_errors_o)
  );

endmodule
