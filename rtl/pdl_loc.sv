// Block locator: address-word cache and one resolver lane per lookup bank.
module pdl_loc
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type miss_t = pdl_miss_t,
    parameter type desc_t = pdl_dcmp_desc_t,
    parameter type brd_req_t = pdl_brd_req_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    localparam int unsigned NumLanes = Cfg.NumLookupBanks
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the CTU size, bit depth and row length are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pdl_geom_t                                         geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank_i,

    // Misses, one lane per lookup bank
    input  logic  [NumLanes-1:0] miss_valid_i,
    output logic  [NumLanes-1:0] miss_ready_o,
    input  miss_t [NumLanes-1:0] miss_i,

    // Table word reads
    output logic     [NumLanes-1:0] table_valid_o,
    input  logic     [NumLanes-1:0] table_ready_i,
    output brd_req_t [NumLanes-1:0] table_o,
    input  logic     [NumLanes-1:0] table_rsp_valid_i,
    input  brd_rsp_t [NumLanes-1:0] table_rsp_i,

    // Data word reads, answered to the decompressor lane
    output logic     [NumLanes-1:0] data_valid_o,
    input  logic     [NumLanes-1:0] data_ready_i,
    output brd_req_t [NumLanes-1:0] data_o,

    // Block descriptors
    output logic  [NumLanes-1:0] desc_valid_o,
    input  logic  [NumLanes-1:0] desc_ready_i,
    output desc_t [NumLanes-1:0] desc_o,

    // Release
    input  logic                inval_valid_i,
    input  logic [   SlotW-1:0] inval_slot_i,
    output logic                inval_done_o,
    output logic [NumSlots-1:0] slot_idle_o
);

  localparam int unsigned NumTableReads = 4;
  localparam int unsigned TableIdW = $clog2(NumTableReads);
  localparam int unsigned LaneIdW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned InFlightW = 8;

  // PROBE WIRING
  logic [NumLanes-1:0]                 probe_valid;
  logic [NumLanes-1:0][     SlotW-1:0] probe_slot;
  logic [NumLanes-1:0][TableWordW-1:0] probe_index;
  logic [NumLanes-1:0]                 probe_done;
  logic [NumLanes-1:0]                 probe_hit;
  logic [NumLanes-1:0]                 probe_now;
  logic [NumLanes-1:0][   LaneIdW-1:0] probe_ref_lane;
  logic [NumLanes-1:0][  TableIdW-1:0] probe_ref_id;
  logic [NumLanes-1:0][  WordBits-1:0] now_data;
  logic [NumLanes-1:0][  WordBits-1:0] hit_data;
  logic [NumSlots-1:0]                 table_busy;

  logic [NumLanes-1:0]                 accept;
  logic [NumLanes-1:0][     SlotW-1:0] accept_slot;
  logic [NumLanes-1:0]                 done;
  logic [NumLanes-1:0][     SlotW-1:0] done_slot;

  // ADDRESS-WORD CACHE
  pdl_loc_awc #(
      .Cfg      (Cfg),
      .brd_req_t(brd_req_t),
      .brd_rsp_t(brd_rsp_t)
  ) u_awc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chain_bank_i     (chain_bank_i),
      .probe_valid_i    (probe_valid),
      .probe_slot_i     (probe_slot),
      .probe_index_i    (probe_index),
      .probe_done_o     (probe_done),
      .probe_hit_o      (probe_hit),
      .probe_now_o      (probe_now),
      .probe_ref_lane_o (probe_ref_lane),
      .probe_ref_id_o   (probe_ref_id),
      .now_data_o       (now_data),
      .hit_data_o       (hit_data),
      .table_valid_o    (table_valid_o),
      .table_ready_i    (table_ready_i),
      .table_o          (table_o),
      .table_rsp_valid_i(table_rsp_valid_i),
      .table_rsp_i      (table_rsp_i),
      .inval_valid_i    (inval_valid_i),
      .inval_slot_i     (inval_slot_i),
      .inval_done_o     (inval_done_o),
      .slot_busy_o      (table_busy)
  );

  // RESOLVER LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    pdl_loc_lane #(
        .Cfg      (Cfg),
        .miss_t   (miss_t),
        .desc_t   (desc_t),
        .brd_req_t(brd_req_t),
        .brd_rsp_t(brd_rsp_t),
        .TableIdW (TableIdW),
        .LaneIdW  (LaneIdW)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ctu_size_i       (geom_i.ctu_size),
        .bd10_i           (geom_i.bd10),
        .row_words_i      (geom_i.row_words),
        .chain_bank_i     (chain_bank_i),
        .miss_valid_i     (miss_valid_i[l]),
        .miss_ready_o     (miss_ready_o[l]),
        .miss_i           (miss_i[l]),
        .probe_valid_o    (probe_valid[l]),
        .probe_slot_o     (probe_slot[l]),
        .probe_index_o    (probe_index[l]),
        .probe_done_i     (probe_done[l]),
        .probe_hit_i      (probe_hit[l]),
        .probe_now_i      (probe_now[l]),
        .probe_ref_lane_i (probe_ref_lane[l]),
        .probe_ref_id_i   (probe_ref_id[l]),
        .now_data_i       (now_data[l]),
        .hit_data_i       (hit_data[l]),
        .table_rsp_valid_i(table_rsp_valid_i),
        .table_rsp_i      (table_rsp_i),
        .data_valid_o     (data_valid_o[l]),
        .data_ready_i     (data_ready_i[l]),
        .data_o           (data_o[l]),
        .desc_valid_o     (desc_valid_o[l]),
        .desc_ready_i     (desc_ready_i[l]),
        .desc_o           (desc_o[l]),
        .accept_o         (accept[l]),
        .accept_slot_o    (accept_slot[l]),
        .done_o           (done[l]),
        .done_slot_o      (done_slot[l])
    );
  end

  // BLOCKS IN FLIGHT PER SLOT
  // A block counts from its miss handshake until its last word read is
  // issued. Table reads are covered too, because each has a waiting block.
  logic [NumSlots-1:0][InFlightW-1:0] in_flight_q;
  logic [NumSlots-1:0][InFlightW-1:0] in_flight;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      in_flight[s] = in_flight_q[s];
      for (int l = 0; l < NumLanes; l++) begin
        if (accept[l] && accept_slot[l] == SlotW'(s)) begin
          in_flight[s] = in_flight[s] + 1'b1;
        end
        if (done[l] && done_slot[l] == SlotW'(s)) begin
          in_flight[s] = in_flight[s] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_idle_o[s] = (in_flight_q[s] == '0) && !table_busy[s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NumSlots; s++) begin : g_assert_slot
    a_in_flight_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_flight_q[s] == '0 |-> !(|(done & done_slot_match(
        SlotW'(s)
    ))));
  end

  function automatic logic [NumLanes-1:0] done_slot_match(logic [SlotW-1:0] slot);
    logic [NumLanes-1:0] match;
    for (int l = 0; l < NumLanes; l++) begin
      match[l] = (done_slot[l] == slot);
    end
    return match;
  endfunction

  a_inval_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inval_valid_i |-> slot_idle_o[inval_slot_i]);
`endif

endmodule
