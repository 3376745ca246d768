// Layout build: one band unit of the engine at the small build's sizes.
module pdl_mc_band_small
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

    input  logic        [TakeW-1:0] blk_avail_i,
    input  pdl_mc_blk_t [Ports-1:0] blk_i,
    output logic        [TakeW-1:0] blk_take_o,

    output logic        seg_valid_o,
    input  logic        seg_ready_i,
    output pdl_mc_seg_t seg_o,

    output logic wait_o
);

  pdl_mc_band #(
      .Cfg(McCfgSmall)
  ) u_band (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_i      (job_i),
      .blk_avail_i(blk_avail_i),
      .blk_i      (blk_i),
      .blk_take_o (blk_take_o),
      .seg_valid_o(seg_valid_o),
      .seg_ready_i(seg_ready_i),
      .seg_o      (seg_o),
      .wait_o     (wait_o)
  );

endmodule
