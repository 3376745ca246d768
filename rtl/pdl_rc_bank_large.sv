// Layout build: one lookup bank of the cache at the large build's sizes.
module pdl_rc_bank_large
  import pdl_pkg::*;
#(
    localparam int unsigned NumPorts = CfgLarge.NumPorts,
    localparam int unsigned RobDepth = CfgLarge.RobDepth,
    localparam int unsigned SetW = $clog2(CfgLarge.SetsPerBank),
    localparam int unsigned RobIdxW = $clog2(RobDepth),
    localparam int unsigned PortIdxW = $clog2(NumPorts),
    localparam int unsigned DataW = BlockSamples * SampleW
) (
    input logic clk_i,
    input logic rst_ni,

    input pdl_slot_e [NumSlots-1:0] slot_state_i,

    input  logic        [NumPorts-1:0]              new_valid_i,
    input  logic        [NumPorts-1:0]              new_head_i,
    input  pdl_rd_req_t [NumPorts-1:0]              new_key_i,
    input  logic        [NumPorts-1:0][   SetW-1:0] new_set_i,
    input  logic        [NumPorts-1:0]              new_en_i,
    input  logic        [NumPorts-1:0][RobIdxW-1:0] new_idx_i,
    output logic        [NumPorts-1:0]              new_grant_o,
    input  logic        [NumPorts-1:0]              rep_valid_i,
    input  logic        [NumPorts-1:0]              rep_head_i,
    input  pdl_rd_req_t [NumPorts-1:0]              rep_key_i,
    input  logic        [NumPorts-1:0][   SetW-1:0] rep_set_i,
    input  logic        [NumPorts-1:0]              rep_en_i,
    input  logic        [NumPorts-1:0][RobIdxW-1:0] rep_idx_i,
    output logic        [NumPorts-1:0]              rep_grant_o,

    output logic                res_valid_o,
    output logic [PortIdxW-1:0] res_port_o,
    output logic [ RobIdxW-1:0] res_idx_o,
    output logic [         1:0] res_kind_o,
    output logic [ MshrIdW-1:0] res_mshr_o,

    input  logic [NumPorts-1:0][RobDepth-1:0]              wait_i,
    input  logic [NumPorts-1:0][RobDepth-1:0][MshrIdW-1:0] wait_mshr_i,
    output logic [NumPorts-1:0]                            dlv_valid_o,
    output logic [NumPorts-1:0][ RobIdxW-1:0]              dlv_idx_o,

    output logic [NumPorts-1:0]              wq_valid_o,
    output logic [NumPorts-1:0][RobIdxW-1:0] wq_idx_o,
    output logic [NumPorts-1:0][  DataW-1:0] wq_data_o,
    input  logic [NumPorts-1:0]              wq_pop_i,

    output logic                mshr_free_o,
    output logic [NumSlots-1:0] mshr_slot_busy_o,

    output logic      miss_valid_o,
    input  logic      miss_ready_i,
    output pdl_miss_t miss_o,
    input  logic      fill_valid_i,
    input  pdl_fill_t fill_i,

    input  logic             inval_start_i,
    input  logic [SlotW-1:0] inval_slot_i,
    output logic             inval_done_o,

    output logic lookup_hit_o,
    output logic lookup_miss_o
);

  pdl_rc_bank #(
      .Cfg     (CfgLarge),
      .rd_req_t(pdl_rd_req_t),
      .miss_t  (pdl_miss_t),
      .fill_t  (pdl_fill_t)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_state_i    (slot_state_i),
      .new_valid_i     (new_valid_i),
      .new_head_i      (new_head_i),
      .new_key_i       (new_key_i),
      .new_set_i       (new_set_i),
      .new_en_i        (new_en_i),
      .new_idx_i       (new_idx_i),
      .new_grant_o     (new_grant_o),
      .rep_valid_i     (rep_valid_i),
      .rep_head_i      (rep_head_i),
      .rep_key_i       (rep_key_i),
      .rep_set_i       (rep_set_i),
      .rep_en_i        (rep_en_i),
      .rep_idx_i       (rep_idx_i),
      .rep_grant_o     (rep_grant_o),
      .res_valid_o     (res_valid_o),
      .res_port_o      (res_port_o),
      .res_idx_o       (res_idx_o),
      .res_kind_o      (res_kind_o),
      .res_mshr_o      (res_mshr_o),
      .wait_i          (wait_i),
      .wait_mshr_i     (wait_mshr_i),
      .dlv_valid_o     (dlv_valid_o),
      .dlv_idx_o       (dlv_idx_o),
      .wq_valid_o      (wq_valid_o),
      .wq_idx_o        (wq_idx_o),
      .wq_data_o       (wq_data_o),
      .wq_pop_i        (wq_pop_i),
      .mshr_free_o     (mshr_free_o),
      .mshr_slot_busy_o(mshr_slot_busy_o),
      .miss_valid_o    (miss_valid_o),
      .miss_ready_i    (miss_ready_i),
      .miss_o          (miss_o),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .inval_start_i   (inval_start_i),
      .inval_slot_i    (inval_slot_i),
      .inval_done_o    (inval_done_o),
      .lookup_hit_o    (lookup_hit_o),
      .lookup_miss_o   (lookup_miss_o)
  );

endmodule
