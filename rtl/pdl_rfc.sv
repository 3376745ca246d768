// Compressed reference-frame store, shared by both builds.
module pdl_rfc
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type wr_beat_t = pdl_wr_beat_t,
    parameter type rd_req_t = pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_rd_rsp_t,
    parameter type bank_req_t = pdl_bank_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Write port
    input  logic     wr_valid_i,
    output logic     wr_ready_o,
    input  wr_beat_t wr_beat_i,

    // Read ports
    input  logic    [Cfg.NumPorts-1:0] rd_req_valid_i,
    output logic    [Cfg.NumPorts-1:0] rd_req_ready_o,
    input  rd_req_t [Cfg.NumPorts-1:0] rd_req_i,
    output logic    [Cfg.NumPorts-1:0] rd_rsp_valid_o,
    input  logic    [Cfg.NumPorts-1:0] rd_rsp_ready_i,
    output rd_rsp_t [Cfg.NumPorts-1:0] rd_rsp_o,

    // Banks
    output bank_req_t [Cfg.NumBanks-1:0]               bank_req_o,
    input  logic      [Cfg.NumBanks-1:0][WordBits-1:0] bank_rdata_i,
    output logic      [Cfg.NumBanks-1:0]               bank_pwr_req_o,
    input  logic      [Cfg.NumBanks-1:0]               bank_pwr_ack_i,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  localparam int unsigned NumLanes = Cfg.NumLookupBanks;
  localparam int unsigned NumRdLanes = 2 * Cfg.NumLookupBanks;
  localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1);
  localparam int unsigned PortCountW = $clog2(Cfg.NumPorts + 1);
  localparam int unsigned LaneCountW = $clog2(NumRdLanes + 1);

  // SHARED STATE FROM THE REGISTER BLOCK
  pdl_geom_t                                                  geom;
  logic                                                       cache_en;
  pdl_slot_e      [    NumSlots-1:0]                          slot_state;
  logic           [    NumSlots-1:0]                          slot_alloc;
  logic           [    NumSlots-1:0][    RowW-1:0]            watermark;
  logic           [    NumSlots-1:0]                          slot_complete;
  logic           [            15:0]                          wake_latency;
  logic           [             8:0]                          fill_rate;

  // POWER MANAGER OUTPUTS
  logic           [    NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank;
  logic           [    NumSlots-1:0][    ChainW:0]            chain_len;
  logic           [    NumSlots-1:0][  ChainW-1:0]            chain_cur;
  logic           [    NumSlots-1:0][     PageW:0]            next_page;
  logic           [Cfg.NumBanks-1:0]                          bank_on;
  logic           [Cfg.NumBanks-1:0]                          bank_idle;
  logic           [            15:0]                          wake_threshold;
  logic                                                       cfg_err;
  logic                                                       late_wake;
  logic                                                       pool_empty;
  logic           [  BankCountW-1:0]                          banks_powered;

  // WRITE PATH
  logic                                                       beat_accepted;
  logic                                                       cblk_valid;
  logic                                                       cblk_ready;
  pdl_cblk_t                                                  cblk;

  logic                                                       take_valid;
  logic                                                       take_ready;
  pdl_take_req_t                                              take_req;
  logic                                                       take_rsp_valid;
  pdl_take_rsp_t                                              take_rsp;

  logic           [             1:0]                          bwr_valid;
  logic                                                       bwr_ready;
  pdl_bwr_t       [             1:0]                          bwr;

  logic           [  Cfg.NumCtx-1:0]                          ctx_wr_pending;
  logic           [  Cfg.NumCtx-1:0]                          commit_pending;

  logic                                                       commit_valid;
  logic           [       SlotW-1:0]                          commit_slot;
  logic           [        RowW-1:0]                          commit_row;

  logic           [       SlotW-1:0]                          row_query_slot;
  logic           [        RowW-1:0]                          row_query_row;
  logic                                                       row_query_committed;

  logic                                                       wr_err_valid;
  pdl_err_t                                                   wr_err;
  logic           [    NumSlots-1:0]                          pack_idle;

  // READ PATH
  logic           [    NumLanes-1:0]                          miss_valid;
  logic           [    NumLanes-1:0]                          miss_ready;
  pdl_miss_t      [    NumLanes-1:0]                          miss;
  logic           [    NumLanes-1:0]                          desc_valid;
  logic           [    NumLanes-1:0]                          desc_ready;
  pdl_dcmp_desc_t [    NumLanes-1:0]                          desc;
  logic           [    NumLanes-1:0]                          fill_valid;
  pdl_fill_t      [    NumLanes-1:0]                          fill;

  logic           [  NumRdLanes-1:0]                          brd_valid;
  logic           [  NumRdLanes-1:0]                          brd_ready;
  pdl_brd_req_t   [  NumRdLanes-1:0]                          brd;
  logic           [  NumRdLanes-1:0]                          brd_rsp_valid;
  pdl_brd_rsp_t   [  NumRdLanes-1:0]                          brd_rsp;

  logic                                                       rd_err_valid;
  pdl_err_t                                                   rd_err;
  logic           [    NumSlots-1:0]                          rc_idle;
  logic           [    NumSlots-1:0]                          loc_idle;

  // RELEASE SEQUENCE
  logic                                                       inval_valid;
  logic           [       SlotW-1:0]                          inval_slot;
  logic                                                       rc_inval_done;
  logic                                                       loc_inval_done;
  logic                                                       pwr_release_valid;
  logic           [       SlotW-1:0]                          pwr_release_slot;
  logic                                                       pwr_release_done;
  logic                                                       alloc_valid;
  logic           [       SlotW-1:0]                          alloc_slot;

  // EVENT COUNTS
  logic           [  PortCountW-1:0]                          cnt_rd_reqs;
  logic           [  LaneCountW-1:0]                          cnt_hits;
  logic           [  LaneCountW-1:0]                          cnt_misses;
  logic           [  PortCountW-1:0]                          cnt_held;
  logic           [  LaneCountW-1:0]                          cnt_table_reads;
  logic           [  LaneCountW-1:0]                          cnt_data_reads;
  logic           [  BankCountW-1:0]                          cnt_word_writes;

  // COMPRESSOR
  pdl_cmp #(
      .Cfg      (Cfg),
      .wr_beat_t(wr_beat_t),
      .cblk_t   (pdl_cblk_t)
  ) u_cmp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bd10_i         (geom.bd10),
      .hold_i         (cfg_err),
      .in_valid_i     (wr_valid_i),
      .in_ready_o     (wr_ready_o),
      .in_beat_i      (wr_beat_i),
      .beat_accepted_o(beat_accepted),
      .out_valid_o    (cblk_valid),
      .out_ready_i    (cblk_ready),
      .out_blk_o      (cblk),
      .slot_alloc_i   (slot_alloc)
  );

  // PACKER
  pdl_pack #(
      .Cfg       (Cfg),
      .cblk_t    (pdl_cblk_t),
      .take_req_t(pdl_take_req_t),
      .take_rsp_t(pdl_take_rsp_t),
      .bwr_t     (pdl_bwr_t)
  ) u_pack (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .geom_i               (geom),
      .slot_alloc_i         (slot_alloc),
      .chain_bank_i         (chain_bank),
      .in_valid_i           (cblk_valid),
      .in_ready_o           (cblk_ready),
      .in_blk_i             (cblk),
      .take_valid_o         (take_valid),
      .take_ready_i         (take_ready),
      .take_req_o           (take_req),
      .take_rsp_valid_i     (take_rsp_valid),
      .take_rsp_i           (take_rsp),
      .wr_valid_o           (bwr_valid),
      .wr_ready_i           (bwr_ready),
      .wr_o                 (bwr),
      .ctx_wr_pending_i     (ctx_wr_pending),
      .commit_pending_o     (commit_pending),
      .commit_valid_o       (commit_valid),
      .commit_slot_o        (commit_slot),
      .commit_row_o         (commit_row),
      .row_query_slot_o     (row_query_slot),
      .row_query_row_o      (row_query_row),
      .row_query_committed_i(row_query_committed),
      .err_valid_o          (wr_err_valid),
      .err_o                (wr_err),
      .slot_idle_o          (pack_idle)
  );

  // BANK SCHEDULER
  pdl_bsch #(
      .Cfg       (Cfg),
      .bwr_t     (pdl_bwr_t),
      .brd_req_t (pdl_brd_req_t),
      .brd_rsp_t (pdl_brd_rsp_t),
      .bank_req_t(bank_req_t),
      .StageDepth(WriteStageDepth),
      .PoolDepth (WritePoolDepth)
  ) u_bsch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (bwr_valid),
      .wr_ready_o       (bwr_ready),
      .wr_i             (bwr),
      .commit_pending_i (commit_pending),
      .ctx_wr_pending_o (ctx_wr_pending),
      .rd_valid_i       (brd_valid),
      .rd_ready_o       (brd_ready),
      .rd_i             (brd),
      .rsp_valid_o      (brd_rsp_valid),
      .rsp_o            (brd_rsp),
      .bank_on_i        (bank_on),
      .bank_idle_o      (bank_idle),
      .bank_req_o       (bank_req_o),
      .bank_rdata_i     (bank_rdata_i),
      .cnt_table_reads_o(cnt_table_reads),
      .cnt_data_reads_o (cnt_data_reads),
      .cnt_word_writes_o(cnt_word_writes)
  );

  // POWER MANAGER
  pdl_pwr #(
      .Cfg       (Cfg),
      .take_req_t(pdl_take_req_t),
      .take_rsp_t(pdl_take_rsp_t)
  ) u_pwr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .geom_i          (geom),
      .wake_latency_i  (wake_latency),
      .fill_rate_i     (fill_rate),
      .wake_threshold_o(wake_threshold),
      .cfg_err_o       (cfg_err),
      .slot_alloc_i    (slot_alloc),
      .slot_complete_i (slot_complete),
      .alloc_valid_i   (alloc_valid),
      .alloc_slot_i    (alloc_slot),
      .take_valid_i    (take_valid),
      .take_ready_o    (take_ready),
      .take_req_i      (take_req),
      .take_rsp_valid_o(take_rsp_valid),
      .take_rsp_o      (take_rsp),
      .release_valid_i (pwr_release_valid),
      .release_slot_i  (pwr_release_slot),
      .release_done_o  (pwr_release_done),
      .bank_idle_i     (bank_idle),
      .pwr_req_o       (bank_pwr_req_o),
      .pwr_ack_i       (bank_pwr_ack_i),
      .bank_on_o       (bank_on),
      .chain_bank_o    (chain_bank),
      .chain_len_o     (chain_len),
      .chain_cur_o     (chain_cur),
      .next_page_o     (next_page),
      .late_wake_o     (late_wake),
      .pool_empty_o    (pool_empty),
      .banks_powered_o (banks_powered)
  );

  // READ CACHE
  pdl_rc #(
      .Cfg     (Cfg),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .miss_t  (pdl_miss_t),
      .fill_t  (pdl_fill_t)
  ) u_rc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom),
      .cache_en_i   (cache_en),
      .slot_state_i (slot_state),
      .watermark_i  (watermark),
      .req_valid_i  (rd_req_valid_i),
      .req_ready_o  (rd_req_ready_o),
      .req_i        (rd_req_i),
      .rsp_valid_o  (rd_rsp_valid_o),
      .rsp_ready_i  (rd_rsp_ready_i),
      .rsp_o        (rd_rsp_o),
      .miss_valid_o (miss_valid),
      .miss_ready_i (miss_ready),
      .miss_o       (miss),
      .fill_valid_i (fill_valid),
      .fill_i       (fill),
      .inval_valid_i(inval_valid),
      .inval_slot_i (inval_slot),
      .inval_done_o (rc_inval_done),
      .slot_idle_o  (rc_idle),
      .err_valid_o  (rd_err_valid),
      .err_o        (rd_err),
      .cnt_rd_reqs_o(cnt_rd_reqs),
      .cnt_hits_o   (cnt_hits),
      .cnt_misses_o (cnt_misses),
      .cnt_held_o   (cnt_held)
  );

  // LOCATOR
  pdl_loc #(
      .Cfg      (Cfg),
      .miss_t   (pdl_miss_t),
      .desc_t   (pdl_dcmp_desc_t),
      .brd_req_t(pdl_brd_req_t),
      .brd_rsp_t(pdl_brd_rsp_t)
  ) u_loc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .geom_i           (geom),
      .chain_bank_i     (chain_bank),
      .miss_valid_i     (miss_valid),
      .miss_ready_o     (miss_ready),
      .miss_i           (miss),
      .table_valid_o    (brd_valid[NumLanes-1:0]),
      .table_ready_i    (brd_ready[NumLanes-1:0]),
      .table_o          (brd[NumLanes-1:0]),
      .table_rsp_valid_i(brd_rsp_valid[NumLanes-1:0]),
      .table_rsp_i      (brd_rsp[NumLanes-1:0]),
      .data_valid_o     (brd_valid[NumRdLanes-1:NumLanes]),
      .data_ready_i     (brd_ready[NumRdLanes-1:NumLanes]),
      .data_o           (brd[NumRdLanes-1:NumLanes]),
      .desc_valid_o     (desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (desc),
      .inval_valid_i    (inval_valid),
      .inval_slot_i     (inval_slot),
      .inval_done_o     (loc_inval_done),
      .slot_idle_o      (loc_idle)
  );

  // DECOMPRESSOR
  pdl_dcmp #(
      .Cfg      (Cfg),
      .desc_t   (pdl_dcmp_desc_t),
      .brd_rsp_t(pdl_brd_rsp_t),
      .fill_t   (pdl_fill_t)
  ) u_dcmp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i      (desc),
      .data_valid_i(brd_rsp_valid[NumRdLanes-1:NumLanes]),
      .data_i      (brd_rsp[NumRdLanes-1:NumLanes]),
      .fill_valid_o(fill_valid),
      .fill_o      (fill)
  );

  // REGISTERS AND PICTURE TABLE
  pdl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .pready_o             (pready_o),
      .prdata_o             (prdata_o),
      .pslverr_o            (pslverr_o),
      .irq_o                (irq_o),
      .geom_o               (geom),
      .cache_en_o           (cache_en),
      .wake_latency_o       (wake_latency),
      .fill_rate_o          (fill_rate),
      .wake_threshold_i     (wake_threshold),
      .cfg_err_i            (cfg_err),
      .slot_state_o         (slot_state),
      .slot_alloc_o         (slot_alloc),
      .watermark_o          (watermark),
      .slot_complete_o      (slot_complete),
      .commit_valid_i       (commit_valid),
      .commit_slot_i        (commit_slot),
      .commit_row_i         (commit_row),
      .row_query_slot_i     (row_query_slot),
      .row_query_row_i      (row_query_row),
      .row_query_committed_o(row_query_committed),
      .alloc_valid_o        (alloc_valid),
      .alloc_slot_o         (alloc_slot),
      .pack_idle_i          (pack_idle),
      .rc_idle_i            (rc_idle),
      .loc_idle_i           (loc_idle),
      .inval_valid_o        (inval_valid),
      .inval_slot_o         (inval_slot),
      .rc_inval_done_i      (rc_inval_done),
      .loc_inval_done_i     (loc_inval_done),
      .pwr_release_valid_o  (pwr_release_valid),
      .pwr_release_slot_o   (pwr_release_slot),
      .pwr_release_done_i   (pwr_release_done),
      .chain_bank_i         (chain_bank),
      .chain_len_i          (chain_len),
      .chain_cur_i          (chain_cur),
      .next_page_i          (next_page),
      .wr_err_valid_i       (wr_err_valid),
      .wr_err_i             (wr_err),
      .rd_err_valid_i       (rd_err_valid),
      .rd_err_i             (rd_err),
      .late_wake_i          (late_wake),
      .pool_empty_i         (pool_empty),
      .banks_powered_i      (banks_powered),
      .cnt_wr_beat_i        (beat_accepted),
      .cnt_rd_reqs_i        (cnt_rd_reqs),
      .cnt_hits_i           (cnt_hits),
      .cnt_misses_i         (cnt_misses),
      .cnt_held_i           (cnt_held),
      .cnt_table_reads_i    (cnt_table_reads),
      .cnt_data_reads_i     (cnt_data_reads),
      .cnt_word_writes_i    (cnt_word_writes)
  );

endmodule
