// Non-blocking read cache of decompressed blocks with per-port reorder buffers.
module pdl_rc
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type rd_req_t = pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_rd_rsp_t,
    parameter type miss_t = pdl_miss_t,
    parameter type fill_t = pdl_fill_t,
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

    input  logic    [Cfg.NumPorts-1:0] req_valid_i,
    output logic    [Cfg.NumPorts-1:0] req_ready_o,
    input  rd_req_t [Cfg.NumPorts-1:0] req_i,
    output logic    [Cfg.NumPorts-1:0] rsp_valid_o,
    input  logic    [Cfg.NumPorts-1:0] rsp_ready_i,
    output rd_rsp_t [Cfg.NumPorts-1:0] rsp_o,

    output logic  [NumLanes-1:0] miss_valid_o,
    input  logic  [NumLanes-1:0] miss_ready_i,
    output miss_t [NumLanes-1:0] miss_o,
    input  logic  [NumLanes-1:0] fill_valid_i,
    input  fill_t [NumLanes-1:0] fill_i,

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

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumBanks = Cfg.NumLookupBanks;
  localparam int unsigned BankIdxW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned SetW = $clog2(Cfg.SetsPerBank);
  localparam int unsigned RobIdxW = $clog2(Cfg.RobDepth);
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned DataW = BlockSamples * SampleW;
  localparam int unsigned Depth = Cfg.RobDepth;

  // PORT SIDE
  logic    [NumPorts-1:0]                                         new_valid;
  logic    [NumPorts-1:0]                                         new_head;
  logic    [NumPorts-1:0][BankIdxW-1:0]                           new_bank;
  rd_req_t [NumPorts-1:0]                                         new_key;
  logic    [NumPorts-1:0][    SetW-1:0]                           new_set;
  logic    [NumPorts-1:0]                                         new_en;
  logic    [NumPorts-1:0][ RobIdxW-1:0]                           new_idx;
  logic    [NumPorts-1:0]                                         new_grant;
  logic    [NumPorts-1:0][NumBanks-1:0]                           rep_valid;
  logic    [NumPorts-1:0][NumBanks-1:0]                           rep_head;
  rd_req_t [NumPorts-1:0][NumBanks-1:0]                           rep_key;
  logic    [NumPorts-1:0][NumBanks-1:0][   SetW-1:0]              rep_set;
  logic    [NumPorts-1:0][NumBanks-1:0]                           rep_en;
  logic    [NumPorts-1:0][NumBanks-1:0][RobIdxW-1:0]              rep_idx;
  logic    [NumPorts-1:0][NumBanks-1:0]                           rep_grant;

  logic    [NumPorts-1:0][NumBanks-1:0][  Depth-1:0]              port_wait;
  logic    [NumPorts-1:0][   Depth-1:0][MshrIdW-1:0]              port_wait_mshr;
  logic    [NumPorts-1:0][NumBanks-1:0]                           port_res_valid;
  logic    [NumPorts-1:0][NumBanks-1:0]                           port_dlv_valid;
  logic    [NumPorts-1:0][NumBanks-1:0][RobIdxW-1:0]              port_dlv_idx;
  logic    [NumPorts-1:0][NumBanks-1:0]                           port_wq_valid;
  logic    [NumPorts-1:0][NumBanks-1:0][RobIdxW-1:0]              port_wq_idx;
  logic    [NumPorts-1:0][NumBanks-1:0][  DataW-1:0]              port_wq_data;
  logic    [NumPorts-1:0][NumBanks-1:0]                           port_wq_pop;
  logic    [NumPorts-1:0][NumSlots-1:0]                           port_slot_busy;
  logic    [NumPorts-1:0]                                         accepted;
  logic    [NumPorts-1:0]                                         held;
  logic    [NumPorts-1:0]                                         port_err;

  // BANK SIDE
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_new_valid;
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_new_grant;
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_rep_valid;
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_rep_head;
  rd_req_t [NumBanks-1:0][NumPorts-1:0]                           bank_rep_key;
  logic    [NumBanks-1:0][NumPorts-1:0][   SetW-1:0]              bank_rep_set;
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_rep_en;
  logic    [NumBanks-1:0][NumPorts-1:0][RobIdxW-1:0]              bank_rep_idx;
  logic    [NumBanks-1:0][NumPorts-1:0]                           bank_rep_grant;
  logic    [NumBanks-1:0]                                         res_valid;
  logic    [NumBanks-1:0][PortIdxW-1:0]                           res_port;
  logic    [NumBanks-1:0][ RobIdxW-1:0]                           res_idx;
  logic    [NumBanks-1:0][         1:0]                           res_kind;
  logic    [NumBanks-1:0][ MshrIdW-1:0]                           res_mshr;
  logic    [NumBanks-1:0][NumPorts-1:0][  Depth-1:0]              bank_wait;
  logic    [NumBanks-1:0][NumPorts-1:0][  Depth-1:0][MshrIdW-1:0] bank_wait_mshr;
  logic    [NumBanks-1:0][NumPorts-1:0]                           dlv_valid;
  logic    [NumBanks-1:0][NumPorts-1:0][RobIdxW-1:0]              dlv_idx;
  logic    [NumBanks-1:0][NumPorts-1:0]                           wq_valid;
  logic    [NumBanks-1:0][NumPorts-1:0][RobIdxW-1:0]              wq_idx;
  logic    [NumBanks-1:0][NumPorts-1:0][  DataW-1:0]              wq_data;
  logic    [NumBanks-1:0][NumPorts-1:0]                           wq_pop;
  logic    [NumBanks-1:0]                                         mshr_free;
  logic    [NumBanks-1:0][NumSlots-1:0]                           mshr_slot_busy;
  logic    [NumBanks-1:0]                                         bank_inval_done;
  logic    [NumBanks-1:0]                                         lookup_hit;
  logic    [NumBanks-1:0]                                         lookup_miss;

  // INVALIDATION REQUEST
  // A walk starts on the rising edge of inval_valid_i, so a request held high
  // until its answer starts one walk only.
  logic                                                           inval_valid_q;
  logic                                                           inval_start;
  logic    [NumBanks-1:0]                                         inval_seen_q;

  assign inval_start = inval_valid_i && !inval_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_seen_q  <= '0;
      inval_done_o  <= 1'b0;
    end else begin
      inval_valid_q <= inval_valid_i;
      inval_done_o  <= 1'b0;
      if (inval_start) begin
        inval_seen_q <= '0;
      end else if ((inval_seen_q | bank_inval_done) == '1 && inval_seen_q != '1) begin
        inval_seen_q <= '1;
        inval_done_o <= 1'b1;
      end else begin
        inval_seen_q <= inval_seen_q | bank_inval_done;
      end
    end
  end

  // PORT INGRESS
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    pdl_rc_ingress #(
        .Cfg     (Cfg),
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t)
    ) u_ingress (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .geom_i          (geom_i),
        .cache_en_i      (cache_en_i),
        .slot_state_i    (slot_state_i),
        .watermark_i     (watermark_i),
        .req_valid_i     (req_valid_i[p]),
        .req_ready_o     (req_ready_o[p]),
        .req_i           (req_i[p]),
        .rsp_valid_o     (rsp_valid_o[p]),
        .rsp_ready_i     (rsp_ready_i[p]),
        .rsp_o           (rsp_o[p]),
        .new_valid_o     (new_valid[p]),
        .new_head_o      (new_head[p]),
        .new_bank_o      (new_bank[p]),
        .new_key_o       (new_key[p]),
        .new_set_o       (new_set[p]),
        .new_en_o        (new_en[p]),
        .new_idx_o       (new_idx[p]),
        .new_grant_i     (new_grant[p]),
        .rep_valid_o     (rep_valid[p]),
        .rep_head_o      (rep_head[p]),
        .rep_key_o       (rep_key[p]),
        .rep_set_o       (rep_set[p]),
        .rep_en_o        (rep_en[p]),
        .rep_idx_o       (rep_idx[p]),
        .rep_grant_i     (rep_grant[p]),
        .bank_mshr_free_i(mshr_free),
        .res_valid_i     (port_res_valid[p]),
        .res_idx_i       (res_idx),
        .res_kind_i      (res_kind),
        .res_mshr_i      (res_mshr),
        .dlv_valid_i     (port_dlv_valid[p]),
        .dlv_idx_i       (port_dlv_idx[p]),
        .wait_o          (port_wait[p]),
        .wait_mshr_o     (port_wait_mshr[p]),
        .wq_valid_i      (port_wq_valid[p]),
        .wq_idx_i        (port_wq_idx[p]),
        .wq_data_i       (port_wq_data[p]),
        .wq_pop_o        (port_wq_pop[p]),
        .slot_busy_o     (port_slot_busy[p]),
        .accepted_o      (accepted[p]),
        .held_o          (held[p]),
        .err_o           (port_err[p])
    );
  end

  // CROSSBARS
  always_comb begin
    new_grant = '0;
    rep_grant = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int p = 0; p < NumPorts; p++) begin
        bank_new_valid[b][p] = new_valid[p] && (int'(new_bank[p]) == b);
        bank_rep_valid[b][p] = rep_valid[p][b];
        bank_rep_head[b][p] = rep_head[p][b];
        bank_rep_key[b][p] = rep_key[p][b];
        bank_rep_set[b][p] = rep_set[p][b];
        bank_rep_en[b][p] = rep_en[p][b];
        bank_rep_idx[b][p] = rep_idx[p][b];
        new_grant[p] = new_grant[p] | bank_new_grant[b][p];
        rep_grant[p][b] = bank_rep_grant[b][p];
        port_res_valid[p][b] = res_valid[b] && (int'(res_port[b]) == p);
        port_dlv_valid[p][b] = dlv_valid[b][p];
        port_dlv_idx[p][b] = dlv_idx[b][p];
        port_wq_valid[p][b] = wq_valid[b][p];
        port_wq_idx[p][b] = wq_idx[b][p];
        port_wq_data[p][b] = wq_data[b][p];
        wq_pop[b][p] = port_wq_pop[p][b];
        bank_wait[b][p] = port_wait[p][b];
        bank_wait_mshr[b][p] = port_wait_mshr[p];
      end
    end
  end

  // LOOKUP BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    pdl_rc_bank #(
        .Cfg     (Cfg),
        .rd_req_t(rd_req_t),
        .miss_t  (miss_t),
        .fill_t  (fill_t)
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .slot_state_i    (slot_state_i),
        .new_valid_i     (bank_new_valid[b]),
        .new_head_i      (new_head),
        .new_key_i       (new_key),
        .new_set_i       (new_set),
        .new_en_i        (new_en),
        .new_idx_i       (new_idx),
        .new_grant_o     (bank_new_grant[b]),
        .rep_valid_i     (bank_rep_valid[b]),
        .rep_head_i      (bank_rep_head[b]),
        .rep_key_i       (bank_rep_key[b]),
        .rep_set_i       (bank_rep_set[b]),
        .rep_en_i        (bank_rep_en[b]),
        .rep_idx_i       (bank_rep_idx[b]),
        .rep_grant_o     (bank_rep_grant[b]),
        .res_valid_o     (res_valid[b]),
        .res_port_o      (res_port[b]),
        .res_idx_o       (res_idx[b]),
        .res_kind_o      (res_kind[b]),
        .res_mshr_o      (res_mshr[b]),
        .wait_i          (bank_wait[b]),
        .wait_mshr_i     (bank_wait_mshr[b]),
        .dlv_valid_o     (dlv_valid[b]),
        .dlv_idx_o       (dlv_idx[b]),
        .wq_valid_o      (wq_valid[b]),
        .wq_idx_o        (wq_idx[b]),
        .wq_data_o       (wq_data[b]),
        .wq_pop_i        (wq_pop[b]),
        .mshr_free_o     (mshr_free[b]),
        .mshr_slot_busy_o(mshr_slot_busy[b]),
        .miss_valid_o    (miss_valid_o[b]),
        .miss_ready_i    (miss_ready_i[b]),
        .miss_o          (miss_o[b]),
        .fill_valid_i    (fill_valid_i[b]),
        .fill_i          (fill_i[b]),
        .inval_start_i   (inval_start),
        .inval_slot_i    (inval_slot_i),
        .inval_done_o    (bank_inval_done[b]),
        .lookup_hit_o    (lookup_hit[b]),
        .lookup_miss_o   (lookup_miss[b])
    );
  end

  // SLOT IDLE
  logic [NumSlots-1:0] slot_busy;

  always_comb begin
    slot_busy = '0;
    for (int p = 0; p < NumPorts; p++) begin
      slot_busy = slot_busy | port_slot_busy[p];
    end
    for (int b = 0; b < NumBanks; b++) begin
      slot_busy = slot_busy | mshr_slot_busy[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_idle_o <= '1;
    end else begin
      slot_idle_o <= ~slot_busy;
    end
  end

  // READ ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= (port_err != '0);
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (port_err[p]) begin
          err_o.code   <= IrqRdErr;
          err_o.slot   <= req_i[p].slot;
          err_o.source <= CtxW'(p);
          err_o.plane  <= req_i[p].plane;
          err_o.x      <= req_i[p].x;
          err_o.y      <= req_i[p].y;
        end
      end
    end
  end

  // EVENT COUNTS
  always_comb begin
    cnt_rd_reqs_o = '0;
    cnt_held_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cnt_rd_reqs_o = cnt_rd_reqs_o + PortCountW'(accepted[p]);
      cnt_held_o = cnt_held_o + PortCountW'(held[p]);
    end
    cnt_hits_o   = '0;
    cnt_misses_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      cnt_hits_o   = cnt_hits_o + LaneCountW'(lookup_hit[b]);
      cnt_misses_o = cnt_misses_o + LaneCountW'(lookup_miss[b]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumPorts-1:0] grant_ok;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [NumBanks-1:0] grants;
      for (int b = 0; b < NumBanks; b++) begin
        grants[b] = bank_new_grant[b][p];
      end
      grant_ok[p] = $onehot0(grants) && (!new_grant[p] || (new_valid[p] && grants[new_bank[p]]));
    end
  end

  a_grant_at_own_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok == '1);
  a_inval_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_done_o |=> !inval_done_o);
`endif

endmodule
