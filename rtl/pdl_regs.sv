// APB4 register block, picture table and interrupts of the frame store.
module pdl_regs
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1),
    localparam int unsigned PortCountW = $clog2(Cfg.NumPorts + 1),
    localparam int unsigned LaneCountW = $clog2(2 * Cfg.NumLookupBanks + 1)
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic                irq_o,

    // Configuration
    output pdl_geom_t        geom_o,
    output logic             cache_en_o,
    output logic      [15:0] wake_latency_o,
    output logic      [ 8:0] fill_rate_o,
    input  logic      [15:0] wake_threshold_i,
    input  logic             cfg_err_i,

    // Picture table
    output pdl_slot_e [NumSlots-1:0]           slot_state_o,
    output logic      [NumSlots-1:0]           slot_alloc_o,
    output logic      [NumSlots-1:0][RowW-1:0] watermark_o,
    output logic      [NumSlots-1:0]           slot_complete_o,
    input  logic                               commit_valid_i,
    input  logic      [   SlotW-1:0]           commit_slot_i,
    input  logic      [    RowW-1:0]           commit_row_i,
    input  logic      [   SlotW-1:0]           row_query_slot_i,
    input  logic      [    RowW-1:0]           row_query_row_i,
    output logic                               row_query_committed_o,
    output logic                               alloc_valid_o,
    output logic      [   SlotW-1:0]           alloc_slot_o,

    // Release sequence
    input  logic [NumSlots-1:0] pack_idle_i,
    input  logic [NumSlots-1:0] rc_idle_i,
    input  logic [NumSlots-1:0] loc_idle_i,
    output logic                inval_valid_o,
    output logic [   SlotW-1:0] inval_slot_o,
    input  logic                rc_inval_done_i,
    input  logic                loc_inval_done_i,
    output logic                pwr_release_valid_o,
    output logic [   SlotW-1:0] pwr_release_slot_o,
    input  logic                pwr_release_done_i,

    // Bank chains
    input logic [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank_i,
    input logic [NumSlots-1:0][    ChainW:0]            chain_len_i,
    input logic [NumSlots-1:0][  ChainW-1:0]            chain_cur_i,
    input logic [NumSlots-1:0][     PageW:0]            next_page_i,

    // Errors and events
    input logic                      wr_err_valid_i,
    input pdl_err_t                  wr_err_i,
    input logic                      rd_err_valid_i,
    input pdl_err_t                  rd_err_i,
    input logic                      late_wake_i,
    input logic                      pool_empty_i,
    input logic     [BankCountW-1:0] banks_powered_i,
    input logic                      cnt_wr_beat_i,
    input logic     [PortCountW-1:0] cnt_rd_reqs_i,
    input logic     [LaneCountW-1:0] cnt_hits_i,
    input logic     [LaneCountW-1:0] cnt_misses_i,
    input logic     [PortCountW-1:0] cnt_held_i,
    input logic     [LaneCountW-1:0] cnt_table_reads_i,
    input logic     [LaneCountW-1:0] cnt_data_reads_i,
    input logic     [BankCountW-1:0] cnt_word_writes_i
);

  localparam logic [ApbDataW-1:0] IdValue = 32'h5044_4C01;
  localparam int unsigned NumCounters = 9;
  localparam int unsigned CodeW = 4;

  // Every status bit except RELEASED reports an error
  localparam logic [NumIrq-1:0] ErrorBits = ~(NumIrq'(1) << IrqReleased);

  localparam logic [PelW-1:0] ResetWidth = PelW'(Cfg.MaxWidth);
  localparam logic [PelW-1:0] ResetHeight = PelW'(Cfg.MaxHeight);
  localparam logic [15:0] ResetWakeLatency = 16'd4096;
  localparam logic [8:0] ResetFillRate = 9'd128;

  // Register fields
  localparam int unsigned SeqCtuLsb = 0;
  localparam int unsigned SeqBd10Bit = 4;
  localparam int unsigned PicWidthLsb = 0;
  localparam int unsigned PicHeightLsb = 16;

  // First error record
  typedef struct packed {
    logic [CodeW-1:0] code;    // pdl_irq_e plus one, zero when empty
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0]  source;
    pdl_plane_e       plane;
    logic [BlkXW-1:0] x;
    logic [BlkYW-1:0] y;
  } err_record_t;

  // APB PHASES
  logic ready_q;  // low in reset and the first clock after it
  logic setup;
  logic access;
  logic write_access;
  logic read_capture;
  logic read_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Read data is taken at the end of the setup phase, and again in every clock of an access
  // phase that waits for ready_q, so a transfer begun before reset ended returns fresh data.
  assign setup        = psel_i && !penable_i;
  assign access       = psel_i && penable_i && ready_q;
  assign write_access = access && pwrite_i;
  assign read_capture = setup || (psel_i && penable_i && !ready_q);
  assign read_sample  = read_capture && !pwrite_i;

  // CONFIGURATION STATE
  logic                                        cache_en_q;
  pdl_ctu_e                                    ctu_size_q;
  logic                                        bd10_q;
  logic        [       PelW-1:0]               width_q;
  logic        [       PelW-1:0]               height_q;
  logic        [           15:0]               wake_latency_q;
  logic        [            8:0]               fill_rate_q;
  logic        [     NumIrq-1:0]               irq_enable_q;
  logic        [     NumIrq-1:0]               irq_status_q;
  logic        [   NumSlots-1:0]               released_q;
  err_record_t                                 err_q;
  logic                                        cfg_err_q;
  logic                                        irq_q;
  logic        [   ApbDataW-1:0]               prdata_q;

  // DERIVED STATE
  logic        [            7:0]               width_ctus_now;
  logic        [       RowW-1:0]               height_ctus_now;
  logic        [            7:0]               table_pages_now;
  logic                                        geom_err_now;
  logic                                        any_busy;
  logic                                        release_done;
  logic        [      SlotW-1:0]               release_done_slot;
  logic        [NumCounters-1:0][ApbDataW-1:0] count;
  logic        [   ApbDataW-1:0]               bank_on_lo;
  logic        [   ApbDataW-1:0]               bank_on_hi;

  // ADDRESS DECODE
  function automatic logic is_mapped(logic [ApbAddrW-1:0] addr);
    logic top_block;
    logic slot_block;
    top_block  = (addr[ApbAddrW-1:8] == '0) && (addr[7:0] <= RegCntCtrl[7:0]);
    slot_block = (addr[ApbAddrW-1:8] == RegSlotBase[ApbAddrW-1:8]);
    return (addr[1:0] == 2'b00) && (top_block || slot_block);
  endfunction

  function automatic logic at(logic [ApbAddrW-1:0] addr, logic [ApbAddrW-1:0] offset);
    return addr == offset;
  endfunction

  // BYTE STROBES
  logic [ApbDataW-1:0] byte_mask;
  logic                command_strobe;

  for (genvar lane = 0; lane < ApbDataW / 8; lane++) begin : g_lane
    assign byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
  end

  assign command_strobe = pstrb_i[0];

  // CURRENT REGISTER IMAGES
  logic [ApbDataW-1:0] ctrl_image;
  logic [ApbDataW-1:0] seq_cfg_image;
  logic [ApbDataW-1:0] pic_size_image;
  logic [ApbDataW-1:0] wake_latency_image;
  logic [ApbDataW-1:0] fill_rate_image;
  logic [ApbDataW-1:0] irq_enable_image;

  always_comb begin
    ctrl_image                         = '0;
    ctrl_image[0]                      = cache_en_q;
    seq_cfg_image                      = '0;
    seq_cfg_image[SeqCtuLsb+:2]        = ctu_size_q;
    seq_cfg_image[SeqBd10Bit]          = bd10_q;
    pic_size_image                     = '0;
    pic_size_image[PicWidthLsb+:PelW]  = width_q;
    pic_size_image[PicHeightLsb+:PelW] = height_q;
    wake_latency_image                 = ApbDataW'(wake_latency_q);
    fill_rate_image                    = ApbDataW'(fill_rate_q);
    irq_enable_image                   = ApbDataW'(irq_enable_q);
  end

  // WRITE DECODE AND CHECKS
  logic             address_mapped;
  logic [      1:0] ctu_next;
  logic             bd10_next;
  logic [SlotW-1:0] command_slot;
  logic             write_seq_cfg;
  logic             write_pic_size;
  logic             write_alloc;
  logic             write_release;
  logic             write_error;
  logic             write_ok;
  logic             alloc_cmd;
  logic             release_cmd;
  logic             counter_clear;

  assign address_mapped = is_mapped(paddr_i);
  assign ctu_next = pstrb_i[0] ? pwdata_i[SeqCtuLsb+:2] : ctu_size_q;
  assign bd10_next = pstrb_i[0] ? pwdata_i[SeqBd10Bit] : bd10_q;
  assign command_slot = pwdata_i[SlotW-1:0];
  assign write_seq_cfg = at(paddr_i, RegSeqCfg);
  assign write_pic_size = at(paddr_i, RegPicSize);
  assign write_alloc = at(paddr_i, RegAlloc) && command_strobe;
  assign write_release = at(paddr_i, RegRelease) && command_strobe;

  assign write_error = !address_mapped ||
      ((write_seq_cfg || write_pic_size) && any_busy) ||
      (write_seq_cfg && (ctu_next == 2'd3)) ||
      (write_alloc && (slot_state_o[command_slot] != SlotFree)) ||
      (write_release && (slot_state_o[command_slot] != SlotAllocated));

  assign write_ok = write_access && !write_error;
  assign alloc_cmd = write_ok && write_alloc;
  assign release_cmd = write_ok && write_release;
  assign counter_clear = write_ok && at(paddr_i, RegCntCtrl) && command_strobe && pwdata_i[0];

  always_comb begin
    any_busy = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      any_busy = any_busy || (slot_state_o[slot] != SlotFree);
    end
  end

  // CONFIGURATION REGISTERS
  logic              cache_en_next;
  logic [  PelW-1:0] width_next;
  logic [  PelW-1:0] height_next;
  logic [      15:0] wake_latency_next;
  logic [       8:0] fill_rate_next;
  logic [NumIrq-1:0] irq_enable_next;

  assign cache_en_next = pstrb_i[0] ? pwdata_i[0] : cache_en_q;
  assign width_next = (width_q & ~byte_mask[PicWidthLsb+:PelW]) |
      (pwdata_i[PicWidthLsb+:PelW] & byte_mask[PicWidthLsb+:PelW]);
  assign height_next = (height_q & ~byte_mask[PicHeightLsb+:PelW]) |
      (pwdata_i[PicHeightLsb+:PelW] & byte_mask[PicHeightLsb+:PelW]);
  assign wake_latency_next = (wake_latency_q & ~byte_mask[15:0]) |
      (pwdata_i[15:0] & byte_mask[15:0]);
  assign fill_rate_next = (fill_rate_q & ~byte_mask[8:0]) | (pwdata_i[8:0] & byte_mask[8:0]);
  assign irq_enable_next = (irq_enable_q & ~byte_mask[NumIrq-1:0]) |
      (pwdata_i[NumIrq-1:0] & byte_mask[NumIrq-1:0]);

  // The geometry stage takes the next register values, so its first stage is in step with the
  // registers and GEOMETRY reads back right after a write.
  pdl_ctu_e            ctu_size_d;
  logic                bd10_d;
  logic     [PelW-1:0] width_d;
  logic     [PelW-1:0] height_d;

  // These enables repeat the relevant part of write_error, to keep the slot-state
  // multiplexer off the path into the geometry stage.
  logic                seq_cfg_take;
  logic                pic_size_take;

  assign seq_cfg_take  = write_access && write_seq_cfg && !any_busy && (ctu_next != 2'd3);
  assign pic_size_take = write_access && write_pic_size && !any_busy;
  assign ctu_size_d    = seq_cfg_take ? pdl_ctu_e'(ctu_next) : ctu_size_q;
  assign bd10_d        = seq_cfg_take ? bd10_next : bd10_q;
  assign width_d       = pic_size_take ? width_next : width_q;
  assign height_d      = pic_size_take ? height_next : height_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctu_size_q <= Ctu64;
      bd10_q     <= 1'b0;
      width_q    <= ResetWidth;
      height_q   <= ResetHeight;
    end else begin
      ctu_size_q <= ctu_size_d;
      bd10_q     <= bd10_d;
      width_q    <= width_d;
      height_q   <= height_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_en_q     <= 1'b1;
      wake_latency_q <= ResetWakeLatency;
      fill_rate_q    <= ResetFillRate;
      irq_enable_q   <= '0;
    end else if (write_ok) begin
      if (at(paddr_i, RegCtrl)) begin
        cache_en_q <= cache_en_next;
      end
      if (at(paddr_i, RegWakeLatency)) begin
        wake_latency_q <= wake_latency_next;
      end
      if (at(paddr_i, RegFillRate)) begin
        fill_rate_q <= fill_rate_next;
      end
      if (at(paddr_i, RegIrqEnable)) begin
        irq_enable_q <= irq_enable_next;
      end
    end
  end

  assign cache_en_o     = cache_en_q;
  assign wake_latency_o = wake_latency_q;
  assign fill_rate_o    = fill_rate_q;

  // GEOMETRY
  pdl_regs_geom #(
      .Cfg(Cfg)
  ) u_geom (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctu_size_i       (ctu_size_d),
      .bd10_i           (bd10_d),
      .width_i          (width_d),
      .height_i         (height_d),
      .geom_o           (geom_o),
      .width_ctus_now_o (width_ctus_now),
      .height_ctus_now_o(height_ctus_now),
      .table_pages_now_o(table_pages_now),
      .err_now_o        (geom_err_now)
  );

  // PICTURE TABLE
  pdl_regs_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .height_ctus_i        (geom_o.height_ctus),
      .alloc_cmd_i          (alloc_cmd),
      .release_cmd_i        (release_cmd),
      .cmd_slot_i           (command_slot),
      .slot_state_o         (slot_state_o),
      .slot_alloc_o         (slot_alloc_o),
      .watermark_o          (watermark_o),
      .slot_complete_o      (slot_complete_o),
      .commit_valid_i       (commit_valid_i),
      .commit_slot_i        (commit_slot_i),
      .commit_row_i         (commit_row_i),
      .row_query_slot_i     (row_query_slot_i),
      .row_query_row_i      (row_query_row_i),
      .row_query_committed_o(row_query_committed_o),
      .alloc_valid_o        (alloc_valid_o),
      .alloc_slot_o         (alloc_slot_o),
      .pack_idle_i          (pack_idle_i),
      .rc_idle_i            (rc_idle_i),
      .loc_idle_i           (loc_idle_i),
      .inval_valid_o        (inval_valid_o),
      .inval_slot_o         (inval_slot_o),
      .rc_inval_done_i      (rc_inval_done_i),
      .loc_inval_done_i     (loc_inval_done_i),
      .pwr_release_valid_o  (pwr_release_valid_o),
      .pwr_release_slot_o   (pwr_release_slot_o),
      .pwr_release_done_i   (pwr_release_done_i),
      .release_done_o       (release_done),
      .release_done_slot_o  (release_done_slot)
  );

  // COUNTERS
  pdl_regs_cnt #(
      .Cfg(Cfg)
  ) u_cnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (counter_clear),
      .snapshot_i     (read_sample && at(paddr_i, RegCntBankOnLo)),
      .wr_beat_i      (cnt_wr_beat_i),
      .rd_reqs_i      (cnt_rd_reqs_i),
      .hits_i         (cnt_hits_i),
      .misses_i       (cnt_misses_i),
      .table_reads_i  (cnt_table_reads_i),
      .data_reads_i   (cnt_data_reads_i),
      .word_writes_i  (cnt_word_writes_i),
      .late_wake_i    (late_wake_i),
      .held_i         (cnt_held_i),
      .banks_powered_i(banks_powered_i),
      .count_o        (count),
      .bank_on_lo_o   (bank_on_lo),
      .bank_on_hi_o   (bank_on_hi)
  );

  // INTERRUPT STATUS
  logic [  NumIrq-1:0] irq_set;
  logic [  NumIrq-1:0] irq_clear;
  logic [  NumIrq-1:0] irq_status_next;
  logic [  NumIrq-1:0] irq_enable_now;
  logic [NumSlots-1:0] released_set;
  logic [NumSlots-1:0] released_clear;

  always_comb begin
    irq_set = '0;
    if (wr_err_valid_i) begin
      irq_set[wr_err_i.code] = 1'b1;
    end
    if (rd_err_valid_i) begin
      irq_set[IrqRdErr] = 1'b1;
    end
    if (cfg_err_i && !cfg_err_q) begin
      irq_set[IrqCfgErr] = 1'b1;
    end
    if (pool_empty_i) begin
      irq_set[IrqPoolEmpty] = 1'b1;
    end
    if (late_wake_i) begin
      irq_set[IrqLateWake] = 1'b1;
    end
    if (release_done) begin
      irq_set[IrqReleased] = 1'b1;
    end
  end

  assign irq_clear = (write_ok && at(
      paddr_i, RegIrqStatus
  )) ? (pwdata_i[NumIrq-1:0] & byte_mask[NumIrq-1:0]) : '0;
  assign released_clear = (write_ok && at(
      paddr_i, RegReleased
  )) ? (pwdata_i[NumSlots-1:0] & byte_mask[NumSlots-1:0]) : '0;
  assign released_set = release_done ? (NumSlots'(1) << release_done_slot) : '0;

  // A status bit that is set and cleared in the same clock stays set, so no event is lost.
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_now = (write_ok && at(paddr_i, RegIrqEnable)) ? irq_enable_next : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      released_q   <= '0;
      cfg_err_q    <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      released_q   <= (released_q & ~released_clear) | released_set;
      cfg_err_q    <= cfg_err_i;
      irq_q        <= |(irq_status_next & irq_enable_now);
    end
  end

  assign irq_o = irq_q;

  // FIRST ERROR
  err_record_t err_next;
  logic        err_capture;

  always_comb begin
    err_next = '0;
    if (wr_err_valid_i) begin
      err_next.code   = CodeW'(wr_err_i.code) + 1'b1;
      err_next.slot   = wr_err_i.slot;
      err_next.source = wr_err_i.source;
      err_next.plane  = wr_err_i.plane;
      err_next.x      = wr_err_i.x;
      err_next.y      = wr_err_i.y;
    end else if (rd_err_valid_i) begin
      err_next.code   = CodeW'(IrqRdErr) + 1'b1;
      err_next.slot   = rd_err_i.slot;
      err_next.source = rd_err_i.source;
      err_next.plane  = rd_err_i.plane;
      err_next.x      = rd_err_i.x;
      err_next.y      = rd_err_i.y;
    end else if (irq_set[IrqCfgErr]) begin
      err_next.code = CodeW'(IrqCfgErr) + 1'b1;
    end else if (pool_empty_i) begin
      err_next.code = CodeW'(IrqPoolEmpty) + 1'b1;
    end else begin
      err_next.code = CodeW'(IrqLateWake) + 1'b1;
    end
  end

  assign err_capture = |(irq_set & ErrorBits) && !(|(irq_status_q & ErrorBits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (err_capture) begin
      err_q <= err_next;
    end
  end

  // READ MUX
  function automatic logic [ApbDataW-1:0] chain_half(logic [ChainLen-1:0][BankW-1:0] banks,
                                                     logic [ChainW:0] length, int unsigned first);
    logic [ApbDataW-1:0] value;
    value = '0;
    for (int unsigned entry = 0; entry < 4; entry++) begin
      value[8*entry+:BankW] = banks[first+entry];
      value[8*entry+7]      = (32'(length) > first + entry);
    end
    return value;
  endfunction

  logic [ApbDataW-1:0] read_value;
  logic [SlotW-1:0] read_slot;
  logic [ApbDataW-1:0] slot_info;
  logic [ApbDataW-1:0] slot_states;

  assign read_slot = paddr_i[4+:SlotW];

  always_comb begin
    slot_info        = '0;
    slot_info[1:0]   = slot_state_o[read_slot];
    slot_info[2]     = slot_complete_o[read_slot];
    slot_info[15:8]  = watermark_o[read_slot];
    slot_info[19:16] = chain_len_i[read_slot];
    slot_info[26:24] = chain_cur_i[read_slot];

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_states[2*slot+:2] = slot_state_o[slot];
    end
  end

  always_comb begin
    read_value = '0;
    if (paddr_i[ApbAddrW-1:8] == RegSlotBase[ApbAddrW-1:8]) begin
      unique case (paddr_i[3:0])
        RegSlotInfo[3:0]: read_value = slot_info;
        RegSlotChainLo[3:0]:
        read_value = chain_half(chain_bank_i[read_slot], chain_len_i[read_slot], 0);
        RegSlotChainHi[3:0]:
        read_value = chain_half(chain_bank_i[read_slot], chain_len_i[read_slot], 4);
        RegSlotNextPage[3:0]: read_value = ApbDataW'(next_page_i[read_slot]);
        default: read_value = '0;
      endcase
    end else if (paddr_i[ApbAddrW-1:8] == '0) begin
      unique case (paddr_i)
        RegId: read_value = IdValue;
        RegCtrl: read_value = ctrl_image;
        RegSeqCfg: read_value = seq_cfg_image;
        RegPicSize: read_value = pic_size_image;
        RegWakeLatency: read_value = wake_latency_image;
        RegFillRate: read_value = fill_rate_image;
        RegWakeThreshold: read_value = ApbDataW'(wake_threshold_i);
        RegGeometry:
        read_value = {
          6'd0, geom_err_now, cfg_err_i, table_pages_now, height_ctus_now, width_ctus_now
        };
        RegSlotState: read_value = slot_states;
        RegReleased: read_value = ApbDataW'(released_q);
        RegIrqStatus: read_value = ApbDataW'(irq_status_q);
        RegIrqEnable: read_value = irq_enable_image;
        RegErrInfo:
        read_value = {10'd0, err_q.plane, 1'b0, err_q.source, 4'd0, err_q.slot, 4'd0, err_q.code};
        RegErrPos: read_value = {6'd0, err_q.y, 6'd0, err_q.x};
        RegCntWrBeats: read_value = count[0];
        RegCntRdReqs: read_value = count[1];
        RegCntHits: read_value = count[2];
        RegCntMisses: read_value = count[3];
        RegCntTableReads: read_value = count[4];
        RegCntDataReads: read_value = count[5];
        RegCntWordWrites: read_value = count[6];
        RegCntLateWakes: read_value = count[7];
        RegCntHeldCycles: read_value = count[8];
        RegCntBankOnLo: read_value = bank_on_lo;
        RegCntBankOnHi: read_value = bank_on_hi;
        default: read_value = '0;
      endcase
    end
  end

  // The read multiplexer gets the whole setup phase, so PREADY can stay high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (read_capture) begin
      prdata_q <= read_sample ? read_value : '0;
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = access && (pwrite_i ? write_error : !address_mapped);

  // PPROT is not decoded, and a read error always reports its own code
  logic unused_bits;
  assign unused_bits = ^{pprot_i, rd_err_i.code, byte_mask[ApbDataW-1:PicHeightLsb+PelW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks that compare an input with local state are registered first, so both sides come
  // from the same clock edge whatever order the simulator evaluates assertions in.
  logic apb_setup_before;
  logic apb_order_bad_q;
  logic apb_wait_bad_q;
  logic apb_waiting;
  logic apb_waiting_q;

  assign apb_waiting = psel_i && penable_i && !pready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_setup_before <= 1'b0;
      apb_order_bad_q  <= 1'b0;
      apb_waiting_q    <= 1'b0;
      apb_wait_bad_q   <= 1'b0;
    end else begin
      apb_setup_before <= setup || apb_waiting;
      apb_order_bad_q  <= psel_i && penable_i && !apb_setup_before;
      apb_waiting_q    <= apb_waiting;
      apb_wait_bad_q   <= apb_waiting_q && !(psel_i && penable_i);
    end
  end

  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_order_bad_q);
  a_wait_holds_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_wait_bad_q);
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);
  a_stable_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $stable(paddr_i));
  a_stable_direction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $stable(
      pwrite_i
  ));
  a_stable_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $stable(
      pwdata_i
  ));
  a_wr_err_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_err_valid_i |-> wr_err_i.code inside {IrqWrSlotErr, IrqWrOrderErr});
  a_sequence_write_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_cfg_take || pic_size_take) == (write_ok && (write_seq_cfg || write_pic_size)));
  a_irq_matches_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));
`endif

endmodule
