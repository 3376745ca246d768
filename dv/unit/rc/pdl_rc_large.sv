// Large-build instance of the read cache for lint.
module pdl_rc_large
  import pdl_pkg::*;
#(
    localparam pdl_cfg_t    Cfg = CfgLarge,
    localparam int unsigned NumLanes = Cfg.NumLookupBanks,
    localparam int unsigned PortCountW = $clog2(Cfg.NumPorts + 1),
    localparam int unsigned LaneCountW = $clog2(2 * Cfg.NumLookupBanks + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input pdl_geom_t                          geom_i,
    input logic                               cache_en_i,
    input pdl_slot_e [NumSlots-1:0]           slot_state_i,
    input logic      [NumSlots-1:0][RowW-1:0] watermark_i,

    input  logic        [Cfg.NumPorts-1:0] req_valid_i,
    output logic        [Cfg.NumPorts-1:0] req_ready_o,
    input  pdl_rd_req_t [Cfg.NumPorts-1:0] req_i,
    output logic        [Cfg.NumPorts-1:0] rsp_valid_o,
    input  logic        [Cfg.NumPorts-1:0] rsp_ready_i,
    output pdl_rd_rsp_t [Cfg.NumPorts-1:0] rsp_o,

    output logic      [NumLanes-1:0] miss_valid_o,
    input  logic      [NumLanes-1:0] miss_ready_i,
    output pdl_miss_t [NumLanes-1:0] miss_o,
    input  logic      [NumLanes-1:0] fill_valid_i,
    input  pdl_fill_t [NumLanes-1:0] fill_i,

    input  logic                inval_valid_i,
    input  logic [   SlotW-1:0] inval_slot_i,
    output logic                inval_done_o,
    output logic [NumSlots-1:0] slot_idle_o,

    output logic     err_valid_o,
    output pdl_err_t err_o,

    output logic [PortCountW-1:0] cnt_rd_reqs_o,
    output logic [LaneCountW-1:0] cnt_hits_o,
    output logic [LaneCountW-1:0] cnt_misses_o,
    output logic [PortCountW-1:0] cnt_held_o
);

  pdl_rc #(
      .Cfg(Cfg)
  ) u_rc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom_i),
      .cache_en_i   (cache_en_i),
      .slot_state_i (slot_state_i),
      .watermark_i  (watermark_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_o        (rsp_o),
      .miss_valid_o (miss_valid_o),
      .miss_ready_i (miss_ready_i),
      .miss_o       (miss_o),
      .fill_valid_i (fill_valid_i),
      .fill_i       (fill_i),
      .inval_valid_i(inval_valid_i),
      .inval_slot_i (inval_slot_i),
      .inval_done_o (inval_done_o),
      .slot_idle_o  (slot_idle_o),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o),
      .cnt_rd_reqs_o(cnt_rd_reqs_o),
      .cnt_hits_o   (cnt_hits_o),
      .cnt_misses_o (cnt_misses_o),
      .cnt_held_o   (cnt_held_o)
  );

endmodule
