// Unit testbench of the register block against the C register header.

module tb_pdl_regs;
  import pdl_pkg::*;

  parameter bit LargeBuild = 1'b0;
  parameter int unsigned WatchdogCycles = 400000;

  localparam pdl_cfg_t Cfg = LargeBuild ? CfgLarge : CfgSmall;
  localparam int unsigned BankCount = Cfg.NumBanks;
  localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1);
  localparam int unsigned PortCountW = $clog2(Cfg.NumPorts + 1);
  localparam int unsigned LaneCountW = $clog2(2 * Cfg.NumLookupBanks + 1);

  // HEADER ACCESS
  import "DPI-C" function int pdl_hdr_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned pdl_hdr_slot_reg(
    input int unsigned slot,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned pdl_hdr_slot_state_mask(input int unsigned slot);
  import "DPI-C" function int unsigned pdl_hdr_chain_bank_mask(input int unsigned entry);
  import "DPI-C" function int unsigned pdl_hdr_chain_valid_mask(input int unsigned entry);
  import "DPI-C" function int unsigned pdl_hdr_slot_state_shift(input int unsigned slot);
  import "DPI-C" function int unsigned pdl_hdr_released_shift(input int unsigned slot);
  import "DPI-C" function int unsigned pdl_hdr_released_mask(input int unsigned slot);
  import "DPI-C" function int unsigned pdl_hdr_chain_entry_shift(input int unsigned entry);
  import "DPI-C" function int unsigned pdl_hdr_chain_bank_shift(input int unsigned entry);
  import "DPI-C" function int unsigned pdl_hdr_chain_valid_shift(input int unsigned entry);
  import "DPI-C" function int unsigned pdl_hdr_err_code(input int unsigned irq);
  import "DPI-C" function int unsigned pdl_hdr_mask(
    input int unsigned width,
    input int unsigned shift
  );
  import "DPI-C" function int pdl_hdr_field(
    input  string       name,
    input  int unsigned value,
    output int unsigned got,
    output int unsigned set
  );
  import "DPI-C" function int unsigned pdl_hdr_macro_count();
  import "DPI-C" function string pdl_hdr_macro_name(input int unsigned index);
  import "DPI-C" function int unsigned pdl_ref_geometry(
    input  int unsigned ctu_code,
    input  int unsigned bd10,
    input  int unsigned width,
    input  int unsigned height,
    input  int unsigned max_width,
    input  int unsigned max_height,
    input  int unsigned max_depth,
    output int unsigned table_words,
    output int unsigned row_words,
    output int unsigned groups_per_ctu
  );

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("%0t FAIL %s", $time, what);
    end
  endfunction

  function automatic int unsigned hdr(string name);
    int unsigned value;
    if (pdl_hdr_lookup(name, value) == 0) begin
      errors++;
      $display("FAIL header macro %s missing", name);
    end
    return value;
  endfunction

  function automatic int unsigned shift_of(int unsigned mask);
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return 32;
  endfunction

  function automatic int unsigned width_of(int unsigned mask);
    return $countones(mask);
  endfunction

  function automatic int unsigned get(int unsigned value, string field);
    int unsigned mask = hdr({field, "_MASK"});
    return (value & mask) >> hdr({field, "_SHIFT"});
  endfunction

  function automatic int unsigned put(string field, int unsigned value);
    return (value << hdr({field, "_SHIFT"})) & hdr({field, "_MASK"});
  endfunction

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT SIGNALS
  logic                                                psel = 1'b0;
  logic                                                penable = 1'b0;
  logic                                                pwrite = 1'b0;
  logic      [  ApbAddrW-1:0]                          paddr = '0;
  logic      [  ApbDataW-1:0]                          pwdata = '0;
  logic      [           3:0]                          pstrb = '0;
  logic      [           2:0]                          pprot = '0;
  logic                                                pready;
  logic      [  ApbDataW-1:0]                          prdata;
  logic                                                pslverr;
  logic                                                irq;
  pdl_geom_t                                           geom;
  logic                                                cache_en;
  logic      [          15:0]                          wake_latency;
  logic      [           8:0]                          fill_rate;
  logic      [          15:0]                          wake_threshold = 16'h0000;
  logic                                                cfg_err = 1'b0;
  pdl_slot_e [  NumSlots-1:0]                          slot_state;
  logic      [  NumSlots-1:0]                          slot_alloc;
  logic      [  NumSlots-1:0][    RowW-1:0]            watermark;
  logic      [  NumSlots-1:0]                          slot_complete;
  logic                                                commit_valid = 1'b0;
  logic      [     SlotW-1:0]                          commit_slot = '0;
  logic      [      RowW-1:0]                          commit_row = '0;
  logic      [     SlotW-1:0]                          row_query_slot = '0;
  logic      [      RowW-1:0]                          row_query_row = '0;
  logic                                                row_query_committed;
  logic                                                alloc_valid;
  logic      [     SlotW-1:0]                          alloc_slot;
  logic      [  NumSlots-1:0]                          pack_idle = '1;
  logic      [  NumSlots-1:0]                          rc_idle = '1;
  logic      [  NumSlots-1:0]                          loc_idle = '1;
  logic                                                inval_valid;
  logic      [     SlotW-1:0]                          inval_slot;
  logic                                                rc_inval_done;
  logic                                                loc_inval_done;
  logic                                                pwr_release_valid;
  logic      [     SlotW-1:0]                          pwr_release_slot;
  logic                                                pwr_release_done;
  logic      [  NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank;
  logic      [  NumSlots-1:0][    ChainW:0]            chain_len;
  logic      [  NumSlots-1:0][  ChainW-1:0]            chain_cur;
  logic      [  NumSlots-1:0][     PageW:0]            next_page;
  logic                                                wr_err_valid = 1'b0;
  pdl_err_t                                            wr_err = '0;
  logic                                                rd_err_valid = 1'b0;
  pdl_err_t                                            rd_err = '0;
  logic                                                late_wake = 1'b0;
  logic                                                pool_empty = 1'b0;
  logic      [BankCountW-1:0]                          banks_powered = '0;
  logic                                                cnt_wr_beat = 1'b0;
  logic      [PortCountW-1:0]                          cnt_rd_reqs = '0;
  logic      [LaneCountW-1:0]                          cnt_hits = '0;
  logic      [LaneCountW-1:0]                          cnt_misses = '0;
  logic      [PortCountW-1:0]                          cnt_held = '0;
  logic      [LaneCountW-1:0]                          cnt_table_reads = '0;
  logic      [LaneCountW-1:0]                          cnt_data_reads = '0;
  logic      [BankCountW-1:0]                          cnt_word_writes = '0;

  // The threshold and the configuration error come from the bench, or from the power
  // manager once threshold_from_pwr is set (only ever changed while rst_n is low)
  bit                                                  threshold_from_pwr = 1'b0;
  logic      [          15:0]                          pwr_threshold;
  logic                                                pwr_cfg_err;
  logic      [          15:0]                          threshold_in;
  logic                                                cfg_err_in;
  logic      [ BankCount-1:0]                          pwr_req;
  logic      [ BankCount-1:0]                          pwr_ack = '0;

  assign threshold_in = threshold_from_pwr ? pwr_threshold : wake_threshold;
  assign cfg_err_in   = threshold_from_pwr ? pwr_cfg_err : cfg_err;

  pdl_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .pready_o             (pready),
      .prdata_o             (prdata),
      .pslverr_o            (pslverr),
      .irq_o                (irq),
      .geom_o               (geom),
      .cache_en_o           (cache_en),
      .wake_latency_o       (wake_latency),
      .fill_rate_o          (fill_rate),
      .wake_threshold_i     (threshold_in),
      .cfg_err_i            (cfg_err_in),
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
      .cnt_wr_beat_i        (cnt_wr_beat),
      .cnt_rd_reqs_i        (cnt_rd_reqs),
      .cnt_hits_i           (cnt_hits),
      .cnt_misses_i         (cnt_misses),
      .cnt_held_i           (cnt_held),
      .cnt_table_reads_i    (cnt_table_reads),
      .cnt_data_reads_i     (cnt_data_reads),
      .cnt_word_writes_i    (cnt_word_writes)
  );

  // POWER MANAGER
  // Only its threshold and configuration check are used. It sees no allocation, page take or
  // release, and each bank acknowledges its request one clock later.
  always @(posedge clk) pwr_ack <= pwr_req;

  pdl_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .geom_i          (geom),
      .wake_latency_i  (wake_latency),
      .fill_rate_i     (fill_rate),
      .wake_threshold_o(pwr_threshold),
      .cfg_err_o       (pwr_cfg_err),
      .slot_alloc_i    ('0),
      .slot_complete_i ('0),
      .alloc_valid_i   (1'b0),
      .alloc_slot_i    ('0),
      .take_valid_i    (1'b0),
      .take_ready_o    (),
      .take_req_i      ('0),
      .take_rsp_valid_o(),
      .take_rsp_o      (),
      .release_valid_i (1'b0),
      .release_slot_i  ('0),
      .release_done_o  (),
      .bank_idle_i     ('1),
      .pwr_req_o       (pwr_req),
      .pwr_ack_i       (pwr_ack),
      .bank_on_o       (),
      .chain_bank_o    (),
      .chain_len_o     (),
      .chain_cur_o     (),
      .next_page_o     (),
      .late_wake_o     (),
      .pool_empty_o    (),
      .banks_powered_o ()
  );

  // APB DRIVER
  // Inputs change on the falling edge and outputs are sampled half a cycle later, just
  // before the rising edge that completes the access.
  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                            output logic [ApbDataW-1:0] rdata, output logic error);
    @(negedge clk);
    apb_access_now(write, addr, data, strobe, rdata, error);
  endtask

  // Starts the setup phase at once, so it must be called on a falling edge
  task automatic apb_access_now(input bit write, input logic [ApbAddrW-1:0] addr,
                                input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                                output logic [ApbDataW-1:0] rdata, output logic error);
    int unsigned waits = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    while (pready !== 1'b1) begin
      check(waits < 2, "PREADY low only in the first clock after reset");
      waits++;
      @(negedge clk);
      #0.5;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input int unsigned addr, input int unsigned data,
                           input bit expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [ApbDataW-1:0] rdata;
    logic                error;
    apb_access(1'b1, ApbAddrW'(addr), data, strobe, rdata, error);
    check(error === expect_error, $sformatf(
          "write 0x%03h data 0x%08h strobe %b: PSLVERR %b, expected %b",
          addr,
          data,
          strobe,
          error,
          expect_error
          ));
  endtask

  task automatic apb_read(input int unsigned addr, output int unsigned data,
                          input bit expect_error = 1'b0);
    logic [ApbDataW-1:0] rdata;
    logic                error;
    apb_access(1'b0, ApbAddrW'(addr), '0, 4'h0, rdata, error);
    check(error === expect_error, $sformatf(
          "read 0x%03h: PSLVERR %b, expected %b", addr, error, expect_error));
    data = rdata;
  endtask

  task automatic expect_read(input int unsigned addr, input int unsigned expected,
                             input string what);
    int unsigned data;
    apb_read(addr, data);
    check(data === expected, $sformatf(
          "%s: read 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #0.2;
  endtask

  // REGISTER NAMES AND THE EXPECTED MAP
  string top_names[$] = '{
      "ID",
      "CTRL",
      "SEQ_CFG",
      "PIC_SIZE",
      "WAKE_LATENCY",
      "FILL_RATE",
      "WAKE_THRESHOLD",
      "GEOMETRY",
      "ALLOC",
      "RELEASE",
      "SLOT_STATE",
      "RELEASED",
      "IRQ_STATUS",
      "IRQ_ENABLE",
      "ERR_INFO",
      "ERR_POS",
      "CNT_WR_BEATS",
      "CNT_RD_REQS",
      "CNT_HITS",
      "CNT_MISSES",
      "CNT_TABLE_READS",
      "CNT_DATA_READS",
      "CNT_WORD_WRITES",
      "CNT_LATE_WAKES",
      "CNT_HELD_CYCLES",
      "CNT_BANK_ON_LO",
      "CNT_BANK_ON_HI",
      "CNT_CTRL"
  };

  function automatic int unsigned reg_addr(string name);
    return hdr({"PDL_REG_", name});
  endfunction

  function automatic bit header_mapped(int unsigned addr);
    int unsigned slot_end;
    if (addr[1:0] != 2'b00) return 1'b0;
    foreach (top_names[index]) begin
      if (reg_addr(top_names[index]) == addr) return 1'b1;
    end
    slot_end = hdr("PDL_REG_SLOT_BASE") + hdr("PDL_NUM_SLOTS") * hdr("PDL_REG_SLOT_STRIDE");
    return (addr >= hdr("PDL_REG_SLOT_BASE")) && (addr < slot_end);
  endfunction

  // BUILD VALUES AS SOFTWARE SEES THEM
  int unsigned max_width;
  int unsigned max_height;
  int unsigned max_depth;

  function automatic int unsigned geometry_of(
      int unsigned ctu_code, int unsigned bd10, int unsigned width, int unsigned height,
      output int unsigned table_words, output int unsigned row_words,
      output int unsigned groups_per_ctu);
    return pdl_ref_geometry(
        ctu_code,
        bd10,
        width,
        height,
        max_width,
        max_height,
        max_depth,
        table_words,
        row_words,
        groups_per_ctu
    );
  endfunction

  // EVENT MONITORS
  int unsigned alloc_pulses[$];
  int unsigned inval_order[$];
  int unsigned power_order[$];
  int unsigned expected_release[$];

  always @(posedge clk) begin
    if (rst_n && alloc_valid) alloc_pulses.push_back(alloc_slot);
  end

  // RELEASE RESPONDER
  // Each unit answers its request once, after a random delay. The responder drives and samples
  // on the falling edge, and checks the order of the steps against the idle inputs.
  bit          rc_seen;
  bit          loc_seen;
  bit          power_seen;
  bit          inval_active = 1'b0;
  bit          power_active = 1'b0;
  int unsigned rc_wait;
  int unsigned loc_wait;
  int unsigned power_wait;

  always @(negedge clk) begin
    rc_inval_done    = 1'b0;
    loc_inval_done   = 1'b0;
    pwr_release_done = 1'b0;
    if (!rst_n) begin
      inval_active = 1'b0;
      power_active = 1'b0;
    end else begin
      if (inval_valid) begin
        if (!inval_active) begin
          inval_active = 1'b1;
          rc_seen      = 1'b0;
          loc_seen     = 1'b0;
          rc_wait      = $urandom_range(0, 12);
          loc_wait     = $urandom_range(0, 12);
          inval_order.push_back(inval_slot);
          check(pack_idle[inval_slot] && rc_idle[inval_slot] && loc_idle[inval_slot], $sformatf(
                "invalidate of slot %0d only after all units idle", inval_slot));
          check(slot_state[inval_slot] == SlotReleasing, "invalidated slot is RELEASING");
          check(!pwr_release_valid, "invalidate and power release never overlap");
        end else begin
          check(!(rc_seen && loc_seen), "inval_valid falls after both answers");
        end
        if (!rc_seen) begin
          if (rc_wait == 0) begin
            rc_inval_done = 1'b1;
            rc_seen       = 1'b1;
          end else rc_wait--;
        end
        if (!loc_seen) begin
          if (loc_wait == 0) begin
            loc_inval_done = 1'b1;
            loc_seen       = 1'b1;
          end else loc_wait--;
        end
      end else if (inval_active) begin
        check(rc_seen && loc_seen, "inval_valid held until both answers");
        inval_active = 1'b0;
      end

      if (pwr_release_valid) begin
        if (!power_active) begin
          power_active = 1'b1;
          power_seen   = 1'b0;
          power_wait   = $urandom_range(0, 20);
          power_order.push_back(pwr_release_slot);
          check(!inval_valid && !inval_active, "power release starts after the invalidate");
          check(inval_order.size() == power_order.size() && inval_order[$] == pwr_release_slot,
                "power release of the invalidated slot");
        end else begin
          check(!power_seen, "pwr_release_valid falls after done");
        end
        if (!power_seen) begin
          if (power_wait == 0) begin
            pwr_release_done = 1'b1;
            power_seen       = 1'b1;
          end else power_wait--;
        end
      end else if (power_active) begin
        check(power_seen, "pwr_release_valid held until done");
        power_active = 1'b0;
      end
    end
  end

  // TESTS
  string field_names[$] = '{
      "PDL_CTRL_CACHE_EN",
      "PDL_SEQ_CFG_CTU",
      "PDL_SEQ_CFG_BD10",
      "PDL_PIC_SIZE_WIDTH",
      "PDL_PIC_SIZE_HEIGHT",
      "PDL_WAKE_LATENCY",
      "PDL_FILL_RATE",
      "PDL_WAKE_THRESHOLD",
      "PDL_GEOMETRY_WIDTH_CTUS",
      "PDL_GEOMETRY_CTU_ROWS",
      "PDL_GEOMETRY_TABLE_PAGES",
      "PDL_GEOMETRY_CFG_ERR",
      "PDL_GEOMETRY_GEOM_ERR",
      "PDL_CMD_SLOT",
      "PDL_ERR_INFO_CODE",
      "PDL_ERR_INFO_SLOT",
      "PDL_ERR_INFO_SOURCE",
      "PDL_ERR_INFO_PLANE",
      "PDL_ERR_POS_X",
      "PDL_ERR_POS_Y",
      "PDL_CNT_CTRL_CLEAR",
      "PDL_INFO_STATE",
      "PDL_INFO_COMPLETE",
      "PDL_INFO_WATERMARK",
      "PDL_INFO_CHAIN_LEN",
      "PDL_INFO_CHAIN_CUR",
      "PDL_NEXT_PAGE"
  };

  task automatic test_header_against_package();
    int unsigned mask;
    check(hdr("PDL_REG_ID") == RegId, "ID offset");
    check(hdr("PDL_REG_CTRL") == RegCtrl, "CTRL offset");
    check(hdr("PDL_REG_SEQ_CFG") == RegSeqCfg, "SEQ_CFG offset");
    check(hdr("PDL_REG_PIC_SIZE") == RegPicSize, "PIC_SIZE offset");
    check(hdr("PDL_REG_WAKE_LATENCY") == RegWakeLatency, "WAKE_LATENCY offset");
    check(hdr("PDL_REG_FILL_RATE") == RegFillRate, "FILL_RATE offset");
    check(hdr("PDL_REG_WAKE_THRESHOLD") == RegWakeThreshold, "WAKE_THRESHOLD offset");
    check(hdr("PDL_REG_GEOMETRY") == RegGeometry, "GEOMETRY offset");
    check(hdr("PDL_REG_ALLOC") == RegAlloc, "ALLOC offset");
    check(hdr("PDL_REG_RELEASE") == RegRelease, "RELEASE offset");
    check(hdr("PDL_REG_SLOT_STATE") == RegSlotState, "SLOT_STATE offset");
    check(hdr("PDL_REG_RELEASED") == RegReleased, "RELEASED offset");
    check(hdr("PDL_REG_IRQ_STATUS") == RegIrqStatus, "IRQ_STATUS offset");
    check(hdr("PDL_REG_IRQ_ENABLE") == RegIrqEnable, "IRQ_ENABLE offset");
    check(hdr("PDL_REG_ERR_INFO") == RegErrInfo, "ERR_INFO offset");
    check(hdr("PDL_REG_ERR_POS") == RegErrPos, "ERR_POS offset");
    check(hdr("PDL_REG_CNT_WR_BEATS") == RegCntWrBeats, "CNT_WR_BEATS offset");
    check(hdr("PDL_REG_CNT_RD_REQS") == RegCntRdReqs, "CNT_RD_REQS offset");
    check(hdr("PDL_REG_CNT_HITS") == RegCntHits, "CNT_HITS offset");
    check(hdr("PDL_REG_CNT_MISSES") == RegCntMisses, "CNT_MISSES offset");
    check(hdr("PDL_REG_CNT_TABLE_READS") == RegCntTableReads, "CNT_TABLE_READS offset");
    check(hdr("PDL_REG_CNT_DATA_READS") == RegCntDataReads, "CNT_DATA_READS offset");
    check(hdr("PDL_REG_CNT_WORD_WRITES") == RegCntWordWrites, "CNT_WORD_WRITES offset");
    check(hdr("PDL_REG_CNT_LATE_WAKES") == RegCntLateWakes, "CNT_LATE_WAKES offset");
    check(hdr("PDL_REG_CNT_HELD_CYCLES") == RegCntHeldCycles, "CNT_HELD_CYCLES offset");
    check(hdr("PDL_REG_CNT_BANK_ON_LO") == RegCntBankOnLo, "CNT_BANK_ON_LO offset");
    check(hdr("PDL_REG_CNT_BANK_ON_HI") == RegCntBankOnHi, "CNT_BANK_ON_HI offset");
    check(hdr("PDL_REG_CNT_CTRL") == RegCntCtrl, "CNT_CTRL offset");

    check(hdr("PDL_NUM_SLOTS") == NumSlots, "slot count");
    check(hdr("PDL_REG_SLOT_STRIDE") == 16, "slot stride");
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      check(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")) == RegSlotBase + 16 * slot + RegSlotInfo,
            "slot INFO offset");
      check(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_LO")
            ) == RegSlotBase + 16 * slot + RegSlotChainLo, "slot CHAIN_LO offset");
      check(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_HI")
            ) == RegSlotBase + 16 * slot + RegSlotChainHi, "slot CHAIN_HI offset");
      check(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_NEXT_PAGE")
            ) == RegSlotBase + 16 * slot + RegSlotNextPage, "slot NEXT_PAGE offset");
      mask = pdl_hdr_slot_state_mask(slot);
      check(shift_of(mask) == 2 * slot && width_of(mask) == 2, "SLOT_STATE field position");
    end

    check(hdr("PDL_IRQ_RELEASED") == IrqReleased, "RELEASED interrupt bit");
    check(hdr("PDL_IRQ_WR_SLOT_ERR") == IrqWrSlotErr, "write slot error bit");
    check(hdr("PDL_IRQ_WR_ORDER_ERR") == IrqWrOrderErr, "write order error bit");
    check(hdr("PDL_IRQ_CFG_ERR") == IrqCfgErr, "configuration error bit");
    check(hdr("PDL_IRQ_POOL_EMPTY") == IrqPoolEmpty, "pool empty bit");
    check(hdr("PDL_IRQ_LATE_WAKE") == IrqLateWake, "late wake bit");
    check(hdr("PDL_IRQ_RD_ERR") == IrqRdErr, "read error bit");
    check(hdr("PDL_NUM_IRQ") == NumIrq, "interrupt count");
    check(hdr("PDL_SLOT_STATE_FREE") == SlotFree, "FREE code");
    check(hdr("PDL_SLOT_STATE_ALLOCATED") == SlotAllocated, "ALLOCATED code");
    check(hdr("PDL_SLOT_STATE_RELEASING") == SlotReleasing, "RELEASING code");
    check(hdr("PDL_CTU_16") == Ctu16, "CTU 16 code");
    check(hdr("PDL_CTU_32") == Ctu32, "CTU 32 code");
    check(hdr("PDL_CTU_64") == Ctu64, "CTU 64 code");

    check(hdr("PDL_SMALL_MAX_WIDTH") == CfgSmall.MaxWidth, "small build width");
    check(hdr("PDL_SMALL_MAX_HEIGHT") == CfgSmall.MaxHeight, "small build height");
    check(hdr("PDL_SMALL_MAX_BIT_DEPTH") == CfgSmall.MaxBitDepth, "small build depth");
    check(hdr("PDL_LARGE_MAX_WIDTH") == CfgLarge.MaxWidth, "large build width");
    check(hdr("PDL_LARGE_MAX_HEIGHT") == CfgLarge.MaxHeight, "large build height");
    check(hdr("PDL_LARGE_MAX_BIT_DEPTH") == CfgLarge.MaxBitDepth, "large build depth");

    // Field widths against the package types they carry
    check(width_of(hdr("PDL_PIC_SIZE_WIDTH_MASK")) == PelW, "PIC_SIZE width field");
    check(width_of(hdr("PDL_PIC_SIZE_HEIGHT_MASK")) == PelW, "PIC_SIZE height field");
    check(width_of(hdr("PDL_GEOMETRY_CTU_ROWS_MASK")) == RowW, "GEOMETRY rows field");
    check(width_of(hdr("PDL_INFO_WATERMARK_MASK")) == RowW, "INFO watermark field");
    check(width_of(hdr("PDL_INFO_CHAIN_LEN_MASK")) == ChainW + 1, "INFO chain length field");
    check(width_of(hdr("PDL_INFO_CHAIN_CUR_MASK")) == ChainW, "INFO chain index field");
    check(width_of(hdr("PDL_NEXT_PAGE_MASK")) == PageW + 1, "NEXT_PAGE field");
    check(width_of(hdr("PDL_CMD_SLOT_MASK")) == SlotW, "command slot field");
    check(width_of(hdr("PDL_ERR_INFO_SLOT_MASK")) == SlotW, "ERR_INFO slot field");
    check(width_of(hdr("PDL_ERR_INFO_SOURCE_MASK")) == CtxW, "ERR_INFO source field");
    check(width_of(hdr("PDL_ERR_INFO_PLANE_MASK")) == 2, "ERR_INFO plane field");
    check(width_of(hdr("PDL_ERR_POS_X_MASK")) == BlkXW, "ERR_POS x field");
    check(width_of(hdr("PDL_ERR_POS_Y_MASK")) == BlkYW, "ERR_POS y field");
    check(width_of(hdr("PDL_IRQ_ALL_MASK")) == NumIrq, "interrupt mask");
    for (int unsigned entry = 0; entry < ChainLen; entry++) begin
      check(width_of(pdl_hdr_chain_bank_mask(entry)) == BankW, "chain bank field");
      check(shift_of(pdl_hdr_chain_bank_mask(entry)) == 8 * (entry % 4), "chain bank position");
      check(shift_of(pdl_hdr_chain_valid_mask(entry)) == 8 * (entry % 4) + 7,
            "chain valid position");
    end

    // Every field mask must agree with its shift
    foreach (field_names[index]) begin
      mask = hdr({field_names[index], "_MASK"});
      check(shift_of(mask) == hdr({field_names[index], "_SHIFT"}), {
            field_names[index], " mask and shift agree"});
    end
  endtask


  function automatic int unsigned chain_word(int unsigned slot, int unsigned first);
    int unsigned value = 0;
    for (int unsigned entry = first; entry < first + 4; entry++) begin
      value |= (int'(chain_bank[slot][entry]) << shift_of(
          pdl_hdr_chain_bank_mask(entry)
      )) & pdl_hdr_chain_bank_mask(
          entry
      );
      if (entry < chain_len[slot]) value |= pdl_hdr_chain_valid_mask(entry);
    end
    return value;
  endfunction

  function automatic int unsigned info_word(int unsigned slot, int unsigned state,
                                            int unsigned mark, bit complete);
    return put("PDL_INFO_STATE", state) | put("PDL_INFO_COMPLETE", complete) |
        put("PDL_INFO_WATERMARK", mark) | put("PDL_INFO_CHAIN_LEN", chain_len[slot]) |
        put("PDL_INFO_CHAIN_CUR", chain_cur[slot]);
  endfunction

  function automatic int unsigned expected_geometry(int unsigned ctu_code, int unsigned bd10,
                                                    int unsigned width, int unsigned height);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    return geometry_of(ctu_code, bd10, width, height, table_words, row_words, groups);
  endfunction

  task automatic test_reset_values();
    int unsigned rows;
    expect_read(reg_addr("ID"), hdr("PDL_ID_VALUE"), "ID");
    expect_read(reg_addr("CTRL"), hdr("PDL_CTRL_RESET"), "CTRL reset");
    expect_read(reg_addr("SEQ_CFG"), hdr("PDL_SEQ_CFG_RESET"), "SEQ_CFG reset");
    expect_read(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_WIDTH", max_width) | put(
                "PDL_PIC_SIZE_HEIGHT", max_height), "PIC_SIZE reset");
    expect_read(reg_addr("WAKE_LATENCY"), hdr("PDL_WAKE_LATENCY_RESET"), "WAKE_LATENCY reset");
    expect_read(reg_addr("FILL_RATE"), hdr("PDL_FILL_RATE_RESET"), "FILL_RATE reset");
    expect_read(reg_addr("WAKE_THRESHOLD"), put("PDL_WAKE_THRESHOLD", wake_threshold),
                "WAKE_THRESHOLD follows its input");
    expect_read(reg_addr("GEOMETRY"), expected_geometry(
                get(
                    hdr("PDL_SEQ_CFG_RESET"), "PDL_SEQ_CFG_CTU"
                ),
                get(
                    hdr("PDL_SEQ_CFG_RESET"), "PDL_SEQ_CFG_BD10"
                ),
                max_width,
                max_height
                ), "GEOMETRY reset");
    foreach (top_names[index]) begin
      if (top_names[index] inside {"ALLOC", "RELEASE", "SLOT_STATE", "RELEASED", "IRQ_STATUS",
                                   "IRQ_ENABLE", "ERR_INFO", "ERR_POS", "CNT_CTRL"} ||
          top_names[index].substr(
              0, 3
          ) == "CNT_") begin
        expect_read(reg_addr(top_names[index]), 0, {top_names[index], " reset"});
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")), info_word(
                  slot, hdr("PDL_SLOT_STATE_FREE"), 0, 1'b0), "INFO reset");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_LO")), chain_word(slot, 0),
                  "CHAIN_LO");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_HI")), chain_word(slot, 4),
                  "CHAIN_HI");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_NEXT_PAGE")), put(
                  "PDL_NEXT_PAGE", next_page[slot]), "NEXT_PAGE");
    end

    // Outputs after reset
    rows = get(expected_geometry(2, 0, max_width, max_height), "PDL_GEOMETRY_CTU_ROWS");
    check(cache_en === 1'b1, "cache enable after reset");
    check(wake_latency === 16'(hdr("PDL_WAKE_LATENCY_RESET")), "wake latency port after reset");
    check(fill_rate === 9'(hdr("PDL_FILL_RATE_RESET")), "fill rate port after reset");
    check(geom.height_ctus == rows && !geom.err, "geometry port after reset");
    check(slot_alloc === '0 && !alloc_valid && !inval_valid && !pwr_release_valid && !irq,
          "control outputs after reset");
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      check(slot_state[slot] === SlotFree && watermark[slot] === '0 && !slot_complete[slot],
            "slot FREE after reset");
    end
  endtask

  // Snapshot of every readable register, to show that a rejected write had no effect
  task automatic snapshot(output int unsigned values[int unsigned]);
    int unsigned data;
    values.delete();
    for (int unsigned addr = 0; addr < 'h200; addr += 4) begin
      if (header_mapped(addr)) begin
        apb_read(addr, data);
        values[addr] = data;
      end
    end
  endtask

  task automatic compare_snapshot(input int unsigned saved[int unsigned], input string what);
    int unsigned after[int unsigned];
    snapshot(after);
    foreach (saved[addr]) begin
      check(after[addr] == saved[addr], $sformatf(
            "%s: 0x%03h changed from 0x%08h to 0x%08h", what, addr, saved[addr], after[addr]));
    end
  endtask

  task automatic test_address_map();
    int unsigned saved[int unsigned];
    int unsigned data;
    snapshot(saved);
    for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
      apb_read(addr, data, !header_mapped(addr));
      if (!header_mapped(addr)) begin
        apb_write(addr, 32'hFFFF_FFFF, 1'b1);
      end
    end
    for (int unsigned addr = 1; addr < 'h200; addr += 1) begin
      if (addr % 4 != 0 && $urandom_range(0, 3) == 0) begin
        apb_read(addr, data, 1'b1);
        apb_write(addr, 32'hFFFF_FFFF, 1'b1);
      end
    end

    // Read-only registers ignore writes without an error
    foreach (top_names[index]) begin
      if (top_names[index] inside {"ID", "WAKE_THRESHOLD", "GEOMETRY", "SLOT_STATE",
                                   "ERR_INFO", "ERR_POS"} ||
          (top_names[index].substr(
              0, 3
          ) == "CNT_" && top_names[index] != "CNT_CTRL")) begin
        apb_write(reg_addr(top_names[index]), 32'hFFFF_FFFF);
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      apb_write(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")), 32'hFFFF_FFFF);
      apb_write(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_LO")), 32'hFFFF_FFFF);
      apb_write(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_HI")), 32'hFFFF_FFFF);
      apb_write(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_NEXT_PAGE")), 32'hFFFF_FFFF);
    end
    compare_snapshot(saved, "rejected or read-only write");
  endtask

  task automatic test_read_write_fields();
    int unsigned value;
    for (int unsigned round = 0; round < 16; round++) begin
      value = $urandom;
      apb_write(reg_addr("CTRL"), value);
      expect_read(reg_addr("CTRL"), value & hdr("PDL_CTRL_CACHE_EN_MASK"), "CTRL readback");
      check(cache_en === 1'(get(value, "PDL_CTRL_CACHE_EN")), "cache_en_o follows CTRL");

      value = $urandom;
      apb_write(reg_addr("WAKE_LATENCY"), value);
      expect_read(reg_addr("WAKE_LATENCY"), value & hdr("PDL_WAKE_LATENCY_MASK"),
                  "WAKE_LATENCY readback");
      check(wake_latency === 16'(get(value, "PDL_WAKE_LATENCY")), "wake_latency_o");

      value = $urandom;
      apb_write(reg_addr("FILL_RATE"), value);
      expect_read(reg_addr("FILL_RATE"), value & hdr("PDL_FILL_RATE_MASK"), "FILL_RATE readback");
      check(fill_rate === 9'(get(value, "PDL_FILL_RATE")), "fill_rate_o");

      value = $urandom;
      apb_write(reg_addr("IRQ_ENABLE"), value);
      expect_read(reg_addr("IRQ_ENABLE"), value & hdr("PDL_IRQ_ALL_MASK"), "IRQ_ENABLE readback");

      wake_threshold = 16'($urandom);
      expect_read(reg_addr("WAKE_THRESHOLD"), put("PDL_WAKE_THRESHOLD", wake_threshold),
                  "WAKE_THRESHOLD");
    end

    // Byte strobes: only the lanes with their strobe set are written
    apb_write(reg_addr("WAKE_LATENCY"), 32'h0000_1234);
    apb_write(reg_addr("WAKE_LATENCY"), 32'h0000_ABCD, 1'b0, 4'b0001);
    expect_read(reg_addr("WAKE_LATENCY"), 32'h0000_12CD, "WAKE_LATENCY low byte strobe");
    apb_write(reg_addr("WAKE_LATENCY"), 32'h0000_ABCD, 1'b0, 4'b0010);
    expect_read(reg_addr("WAKE_LATENCY"), 32'h0000_ABCD, "WAKE_LATENCY high byte strobe");
    apb_write(reg_addr("WAKE_LATENCY"), 32'h0000_0000, 1'b0, 4'b0000);
    expect_read(reg_addr("WAKE_LATENCY"), 32'h0000_ABCD, "write without strobes");
    apb_write(reg_addr("FILL_RATE"), 32'h0000_0100);
    apb_write(reg_addr("FILL_RATE"), 32'h0000_00FF, 1'b0, 4'b0001);
    expect_read(reg_addr("FILL_RATE"), 32'h0000_01FF, "FILL_RATE split over two lanes");
    apb_write(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_WIDTH", 1024) | put("PDL_PIC_SIZE_HEIGHT", 512
              ));
    apb_write(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_HEIGHT", 'h1F8) | put(
              "PDL_PIC_SIZE_WIDTH", 'h7F8), 1'b0, 4'b0100);
    expect_read(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_WIDTH", 1024) | put(
                "PDL_PIC_SIZE_HEIGHT", 'h2F8), "PIC_SIZE height low byte strobe");
    apb_write(reg_addr("CTRL"), 32'h0000_0000, 1'b0, 4'b1110);
    apb_write(reg_addr("CTRL"), 32'h0000_0001);
    apb_write(reg_addr("CTRL"), 32'h0000_0000, 1'b0, 4'b1110);
    expect_read(reg_addr("CTRL"), 1, "CTRL kept without strobe 0");
    apb_write(reg_addr("WAKE_LATENCY"), hdr("PDL_WAKE_LATENCY_RESET"));
    apb_write(reg_addr("FILL_RATE"), hdr("PDL_FILL_RATE_RESET"));
    apb_write(reg_addr("IRQ_ENABLE"), 0);
  endtask

  task automatic set_geometry(input int unsigned ctu_code, input int unsigned bd10,
                              input int unsigned width, input int unsigned height);
    apb_write(reg_addr("SEQ_CFG"), put("PDL_SEQ_CFG_CTU", ctu_code) | put("PDL_SEQ_CFG_BD10", bd10
              ));
    apb_write(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_WIDTH", width) | put(
              "PDL_PIC_SIZE_HEIGHT", height));
  endtask

  task automatic check_geometry(input int unsigned ctu_code, input int unsigned bd10,
                                input int unsigned width, input int unsigned height);
    int unsigned expected;
    int unsigned data;
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    string       what;
    expected = geometry_of(ctu_code, bd10, width, height, table_words, row_words, groups);
    what = $sformatf("geometry ctu %0d bd10 %0d %0dx%0d", ctu_code, bd10, width, height);
    apb_read(reg_addr("GEOMETRY"), data);
    check(get(data, "PDL_GEOMETRY_GEOM_ERR") == get(expected, "PDL_GEOMETRY_GEOM_ERR"), {
          what, " error bit"});
    check(geom.err == get(expected, "PDL_GEOMETRY_GEOM_ERR"), {what, " geom_o.err"});
    check(
        geom.ctu_size == pdl_ctu_e'(ctu_code) && geom.bd10 == bd10 && geom.width == width &&
          geom.height == height,
        {what, " geom_o settings"});
    if (get(expected, "PDL_GEOMETRY_GEOM_ERR") == 0) begin
      check(data == expected, $sformatf("%s: GEOMETRY 0x%08h expected 0x%08h", what, data, expected
            ));
      check(geom.width_ctus == get(expected, "PDL_GEOMETRY_WIDTH_CTUS") && geom.height_ctus == get(
            expected, "PDL_GEOMETRY_CTU_ROWS") && geom.table_pages == get(
            expected, "PDL_GEOMETRY_TABLE_PAGES"
            ) && geom.table_words == table_words && geom.row_words == row_words &&
                geom.groups_per_ctu == groups,
            {what, " geom_o fields"});
    end
  endtask

  task automatic test_geometry();
    int unsigned saved[int unsigned];
    int unsigned sizes[$][2];
    int unsigned width;
    int unsigned height;

    sizes.push_back('{max_width, max_height});
    sizes.push_back('{1920, 1080});
    sizes.push_back('{1280, 720});
    sizes.push_back('{8, 8});
    sizes.push_back('{max_width - 8, 16});
    sizes.push_back('{max_width + 8, 64});
    sizes.push_back('{64, max_height + 8});
    sizes.push_back('{0, 64});
    sizes.push_back('{64, 0});
    sizes.push_back('{1924, 64});
    sizes.push_back('{64, 1082});
    sizes.push_back('{8184, 8184});
    for (int unsigned round = 0; round < 24; round++) begin
      width  = 8 * $urandom_range(1, (max_width + 64) / 8);
      height = 8 * $urandom_range(1, (max_height + 64) / 8);
      sizes.push_back('{width, height});
    end

    foreach (sizes[index]) begin
      for (int unsigned ctu_code = 0; ctu_code < 3; ctu_code++) begin
        for (int unsigned bd10 = 0; bd10 < 2; bd10++) begin
          set_geometry(ctu_code, bd10, sizes[index][0], sizes[index][1]);
          check_geometry(ctu_code, bd10, sizes[index][0], sizes[index][1]);
        end
      end
    end

    // CTU code 3 is rejected and leaves the register unchanged
    set_geometry(0, 0, 1920, 1080);
    snapshot(saved);
    apb_write(reg_addr("SEQ_CFG"), put("PDL_SEQ_CFG_CTU", 3), 1'b1);
    apb_write(reg_addr("SEQ_CFG"), put("PDL_SEQ_CFG_CTU", 3) | put("PDL_SEQ_CFG_BD10", 1), 1'b1);
    compare_snapshot(saved, "SEQ_CFG with CTU code 3");

    // Configuration error input shows in GEOMETRY
    cfg_err = 1'b1;
    idle(2);
    expect_read(reg_addr("GEOMETRY"), expected_geometry(0, 0, 1920, 1080) | put(
                "PDL_GEOMETRY_CFG_ERR", 1), "GEOMETRY configuration error bit");
    cfg_err = 1'b0;
    idle(2);
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  task automatic alloc_slot_ok(input int unsigned slot);
    int unsigned pulses;
    pulses = alloc_pulses.size();
    apb_write(reg_addr("ALLOC"), put("PDL_CMD_SLOT", slot));
    idle(1);
    check(alloc_pulses.size() == pulses + 1 && alloc_pulses[$] == slot, $sformatf(
          "one allocation pulse for slot %0d", slot));
    check(slot_state[slot] == SlotAllocated && slot_alloc[slot], "slot ALLOCATED");
  endtask

  task automatic wait_free(input int unsigned slot);
    int unsigned data;
    for (int unsigned poll = 0; poll < 400; poll++) begin
      apb_read(reg_addr("SLOT_STATE"), data);
      if ((data & pdl_hdr_slot_state_mask(slot)) == 0) break;
    end
    check(slot_state[slot] == SlotFree, $sformatf("slot %0d back to FREE", slot));
  endtask

  task automatic test_lifecycle();
    int unsigned saved[int unsigned];
    int unsigned data;
    int unsigned pulses;
    int unsigned order[$];
    int unsigned err_before;

    set_geometry(2, 0, max_width, max_height);
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
    apb_read(reg_addr("ERR_INFO"), err_before);
    alloc_slot_ok(3);
    expect_read(reg_addr("SLOT_STATE"), hdr("PDL_SLOT_STATE_ALLOCATED") << (2 * 3),
                "SLOT_STATE after ALLOC");
    expect_read(pdl_hdr_slot_reg(3, hdr("PDL_SLOT_INFO")), info_word(
                3, hdr("PDL_SLOT_STATE_ALLOCATED"), 0, 1'b0), "INFO after ALLOC");

    // Rejected commands and sequence writes
    pulses = alloc_pulses.size();
    snapshot(saved);
    apb_write(reg_addr("ALLOC"), put("PDL_CMD_SLOT", 3), 1'b1);
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 5), 1'b1);
    apb_write(reg_addr("SEQ_CFG"), put("PDL_SEQ_CFG_CTU", 0), 1'b1);
    apb_write(reg_addr("PIC_SIZE"), put("PDL_PIC_SIZE_WIDTH", 64), 1'b1);
    apb_write(reg_addr("SEQ_CFG"), 0, 1'b1, 4'b0000);
    apb_write(reg_addr("ALLOC"), put("PDL_CMD_SLOT", 4), 1'b0, 4'b1110);
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 3), 1'b0, 4'b1110);
    compare_snapshot(saved, "rejected commands");
    check(alloc_pulses.size() == pulses, "no allocation pulse for rejected commands");
    apb_write(reg_addr("WAKE_LATENCY"), 100);
    expect_read(reg_addr("WAKE_LATENCY"), 100, "WAKE_LATENCY writable while allocated");
    apb_write(reg_addr("WAKE_LATENCY"), hdr("PDL_WAKE_LATENCY_RESET"));

    // Release waits for every unit to be idle
    pack_idle[3] = 1'b0;
    rc_idle[3]   = 1'b0;
    loc_idle[3]  = 1'b0;
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 3));
    check(slot_state[3] == SlotReleasing && !slot_alloc[3], "slot RELEASING");
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 3), 1'b1);
    apb_write(reg_addr("ALLOC"), put("PDL_CMD_SLOT", 3), 1'b1);
    apb_write(reg_addr("SEQ_CFG"), put("PDL_SEQ_CFG_CTU", 0), 1'b1);
    idle(20);
    check(!inval_valid && inval_order.size() == 0, "no invalidate while units are busy");
    pack_idle[3] = 1'b1;
    idle(10);
    check(!inval_valid && inval_order.size() == 0, "no invalidate while rc is busy");
    expect_read(reg_addr("RELEASED"), 0, "RELEASED clear before the release ends");
    rc_idle[3] = 1'b1;
    idle(10);
    check(!inval_valid && inval_order.size() == 0, "no invalidate while loc is busy");
    loc_idle[3] = 1'b1;
    wait_free(3);
    idle(2);
    check(inval_order.size() == 1 && inval_order[0] == 3, "slot 3 invalidated once");
    check(power_order.size() == 1 && power_order[0] == 3, "slot 3 powered down once");
    expect_read(reg_addr("RELEASED"), 1 << 3, "RELEASED bit");
    expect_read(reg_addr("IRQ_STATUS"), 1 << hdr("PDL_IRQ_RELEASED"), "IRQ_STATUS.RELEASED");
    expect_read(reg_addr("ERR_INFO"), err_before, "a release is not an error");
    apb_write(reg_addr("RELEASED"), 1 << 3, 1'b0, 4'b0000);
    expect_read(reg_addr("RELEASED"), 1 << 3, "W1C without strobes clears nothing");
    apb_write(reg_addr("RELEASED"), ~(1 << 3));
    expect_read(reg_addr("RELEASED"), 1 << 3, "W1C of other bits");
    apb_write(reg_addr("RELEASED"), 1 << 3);
    expect_read(reg_addr("RELEASED"), 0, "W1C of RELEASED");
    apb_write(reg_addr("IRQ_STATUS"), 1 << hdr("PDL_IRQ_RELEASED"));
    expect_read(reg_addr("IRQ_STATUS"), 0, "W1C of IRQ_STATUS");

    // Several releases are served in command order
    inval_order.delete();
    power_order.delete();
    order = '{7, 1, 12, 2, 0};
    foreach (order[index]) alloc_slot_ok(order[index]);
    foreach (order[index]) begin
      rc_idle[order[index]] = 1'b0;
    end
    order.shuffle();
    foreach (order[index]) apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", order[index]));
    for (int index = order.size() - 1; index >= 0; index--) begin
      rc_idle[order[index]] = 1'b1;
      idle(3);
    end
    foreach (order[index]) wait_free(order[index]);
    idle(2);
    check(inval_order == order, "invalidates in command order");
    check(power_order == order, "power releases in command order");
    data = 0;
    foreach (order[index]) data |= 1 << order[index];
    expect_read(reg_addr("RELEASED"), data, "RELEASED bits of the queued slots");
    apb_write(reg_addr("RELEASED"), 32'hFFFF_FFFF);

    // Every slot at once fills the release queue
    inval_order.delete();
    power_order.delete();
    for (int unsigned slot = 0; slot < NumSlots; slot++) alloc_slot_ok(slot);
    expect_read(reg_addr("SLOT_STATE"), 32'h5555_5555, "all slots ALLOCATED");
    order.delete();
    for (int unsigned slot = 0; slot < NumSlots; slot++) order.push_back(slot);
    order.shuffle();
    foreach (order[index]) apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", order[index]));
    foreach (order[index]) wait_free(order[index]);
    idle(2);
    check(inval_order == order, "sixteen releases in command order");
    expect_read(reg_addr("RELEASED"), 32'h0000_FFFF, "all RELEASED bits");
    apb_write(reg_addr("RELEASED"), 32'hFFFF_FFFF);
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  task automatic commit(input int unsigned slot, input int unsigned row);
    @(negedge clk);
    commit_valid = 1'b1;
    commit_slot  = SlotW'(slot);
    commit_row   = RowW'(row);
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  task automatic test_watermark(input int unsigned ctu_code, input int unsigned height);
    int unsigned rows;
    int unsigned slot;
    int unsigned other;
    int unsigned order [$];
    bit          done  [int unsigned];
    int unsigned mark;

    set_geometry(ctu_code, 0, max_width, height);
    idle(3);
    rows  = get(expected_geometry(ctu_code, 0, max_width, height), "PDL_GEOMETRY_CTU_ROWS");
    slot  = $urandom_range(0, NumSlots - 1);
    other = (slot + 1) % NumSlots;
    alloc_slot_ok(slot);
    alloc_slot_ok(other);

    // A commit to a FREE slot is ignored
    commit((slot + 2) % NumSlots, 0);
    @(negedge clk);
    row_query_slot = SlotW'((slot + 2) % NumSlots);
    row_query_row  = 0;
    #0.1;
    check(!row_query_committed, "commit to a FREE slot ignored");

    for (int unsigned row = 0; row < rows; row++) order.push_back(row);
    order.shuffle();
    foreach (order[index]) begin
      commit(slot, order[index]);
      done[order[index]] = 1'b1;
      mark = 0;
      while (mark < rows && done.exists(mark)) mark++;
      idle(rows + 2);
      check(watermark[slot] == mark, $sformatf(
            "watermark %0d expected %0d after %0d commits", watermark[slot], mark, index + 1));
      check(watermark[other] == 0, "other slot unaffected");
      check(slot_complete[slot] == (mark == rows), "slot_complete_o");
      if (index % 8 == 0 || index + 1 == order.size()) begin
        expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")), info_word(
                    slot, hdr("PDL_SLOT_STATE_ALLOCATED"), mark, mark == rows), "INFO watermark");
      end
      for (int unsigned probe = 0; probe < 4; probe++) begin
        @(negedge clk);
        row_query_slot = SlotW'(slot);
        row_query_row  = RowW'($urandom_range(0, rows - 1));
        #0.1;
        check(row_query_committed == done.exists(row_query_row), "row query");
        row_query_slot = SlotW'(other);
        #0.1;
        check(!row_query_committed, "row query of the other slot");
      end
    end

    // A commit beyond the picture never moves the watermark past its rows
    if (rows < (max_height + 15) / 16) begin
      commit(slot, rows);
      idle(4);
      check(watermark[slot] == rows && slot_complete[slot], "watermark stops at the CTU rows");
    end

    // Release keeps the watermark until FREE, and ALLOC starts from zero
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", slot));
    commit(other, 0);
    wait_free(slot);
    check(watermark[slot] == 0 && !slot_complete[slot], "FREE slot has no watermark");
    alloc_slot_ok(slot);
    for (int unsigned row = 0; row < rows; row++) begin
      @(negedge clk);
      row_query_slot = SlotW'(slot);
      row_query_row  = RowW'(row);
      #0.1;
      check(!row_query_committed, "ALLOC clears the committed rows");
    end
    check(watermark[slot] == 0, "ALLOC clears the watermark");
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", slot));
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", other));
    wait_free(slot);
    wait_free(other);
    apb_write(reg_addr("RELEASED"), 32'hFFFF_FFFF);
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  task automatic test_counters();
    int unsigned expected[9];
    longint unsigned bank_on;
    int unsigned data;
    int unsigned low;
    string names[9] = '{
        "CNT_WR_BEATS",
        "CNT_RD_REQS",
        "CNT_HITS",
        "CNT_MISSES",
        "CNT_TABLE_READS",
        "CNT_DATA_READS",
        "CNT_WORD_WRITES",
        "CNT_LATE_WAKES",
        "CNT_HELD_CYCLES"
    };

    apb_write(reg_addr("CNT_CTRL"), put("PDL_CNT_CTRL_CLEAR", 1));
    foreach (expected[index]) expected[index] = 0;
    bank_on = 0;
    for (int unsigned step = 0; step < 3000; step++) begin
      @(negedge clk);
      cnt_wr_beat     = 1'($urandom);
      cnt_rd_reqs     = PortCountW'($urandom_range(0, Cfg.NumPorts));
      cnt_hits        = LaneCountW'($urandom_range(0, 2 * Cfg.NumLookupBanks));
      cnt_misses      = LaneCountW'($urandom_range(0, 2 * Cfg.NumLookupBanks));
      cnt_table_reads = LaneCountW'($urandom_range(0, 2 * Cfg.NumLookupBanks));
      cnt_data_reads  = LaneCountW'($urandom_range(0, 2 * Cfg.NumLookupBanks));
      cnt_word_writes = BankCountW'($urandom_range(0, Cfg.NumBanks));
      late_wake       = ($urandom_range(0, 15) == 0);
      cnt_held        = PortCountW'($urandom_range(0, Cfg.NumPorts));
      banks_powered   = BankCountW'($urandom_range(0, Cfg.NumBanks));
      expected[0] += cnt_wr_beat;
      expected[1] += cnt_rd_reqs;
      expected[2] += cnt_hits;
      expected[3] += cnt_misses;
      expected[4] += cnt_table_reads;
      expected[5] += cnt_data_reads;
      expected[6] += cnt_word_writes;
      expected[7] += late_wake;
      expected[8] += cnt_held;
      bank_on += banks_powered;
    end
    @(negedge clk);
    cnt_wr_beat = 0;
    cnt_rd_reqs = 0;
    cnt_hits = 0;
    cnt_misses = 0;
    cnt_table_reads = 0;
    cnt_data_reads = 0;
    cnt_word_writes = 0;
    late_wake = 0;
    cnt_held = 0;
    banks_powered = 0;
    foreach (names[index]) expect_read(reg_addr(names[index]), expected[index], names[index]);
    expect_read(reg_addr("CNT_BANK_ON_LO"), bank_on[31:0], "CNT_BANK_ON_LO");
    expect_read(reg_addr("CNT_BANK_ON_HI"), bank_on[63:32], "CNT_BANK_ON_HI");

    // The HI half is the one captured by the last LO read
    banks_powered = BankCountW'(Cfg.NumBanks);
    apb_read(reg_addr("CNT_BANK_ON_LO"), low);
    apb_read(reg_addr("CNT_BANK_ON_HI"), data);
    check(low >= bank_on[31:0] && data == bank_on[63:32], "bank-on snapshot");
    banks_powered = 0;

    // CNT_CTRL with bit 0 clear, or without strobe 0, clears nothing
    apb_write(reg_addr("CNT_CTRL"), 32'hFFFF_FFFE);
    apb_write(reg_addr("CNT_CTRL"), 32'h0000_0001, 1'b0, 4'b1110);
    expect_read(reg_addr("CNT_WR_BEATS"), expected[0], "counter kept");
    apb_write(reg_addr("CNT_CTRL"), put("PDL_CNT_CTRL_CLEAR", 1));
    foreach (names[index]) expect_read(reg_addr(names[index]), 0, {names[index], " cleared"});
    expect_read(reg_addr("CNT_BANK_ON_LO"), 0, "CNT_BANK_ON_LO cleared");
    expect_read(reg_addr("CNT_BANK_ON_HI"), 0, "CNT_BANK_ON_HI cleared");
    expect_read(reg_addr("CNT_CTRL"), 0, "CNT_CTRL reads zero");
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  task automatic pulse_write_error(input pdl_irq_e code, input int unsigned slot,
                                   input int unsigned ctx, input int unsigned plane,
                                   input int unsigned x, input int unsigned y);
    @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err = '{
        code: code,
        slot: SlotW'(slot),
        source: CtxW'(ctx),
        plane: pdl_plane_e'(plane),
        x: BlkXW'(x),
        y: BlkYW'(y)
    };
    @(negedge clk);
    wr_err_valid = 1'b0;
    wr_err       = '0;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic expect_irq(input int unsigned status, input int unsigned enable, string what);
    expect_read(reg_addr("IRQ_STATUS"), status, {what, " IRQ_STATUS"});
    idle(1);
    check(irq === ((status & enable) != 0), {what, " irq_o"});
  endtask

  function automatic int unsigned err_info(int unsigned code, int unsigned slot,
                                           int unsigned source, int unsigned plane);
    return put("PDL_ERR_INFO_CODE", code + 1) | put("PDL_ERR_INFO_SLOT", slot) |
        put("PDL_ERR_INFO_SOURCE", source) | put("PDL_ERR_INFO_PLANE", plane);
  endfunction

  task automatic test_interrupts();
    int unsigned order_bit = 1 << hdr("PDL_IRQ_WR_ORDER_ERR");
    int unsigned read_bit = 1 << hdr("PDL_IRQ_RD_ERR");
    int unsigned late_bit = 1 << hdr("PDL_IRQ_LATE_WAKE");
    int unsigned cfg_bit = 1 << hdr("PDL_IRQ_CFG_ERR");
    int unsigned pool_bit = 1 << hdr("PDL_IRQ_POOL_EMPTY");
    int unsigned slot_bit = 1 << hdr("PDL_IRQ_WR_SLOT_ERR");

    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
    apb_write(reg_addr("IRQ_ENABLE"), 0);
    expect_irq(0, 0, "clear");

    // First error is recorded, later ones only set status
    pulse_write_error(IrqWrOrderErr, 5, 2, 1, 17, 33);
    expect_irq(order_bit, 0, "write order error");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_WR_ORDER_ERR"), 5, 2, 1),
                "ERR_INFO of the first error");
    expect_read(reg_addr("ERR_POS"), put("PDL_ERR_POS_X", 17) | put("PDL_ERR_POS_Y", 33),
                "ERR_POS of the first error");
    @(negedge clk);
    rd_err_valid = 1'b1;
    rd_err = '{
        code: IrqRdErr,
        slot: 4'd9,
        source: 3'd3,
        plane: PlaneCr,
        x: 10'd1000,
        y: 10'd7
    };
    @(negedge clk);
    rd_err_valid = 1'b0;
    rd_err = '0;
    expect_irq(order_bit | read_bit, 0, "read error");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_WR_ORDER_ERR"), 5, 2, 1),
                "ERR_INFO holds the first error");

    apb_write(reg_addr("IRQ_ENABLE"), read_bit);
    expect_irq(order_bit | read_bit, read_bit, "read error enabled");
    apb_write(reg_addr("IRQ_STATUS"), read_bit);
    expect_irq(order_bit, read_bit, "read error cleared");
    apb_write(reg_addr("IRQ_STATUS"), order_bit, 1'b0, 4'b0000);
    expect_irq(order_bit, read_bit, "W1C without strobes");
    apb_write(reg_addr("IRQ_STATUS"), order_bit);
    expect_irq(0, read_bit, "all errors cleared");

    // After clearing, the next error is recorded with its own code
    pulse(rd_err_valid);
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_RD_ERR"), 0, 0, 0),
                "read error recorded");
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
    pulse(late_wake);
    expect_irq(late_bit, read_bit, "late wake");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_LATE_WAKE"), 0, 0, 0),
                "late wake recorded");
    expect_read(reg_addr("ERR_POS"), 0, "late wake has no position");
    apb_write(reg_addr("IRQ_ENABLE"), hdr("PDL_IRQ_ALL_MASK"));
    expect_irq(late_bit, hdr("PDL_IRQ_ALL_MASK"), "all enabled");
    apb_write(reg_addr("IRQ_STATUS"), late_bit);
    expect_irq(0, hdr("PDL_IRQ_ALL_MASK"), "late wake cleared");

    // Configuration error is taken on its rising edge
    @(negedge clk);
    cfg_err = 1'b1;
    idle(2);
    expect_irq(cfg_bit, hdr("PDL_IRQ_ALL_MASK"), "configuration error");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_CFG_ERR"), 0, 0, 0),
                "configuration error recorded");
    apb_write(reg_addr("IRQ_STATUS"), cfg_bit);
    idle(4);
    expect_irq(0, hdr("PDL_IRQ_ALL_MASK"), "level does not set the bit again");
    cfg_err = 1'b0;
    idle(2);
    cfg_err = 1'b1;
    idle(2);
    expect_irq(cfg_bit, hdr("PDL_IRQ_ALL_MASK"), "second rising edge");
    cfg_err = 1'b0;
    apb_write(reg_addr("IRQ_STATUS"), cfg_bit);

    // An event in the clock of its clearing write keeps the bit set
    pulse(late_wake);
    expect_irq(late_bit, hdr("PDL_IRQ_ALL_MASK"), "late wake before the race");
    fork
      apb_write(reg_addr("IRQ_STATUS"), late_bit);
      begin
        @(negedge clk);
        @(negedge clk);
        late_wake = 1'b1;
        @(negedge clk);
        late_wake = 1'b0;
      end
    join
    expect_irq(late_bit, hdr("PDL_IRQ_ALL_MASK"), "event wins over W1C in the same clock");
    apb_write(reg_addr("IRQ_STATUS"), late_bit);
    expect_irq(0, hdr("PDL_IRQ_ALL_MASK"), "late wake cleared after the race");

    pulse(pool_empty);
    expect_irq(pool_bit, hdr("PDL_IRQ_ALL_MASK"), "pool empty");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_POOL_EMPTY"), 0, 0, 0),
                "pool empty recorded");
    apb_write(reg_addr("IRQ_STATUS"), pool_bit);
    pulse_write_error(IrqWrSlotErr, 15, 7 % (1 << CtxW), 0, 1023, 1023);
    expect_irq(slot_bit, hdr("PDL_IRQ_ALL_MASK"), "write slot error");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_WR_SLOT_ERR"), 15, 7, 0),
                "write slot error recorded");
    expect_read(reg_addr("ERR_POS"), put("PDL_ERR_POS_X", 1023) | put("PDL_ERR_POS_Y", 1023),
                "write slot error position");
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));

    // Simultaneous errors record the write error
    @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err = '{
        code: IrqWrOrderErr,
        slot: 4'd1,
        source: 3'd1,
        plane: PlaneCb,
        x: 10'd2,
        y: 10'd3
    };
    rd_err_valid = 1'b1;
    late_wake = 1'b1;
    pool_empty = 1'b1;
    @(negedge clk);
    wr_err_valid = 1'b0;
    rd_err_valid = 1'b0;
    late_wake = 1'b0;
    pool_empty = 1'b0;
    expect_irq(order_bit | read_bit | late_bit | pool_bit, hdr("PDL_IRQ_ALL_MASK"),
               "simultaneous errors");
    expect_read(reg_addr("ERR_INFO"), err_info(hdr("PDL_IRQ_WR_ORDER_ERR"), 1, 1, 1),
                "write error wins");
    apb_write(reg_addr("IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
    apb_write(reg_addr("IRQ_ENABLE"), 0);
    expect_irq(0, 0, "end of interrupt test");
  endtask

  // Reset ends on a falling edge and a transfer starts in the same clock. PREADY is low in that
  // clock, and the access phase in the next clock completes normally.
  task automatic reset_then_access();
    @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = ApbAddrW'(reg_addr("FILL_RATE"));
    pwdata  = 32'd55;
    pstrb   = 4'hF;
    #0.5;
    check(pready === 1'b0, "PREADY low in the first clock after reset");
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    check(pready === 1'b1 && !pslverr, "access after the first clock completes");
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    expect_read(reg_addr("FILL_RATE"), 55, "write in the first transfer after reset");
    apb_write(reg_addr("FILL_RATE"), hdr("PDL_FILL_RATE_RESET"));
  endtask

  // RESET IN THE MIDDLE OF A RELEASE
  task automatic test_reset_mid_release();
    alloc_slot_ok(6);
    alloc_slot_ok(9);
    loc_idle[9] = 1'b0;
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 6));
    apb_write(reg_addr("RELEASE"), put("PDL_CMD_SLOT", 9));
    apb_write(reg_addr("WAKE_LATENCY"), 77);
    pulse(late_wake);
    @(negedge clk);
    rst_n = 1'b0;
    #0.5;
    check(pready === 1'b0, "PREADY low in reset");
    idle(3);
    check(slot_state === '0 && !inval_valid && !pwr_release_valid && !irq && !alloc_valid,
          "reset in mid-release frees every slot");
    check(pready === 1'b0, "PREADY low in reset");
    loc_idle[9] = 1'b1;
    reset_then_access();
    inval_order.delete();
    power_order.delete();
    test_reset_values();
    idle(50);
    check(inval_order.size() == 0 && power_order.size() == 0, "no release step after reset");
  endtask

  // REGISTER MAP OF THE SPECIFICATION
  // Values typed from the register map and the build table, kept apart from the header and the
  // package so that either can be found wrong.
  localparam int unsigned SpecNumCtx = LargeBuild ? 8 : 4;
  localparam int unsigned SpecBankPages = LargeBuild ? 1024 : 128;
  localparam int unsigned SpecRunAhead = 8 + 4 + 16;  // D: PackOutDepth, StageDepth, PoolDepth
  localparam int unsigned SpecChainMax = 8;
  localparam int unsigned SpecThresholdReset = LargeBuild ? 26 : 22;
  localparam int unsigned SpecThresholdEarly = LargeBuild ? 10 : 6;
  localparam int unsigned SpecGeometryReset = LargeBuild ? 32'h0080_223C : 32'h0020_111E;
  localparam int unsigned SpecPicSizeReset = LargeBuild ? (2176 << 16) | 3840 : (1088 << 16) | 1920;

  int unsigned spec_macro   [string];
  int unsigned spec_shift   [string];
  int unsigned spec_width   [string];
  int unsigned spec_reset   [string];
  int unsigned spec_irq_bit [string];
  bit          macro_checked[string];

  function automatic void spec_field(string name, int unsigned shift, int unsigned width);
    spec_shift[name] = shift;
    spec_width[name] = width;
  endfunction

  function automatic int unsigned spec_mask(string name);
    return int'((64'(1) << spec_width[name]) - 1) << spec_shift[name];
  endfunction

  function automatic void load_spec();
    // Offsets, 0x000 to 0x06C in map order
    foreach (top_names[index]) begin
      spec_macro[{"PDL_REG_", top_names[index]}] = 4 * index;
      spec_reset[top_names[index]] = 0;
    end
    spec_macro["PDL_NUM_SLOTS"] = 16;
    spec_macro["PDL_REG_SLOT_BASE"] = 'h100;
    spec_macro["PDL_REG_SLOT_STRIDE"] = 'h10;
    spec_macro["PDL_SLOT_INFO"] = 'h0;
    spec_macro["PDL_SLOT_CHAIN_LO"] = 'h4;
    spec_macro["PDL_SLOT_CHAIN_HI"] = 'h8;
    spec_macro["PDL_SLOT_NEXT_PAGE"] = 'hC;

    // Reset values
    spec_reset["ID"] = 32'h5044_4C01;
    spec_reset["CTRL"] = 32'h0000_0001;
    spec_reset["SEQ_CFG"] = 32'h0000_0002;
    spec_reset["PIC_SIZE"] = SpecPicSizeReset;
    spec_reset["WAKE_LATENCY"] = 32'h0000_1000;
    spec_reset["FILL_RATE"] = 32'h0000_0080;
    spec_reset["WAKE_THRESHOLD"] = SpecThresholdReset;
    spec_reset["GEOMETRY"] = SpecGeometryReset;
    spec_macro["PDL_ID_VALUE"] = 32'h5044_4C01;
    spec_macro["PDL_CTRL_RESET"] = 1;
    spec_macro["PDL_SEQ_CFG_RESET"] = 2;
    spec_macro["PDL_WAKE_LATENCY_RESET"] = 4096;
    spec_macro["PDL_FILL_RATE_RESET"] = 128;
    spec_macro["PDL_SMALL_WAKE_THRESHOLD_RESET"] = 22;
    spec_macro["PDL_LARGE_WAKE_THRESHOLD_RESET"] = 26;
    spec_macro["PDL_SMALL_GEOMETRY_RESET"] = 32'h0020_111E;
    spec_macro["PDL_LARGE_GEOMETRY_RESET"] = 32'h0080_223C;

    // Builds
    spec_macro["PDL_SMALL_MAX_WIDTH"] = 1920;
    spec_macro["PDL_SMALL_MAX_HEIGHT"] = 1088;
    spec_macro["PDL_SMALL_MAX_BIT_DEPTH"] = 8;
    spec_macro["PDL_LARGE_MAX_WIDTH"] = 3840;
    spec_macro["PDL_LARGE_MAX_HEIGHT"] = 2176;
    spec_macro["PDL_LARGE_MAX_BIT_DEPTH"] = 10;

    // Codes
    spec_macro["PDL_CTU_16"] = 0;
    spec_macro["PDL_CTU_32"] = 1;
    spec_macro["PDL_CTU_64"] = 2;
    spec_macro["PDL_SLOT_STATE_FREE"] = 0;
    spec_macro["PDL_SLOT_STATE_ALLOCATED"] = 1;
    spec_macro["PDL_SLOT_STATE_RELEASING"] = 2;
    spec_macro["PDL_SLOT_STATE_WIDTH"] = 2;
    spec_irq_bit["RELEASED"] = 0;
    spec_irq_bit["WR_SLOT_ERR"] = 1;
    spec_irq_bit["WR_ORDER_ERR"] = 2;
    spec_irq_bit["CFG_ERR"] = 3;
    spec_irq_bit["POOL_EMPTY"] = 4;
    spec_irq_bit["LATE_WAKE"] = 5;
    spec_irq_bit["RD_ERR"] = 6;
    foreach (spec_irq_bit[name]) spec_macro[{"PDL_IRQ_", name}] = spec_irq_bit[name];
    spec_macro["PDL_NUM_IRQ"] = 7;
    spec_macro["PDL_IRQ_ALL_MASK"] = 32'h7F;
    spec_macro["PDL_IRQ_ERROR_MASK"] = 32'h7E;
    spec_macro["PDL_ERR_CODE_NONE"] = 0;

    // Fields
    spec_field("PDL_CTRL_CACHE_EN", 0, 1);
    spec_field("PDL_SEQ_CFG_CTU", 0, 2);
    spec_field("PDL_SEQ_CFG_BD10", 4, 1);
    spec_field("PDL_PIC_SIZE_WIDTH", 0, 13);
    spec_field("PDL_PIC_SIZE_HEIGHT", 16, 13);
    spec_field("PDL_WAKE_LATENCY", 0, 16);
    spec_field("PDL_FILL_RATE", 0, 9);
    spec_field("PDL_WAKE_THRESHOLD", 0, 16);
    spec_field("PDL_GEOMETRY_WIDTH_CTUS", 0, 8);
    spec_field("PDL_GEOMETRY_CTU_ROWS", 8, 8);
    spec_field("PDL_GEOMETRY_TABLE_PAGES", 16, 8);
    spec_field("PDL_GEOMETRY_CFG_ERR", 24, 1);
    spec_field("PDL_GEOMETRY_GEOM_ERR", 25, 1);
    spec_field("PDL_CMD_SLOT", 0, 4);
    spec_field("PDL_ERR_INFO_CODE", 0, 4);
    spec_field("PDL_ERR_INFO_SLOT", 8, 4);
    spec_field("PDL_ERR_INFO_SOURCE", 16, 3);
    spec_field("PDL_ERR_INFO_PLANE", 20, 2);
    spec_field("PDL_ERR_POS_X", 0, 10);
    spec_field("PDL_ERR_POS_Y", 16, 10);
    spec_field("PDL_CNT_CTRL_CLEAR", 0, 1);
    spec_field("PDL_INFO_STATE", 0, 2);
    spec_field("PDL_INFO_COMPLETE", 2, 1);
    spec_field("PDL_INFO_WATERMARK", 8, 8);
    spec_field("PDL_INFO_CHAIN_LEN", 16, 4);
    spec_field("PDL_INFO_CHAIN_CUR", 24, 3);
    spec_field("PDL_NEXT_PAGE", 0, 11);
  endfunction

  // Wake threshold in pages and configuration check, from the pool and chain rules
  function automatic int unsigned spec_threshold(int unsigned latency, int unsigned rate);
    longint unsigned bits = longint'(latency) * longint'(rate) + SpecRunAhead * 128;
    return int'((bits + 32767) / 32768) + SpecNumCtx + 1;
  endfunction

  function automatic bit spec_chain_over(int unsigned ctu_code, int unsigned bd10,
                                         int unsigned width, int unsigned height);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    longint unsigned pages;
    void'(geometry_of(ctu_code, bd10, width, height, table_words, row_words, groups));
    pages = (table_words + 255) / 256 + (table_words / row_words) *
        ((longint'(row_words - 1) * 408 * (bd10 ? 10 : 8) + 32767) / 32768);
    return (pages + SpecBankPages - 1) / SpecBankPages > SpecChainMax;
  endfunction

  function automatic bit spec_cfg_err(int unsigned threshold, int unsigned ctu_code,
                                      int unsigned bd10, int unsigned width, int unsigned height);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    int unsigned geometry;
    geometry = geometry_of(ctu_code, bd10, width, height, table_words, row_words, groups);
    if (get(geometry, "PDL_GEOMETRY_GEOM_ERR") != 0) return 1'b1;
    if (spec_chain_over(ctu_code, bd10, width, height)) return 1'b1;
    return threshold >= SpecBankPages - (table_words + 255) / 256;
  endfunction

  // Smallest wake latency at the given fill rate whose threshold is the one asked for, or 65,536
  // when there is none
  function automatic int unsigned latency_for(int unsigned threshold, int unsigned rate);
    longint unsigned below;
    longint unsigned latency = 0;
    if (threshold < SpecNumCtx + 2) return 65536;
    below = longint'(threshold - SpecNumCtx - 2) * 32768;
    if (below >= SpecRunAhead * 128 && rate != 0) latency = (below - SpecRunAhead * 128) / rate + 1;
    if (latency > 65535 || spec_threshold(int'(latency), rate) != threshold) return 65536;
    return int'(latency);
  endfunction

  // Lowest fill rate from 128 up at which the threshold and the one below it can both be set
  function automatic int unsigned rate_for(int unsigned threshold);
    for (int unsigned rate = 128; rate < 512; rate++) begin
      if (latency_for(threshold, rate) < 65536 && latency_for(threshold - 1, rate) < 65536) begin
        return rate;
      end
    end
    $fatal(1, "no wake setting gives a threshold of %0d", threshold);
    return 0;
  endfunction

  // HEADER AGAINST THE SPECIFICATION
  task automatic test_header_against_spec();
    int unsigned got;
    int unsigned set;
    int unsigned value;
    int unsigned values      [3];
    int unsigned expected;
    string       name;
    string       shift_macro;
    string       mask_macro;

    foreach (spec_macro[macro]) begin
      check(hdr(macro) == spec_macro[macro], $sformatf(
            "%s is 0x%0h, the register map gives 0x%0h", macro, hdr(macro), spec_macro[macro]));
      macro_checked[macro] = 1'b1;
    end

    // Field positions, and PDL_GET and PDL_SET on every field
    foreach (spec_shift[field]) begin
      shift_macro = {field, "_SHIFT"};
      mask_macro  = {field, "_MASK"};
      expected    = spec_mask(field);
      check(
          hdr(shift_macro) == spec_shift[field], $sformatf(
          "%s is %0d, the register map gives %0d", shift_macro, hdr(shift_macro), spec_shift[field]
          ));
      check(hdr(mask_macro) == expected, $sformatf(
            "%s is 0x%08h, the register map gives 0x%08h", mask_macro, hdr(mask_macro), expected));
      macro_checked[shift_macro] = 1'b1;
      macro_checked[mask_macro] = 1'b1;
      values = '{32'hFFFF_FFFF, $urandom, $urandom};
      foreach (values[index]) begin
        value = values[index];
        check(pdl_hdr_field(field, value, got, set) == 1, {field, " has PDL_GET and PDL_SET"});
        check(got == (value & spec_mask(field)) >> spec_shift[field], $sformatf(
              "PDL_GET(0x%08h, %s) = 0x%0h", value, field, got));
        check(set == ((value << spec_shift[field]) & spec_mask(field)), $sformatf(
              "PDL_SET(%s, 0x%08h) = 0x%08h", field, value, set));
      end
    end
    macro_checked["PDL_GET"] = 1'b1;
    macro_checked["PDL_SET"] = 1'b1;

    for (int unsigned width = 1; width <= 32; width++) begin
      for (int unsigned shift = 0; shift + width <= 32; shift++) begin
        expected = int'((64'(1) << width) - 1) << shift;
        check(pdl_hdr_mask(width, shift) == expected, $sformatf(
              "PDL_MASK(%0d, %0d) = 0x%08h", width, shift, pdl_hdr_mask(width, shift)));
      end
    end
    macro_checked["PDL_MASK"] = 1'b1;

    // Per-slot and per-entry macros
    for (int unsigned slot = 0; slot < 16; slot++) begin
      for (int unsigned offset = 0; offset < 16; offset += 4) begin
        check(pdl_hdr_slot_reg(slot, offset) == 'h100 + 16 * slot + offset, $sformatf(
              "PDL_REG_SLOT(%0d, %0d)", slot, offset));
      end
      name = $sformatf("PDL_SLOT_STATE_SHIFT(%0d)", slot);
      check(pdl_hdr_slot_state_shift(slot) == 2 * slot, name);
      check(pdl_hdr_slot_state_mask(slot) == 3 << (2 * slot), $sformatf(
            "PDL_SLOT_STATE_MASK(%0d)", slot));
      check(pdl_hdr_released_shift(slot) == slot, $sformatf("PDL_RELEASED_SHIFT(%0d)", slot));
      check(pdl_hdr_released_mask(slot) == 1 << slot, $sformatf("PDL_RELEASED_MASK(%0d)", slot));
    end
    for (int unsigned entry = 0; entry < 8; entry++) begin
      check(pdl_hdr_chain_entry_shift(entry) == 8 * (entry % 4), $sformatf(
            "PDL_CHAIN_ENTRY_SHIFT(%0d)", entry));
      check(pdl_hdr_chain_bank_shift(entry) == 8 * (entry % 4), $sformatf(
            "PDL_CHAIN_BANK_SHIFT(%0d)", entry));
      check(pdl_hdr_chain_bank_mask(entry) == 'h1F << (8 * (entry % 4)), $sformatf(
            "PDL_CHAIN_BANK_MASK(%0d)", entry));
      check(pdl_hdr_chain_valid_shift(entry) == 8 * (entry % 4) + 7, $sformatf(
            "PDL_CHAIN_VALID_SHIFT(%0d)", entry));
      check(pdl_hdr_chain_valid_mask(entry) == 1 << (8 * (entry % 4) + 7), $sformatf(
            "PDL_CHAIN_VALID_MASK(%0d)", entry));
    end
    foreach (spec_irq_bit[irq]) begin
      name = {"PDL_ERR_CODE of ", irq};
      check(pdl_hdr_err_code(spec_irq_bit[irq]) == spec_irq_bit[irq] + 1, name);
    end
    macro_checked["PDL_REG_SLOT"] = 1'b1;
    macro_checked["PDL_SLOT_STATE_SHIFT"] = 1'b1;
    macro_checked["PDL_SLOT_STATE_MASK"] = 1'b1;
    macro_checked["PDL_RELEASED_SHIFT"] = 1'b1;
    macro_checked["PDL_RELEASED_MASK"] = 1'b1;
    macro_checked["PDL_CHAIN_ENTRY_SHIFT"] = 1'b1;
    macro_checked["PDL_CHAIN_BANK_SHIFT"] = 1'b1;
    macro_checked["PDL_CHAIN_BANK_MASK"] = 1'b1;
    macro_checked["PDL_CHAIN_VALID_SHIFT"] = 1'b1;
    macro_checked["PDL_CHAIN_VALID_MASK"] = 1'b1;
    macro_checked["PDL_ERR_CODE"] = 1'b1;

    // Every macro of the header must have been compared above
    check(pdl_hdr_macro_count() > 0, "header macro list is not empty");
    for (int unsigned index = 0; index < pdl_hdr_macro_count(); index++) begin
      name = pdl_hdr_macro_name(index);
      check(macro_checked.exists(name), {
            "header macro ", name, " has no check against the register map"});
    end
  endtask

  // HEADER OVER APB
  // Run in the power manager mode, after a reset, with every slot FREE.
  task automatic test_header_over_apb();
    int unsigned data;
    int unsigned info;
    int unsigned low;
    int unsigned high;
    int unsigned written;
    int unsigned slot_address;

    // Reset values at the header offsets
    foreach (spec_reset[name]) begin
      expect_read(hdr({"PDL_REG_", name}), spec_reset[name], {name, " reset value"});
    end
    expect_read(hdr("PDL_REG_ERR_INFO"), hdr("PDL_ERR_CODE_NONE"), "ERR_INFO records nothing");

    // Read-write registers keep only their fields
    written = 32'hFFFF_FFFF & ~put("PDL_SEQ_CFG_CTU", 1);
    apb_write(hdr("PDL_REG_SEQ_CFG"), written);
    expect_read(hdr("PDL_REG_SEQ_CFG"), 32'h0000_0012, "SEQ_CFG bits");
    apb_write(hdr("PDL_REG_CTRL"), 32'hFFFF_FFFE);
    expect_read(hdr("PDL_REG_CTRL"), 32'h0000_0000, "CTRL bits cleared");
    apb_write(hdr("PDL_REG_CTRL"), 32'hFFFF_FFFF);
    expect_read(hdr("PDL_REG_CTRL"), hdr("PDL_CTRL_CACHE_EN_MASK"), "CTRL bits");
    apb_write(hdr("PDL_REG_PIC_SIZE"), 32'hFFFF_FFFF);
    expect_read(hdr("PDL_REG_PIC_SIZE"), hdr("PDL_PIC_SIZE_WIDTH_MASK") | hdr(
                "PDL_PIC_SIZE_HEIGHT_MASK"), "PIC_SIZE bits");
    expect_read(hdr("PDL_REG_PIC_SIZE"), 32'h1FFF_1FFF, "PIC_SIZE bits in the register map");
    apb_write(hdr("PDL_REG_WAKE_LATENCY"), 32'hFFFF_FFFF);
    expect_read(hdr("PDL_REG_WAKE_LATENCY"), 32'h0000_FFFF, "WAKE_LATENCY bits");
    apb_write(hdr("PDL_REG_FILL_RATE"), 32'hFFFF_FFFF);
    expect_read(hdr("PDL_REG_FILL_RATE"), 32'h0000_01FF, "FILL_RATE bits");
    apb_write(hdr("PDL_REG_IRQ_ENABLE"), 32'hFFFF_FFFF);
    expect_read(hdr("PDL_REG_IRQ_ENABLE"), hdr("PDL_IRQ_ALL_MASK"), "IRQ_ENABLE bits");
    apb_write(hdr("PDL_REG_IRQ_ENABLE"), 0);
    apb_write(hdr("PDL_REG_SEQ_CFG"), spec_reset["SEQ_CFG"]);
    apb_write(hdr("PDL_REG_PIC_SIZE"), spec_reset["PIC_SIZE"]);
    apb_write(hdr("PDL_REG_WAKE_LATENCY"), spec_reset["WAKE_LATENCY"]);
    apb_write(hdr("PDL_REG_FILL_RATE"), spec_reset["FILL_RATE"]);
    idle(4);
    apb_write(hdr("PDL_REG_IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
    expect_read(hdr("PDL_REG_IRQ_STATUS"), 0, "IRQ_STATUS cleared through the header mask");

    // Slot registers with chain inputs at the register map positions
    for (int unsigned slot = 0; slot < 16; slot++) begin
      chain_len[slot] = (ChainW + 1)'($urandom_range(0, 8));
      chain_cur[slot] = ChainW'($urandom_range(0, 7));
      next_page[slot] = (PageW + 1)'($urandom_range(0, 2047));
      for (int unsigned entry = 0; entry < 8; entry++) begin
        chain_bank[slot][entry] = BankW'($urandom_range(0, 31));
      end
    end
    for (int unsigned slot = 0; slot < 16; slot++) begin
      slot_address = 'h100 + 16 * slot;
      info = (int'(chain_len[slot]) << 16) | (int'(chain_cur[slot]) << 24);
      low = 0;
      high = 0;
      for (int unsigned entry = 0; entry < 4; entry++) begin
        low |= (int'(chain_bank[slot][entry]) | ((entry < chain_len[slot]) << 7)) << (8 * entry);
        high |= (int'(chain_bank[slot][entry+4]) | ((entry + 4 < chain_len[slot]) << 7)) <<
            (8 * entry);
      end
      check(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")) == slot_address, "INFO address");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_INFO")), info, "INFO of a FREE slot");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_LO")), low, "CHAIN_LO positions");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_HI")), high, "CHAIN_HI positions");
      expect_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_NEXT_PAGE")), next_page[slot],
                  "NEXT_PAGE position");
      apb_read(pdl_hdr_slot_reg(slot, hdr("PDL_SLOT_CHAIN_HI")), data);
      for (int unsigned entry = 4; entry < 8; entry++) begin
        check((data & pdl_hdr_chain_bank_mask(entry)) >> pdl_hdr_chain_bank_shift(entry
              ) == chain_bank[slot][entry], "bank read through the header");
        check(((data & pdl_hdr_chain_valid_mask(entry)) != 0) == (entry < chain_len[slot]),
              "valid bit read through the header");
      end
    end

    // SLOT_STATE and RELEASED of every slot, with the upper command bits set
    for (int unsigned slot = 0; slot < 16; slot++) begin
      apb_write(hdr("PDL_REG_ALLOC"), ($urandom << 4) | put("PDL_CMD_SLOT", slot));
      expect_read(hdr("PDL_REG_SLOT_STATE"), 1 << (2 * slot), "SLOT_STATE of one ALLOCATED slot");
      apb_read(hdr("PDL_REG_SLOT_STATE"), data);
      check((data & pdl_hdr_slot_state_mask(slot)) >> pdl_hdr_slot_state_shift(slot) == hdr(
            "PDL_SLOT_STATE_ALLOCATED"), "SLOT_STATE read through the header");
      apb_read('h100 + 16 * slot, data);
      check(get(data, "PDL_INFO_STATE") == hdr("PDL_SLOT_STATE_ALLOCATED") && data[1:0] == 2'd1,
            $sformatf("INFO state of ALLOCATED slot %0d", slot));
      apb_write(hdr("PDL_REG_RELEASE"), ($urandom << 4) | put("PDL_CMD_SLOT", slot));
      wait_free(slot);
      expect_read(hdr("PDL_REG_RELEASED"), 1 << slot, "RELEASED bit in the register map");
      expect_read(hdr("PDL_REG_RELEASED"), pdl_hdr_released_mask(slot), "RELEASED header mask");
      apb_write(hdr("PDL_REG_RELEASED"), pdl_hdr_released_mask(slot));
      expect_read(hdr("PDL_REG_RELEASED"), 0, "RELEASED cleared through the header mask");
      apb_write(hdr("PDL_REG_IRQ_STATUS"), 1 << hdr("PDL_IRQ_RELEASED"));
    end
    expect_read(hdr("PDL_REG_IRQ_STATUS"), 0, "IRQ_STATUS after the releases");

    // Error codes and record fields
    test_error_codes();
  endtask

  // Slot, source, plane and position are only given for write and read errors
  task automatic expect_error_record(input string irq, input bit located, input int unsigned slot,
                                     input int unsigned source, input int unsigned plane,
                                     input int unsigned x, input int unsigned y);
    int unsigned data;
    int unsigned code = spec_irq_bit[irq] + 1;
    expect_read(hdr("PDL_REG_IRQ_STATUS"), 1 << spec_irq_bit[irq], {irq, " status bit"});
    apb_read(hdr("PDL_REG_ERR_INFO"), data);
    check(data[3:0] == code, $sformatf("%s code %0d, expected %0d", irq, data[3:0], code));
    check(get(data, "PDL_ERR_INFO_CODE") == pdl_hdr_err_code(hdr({"PDL_IRQ_", irq})), {
          irq, " code through PDL_ERR_CODE"});
    if (located) begin
      check(data == (code | (slot << 8) | (source << 16) | (plane << 20)), $sformatf(
            "%s ERR_INFO 0x%08h", irq, data));
      expect_read(hdr("PDL_REG_ERR_POS"), x | (y << 16), {irq, " ERR_POS"});
    end else begin
      check(data[11:8] == 0, {irq, " records slot 0"});
    end
    apb_write(hdr("PDL_REG_IRQ_STATUS"), hdr("PDL_IRQ_ERROR_MASK"));
    expect_read(hdr("PDL_REG_IRQ_STATUS"), 0, {irq, " cleared with PDL_IRQ_ERROR_MASK"});
  endtask

  task automatic test_error_codes();
    pulse_write_error(IrqWrSlotErr, 10, 3, 2, 'h2AB, 'h155);
    expect_error_record("WR_SLOT_ERR", 1'b1, 10, 3, 2, 'h2AB, 'h155);
    pulse_write_error(IrqWrOrderErr, 5, 6, 1, 'h3FF, 'h001);
    expect_error_record("WR_ORDER_ERR", 1'b1, 5, 6, 1, 'h3FF, 'h001);

    // The power manager raises the configuration error for the largest threshold
    apb_write(hdr("PDL_REG_WAKE_LATENCY"), 32'hFFFF);
    apb_write(hdr("PDL_REG_FILL_RATE"), 32'h1FF);
    idle(4);
    expect_error_record("CFG_ERR", 1'b0, 0, 0, 0, 0, 0);
    apb_write(hdr("PDL_REG_WAKE_LATENCY"), spec_reset["WAKE_LATENCY"]);
    apb_write(hdr("PDL_REG_FILL_RATE"), spec_reset["FILL_RATE"]);
    idle(4);

    pulse(pool_empty);
    expect_error_record("POOL_EMPTY", 1'b0, 0, 0, 0, 0, 0);
    pulse(late_wake);
    expect_error_record("LATE_WAKE", 1'b0, 0, 0, 0, 0, 0);
    @(negedge clk);
    rd_err_valid = 1'b1;
    rd_err = '{
        code: IrqRdErr,
        slot: 4'd7,
        source: 3'd5,
        plane: PlaneCb,
        x: 10'd513,
        y: 10'd1022
    };
    @(negedge clk);
    rd_err_valid = 1'b0;
    rd_err = '0;
    expect_error_record("RD_ERR", 1'b1, 7, 5, 1, 513, 1022);
  endtask

  // SETTLING OF WAKE_THRESHOLD AND CFG_ERR
  int unsigned setting_latency;
  int unsigned setting_rate;
  int unsigned setting_ctu;
  int unsigned setting_bd10;
  int unsigned setting_width;
  int unsigned setting_height;

  function automatic void settings_at_reset();
    setting_latency = spec_reset["WAKE_LATENCY"];
    setting_rate    = spec_reset["FILL_RATE"];
    setting_ctu     = spec_reset["SEQ_CFG"] & 'h3;
    setting_bd10    = (spec_reset["SEQ_CFG"] >> 4) & 'h1;
    setting_width   = spec_reset["PIC_SIZE"] & 'h1FFF;
    setting_height  = (spec_reset["PIC_SIZE"] >> 16) & 'h1FFF;
  endfunction

  function automatic void settings_write(string name, int unsigned value);
    case (name)
      "WAKE_LATENCY": setting_latency = value & 'hFFFF;
      "FILL_RATE": setting_rate = value & 'h1FF;
      "SEQ_CFG": begin
        setting_ctu  = value & 'h3;
        setting_bd10 = (value >> 4) & 'h1;
      end
      "PIC_SIZE": begin
        setting_width  = value & 'h1FFF;
        setting_height = (value >> 16) & 'h1FFF;
      end
      default: $fatal(1, "no setting %s", name);
    endcase
  endfunction

  function automatic bit settings_cfg_err();
    int unsigned threshold = spec_threshold(setting_latency, setting_rate);
    return spec_cfg_err(threshold, setting_ctu, setting_bd10, setting_width, setting_height);
  endfunction

  // The configuration check without its chain bound part, which settles two clocks later
  function automatic bit settings_cfg_err_fast();
    int unsigned threshold = spec_threshold(setting_latency, setting_rate);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    int unsigned geometry;
    geometry = geometry_of(setting_ctu, setting_bd10, setting_width, setting_height, table_words,
                           row_words, groups);
    if (get(geometry, "PDL_GEOMETRY_GEOM_ERR") != 0) return 1'b1;
    return threshold >= SpecBankPages - (table_words + 255) / 256;
  endfunction

  // GEOMETRY at the register map positions, with CFG_ERR clear
  function automatic int unsigned settings_geometry(output bit geometry_error);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    int unsigned packed_value;
    int unsigned rows;
    packed_value = geometry_of(setting_ctu, setting_bd10, setting_width, setting_height,
                               table_words, row_words, groups);
    geometry_error = get(packed_value, "PDL_GEOMETRY_GEOM_ERR");
    rows = table_words / row_words;
    return (((row_words - 1) / groups) & 'hFF) | ((rows & 'hFF) << 8) |
        ((((table_words + 255) / 256) & 'hFF) << 16) | (int'(geometry_error) << 25);
  endfunction

  function automatic int unsigned table_pages_of(int unsigned ctu_code, int unsigned width,
                                                 int unsigned height);
    int unsigned table_words;
    int unsigned row_words;
    int unsigned groups;
    void'(geometry_of(ctu_code, 0, width, height, table_words, row_words, groups));
    return (table_words + 255) / 256;
  endfunction

  task automatic set_and_settle(input string name, input int unsigned value);
    apb_write(hdr({"PDL_REG_", name}), value);
    settings_write(name, value);
    idle(6);
  endtask

  task automatic set_threshold(input int unsigned threshold);
    int unsigned rate = rate_for(threshold);
    set_and_settle("FILL_RATE", rate);
    set_and_settle("WAKE_LATENCY", latency_for(threshold, rate));
  endtask

  // Writes one register, then reads WAKE_THRESHOLD and GEOMETRY in turn four times, the first
  // read after `gap` idle clocks. Counting the clock edge that ends the write as edge 0, a read
  // whose setup phase ends at edge k returns the value held after edge k - 1.
  task automatic write_and_watch(input string name, input int unsigned value,
                                 input int unsigned gap, input bit geometry_first,
                                 input string what);
    int unsigned old_threshold;
    int unsigned new_threshold;
    int unsigned new_geometry;
    int unsigned expected;
    int unsigned data;
    int unsigned edge_count;
    int unsigned mask;
    int unsigned err_edge;
    int unsigned chain_edge;
    bit          old_fast;
    bit          new_fast;
    bit          old_chain_over;
    bit          new_chain_over;
    bit          expected_err;
    bit          geometry_error;

    old_threshold = spec_threshold(setting_latency, setting_rate);
    old_fast = settings_cfg_err_fast();
    old_chain_over = spec_chain_over(setting_ctu, setting_bd10, setting_width, setting_height);
    settings_write(name, value);
    new_threshold = spec_threshold(setting_latency, setting_rate);
    new_fast = settings_cfg_err_fast();
    new_chain_over = spec_chain_over(setting_ctu, setting_bd10, setting_width, setting_height);
    new_geometry = settings_geometry(geometry_error);
    mask = geometry_error ? 32'h0300_0000 : 32'h03FF_FFFF;
    err_edge = (name inside {"SEQ_CFG", "PIC_SIZE"}) ? 3 : 4;
    chain_edge = err_edge + 2;

    apb_write(hdr({"PDL_REG_", name}), value);
    idle(gap);
    for (int unsigned read = 0; read < 4; read++) begin
      edge_count = gap + 1 + 2 * read;
      if ((read % 2 == 0) != geometry_first) begin
        apb_read(hdr("PDL_REG_WAKE_THRESHOLD"), data);
        expected = (edge_count >= 3) ? new_threshold : old_threshold;
        check(data == expected, $sformatf(
              "%s: WAKE_THRESHOLD sampled at edge %0d is %0d, expected %0d (was %0d)",
              what,
              edge_count,
              data,
              expected,
              old_threshold
              ));
      end else begin
        apb_read(hdr("PDL_REG_GEOMETRY"), data);
        expected_err = ((edge_count >= err_edge) ? new_fast : old_fast) ||
            ((edge_count >= chain_edge) ? new_chain_over : old_chain_over);
        expected = new_geometry | (int'(expected_err) << 24);
        check((data & mask) == (expected & mask), $sformatf(
              "%s: GEOMETRY sampled at edge %0d is 0x%08h, expected 0x%08h",
              what,
              edge_count,
              data,
              expected
              ));
      end
    end
  endtask

  // Each transition is run with the first read at edges 1 to 4, in both read orders
  task automatic settle_transition(input string name, input int unsigned from_value,
                                   input int unsigned to_value, input string what);
    for (int unsigned gap = 0; gap < 4; gap++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        set_and_settle(name, from_value);
        write_and_watch(name, to_value, gap, order[0], $sformatf("%s, gap %0d", what, gap));
      end
    end
  endtask

  task automatic test_settle_wake();
    int unsigned data_pages;
    int unsigned below;
    int unsigned at;
    int unsigned rate;

    settings_at_reset();
    data_pages = SpecBankPages - table_pages_of(setting_ctu, setting_width, setting_height);
    rate = rate_for(data_pages);
    below = latency_for(data_pages - 1, rate);
    at = latency_for(data_pages, rate);

    settle_transition("WAKE_LATENCY", 4096, 100, "WAKE_LATENCY down");
    settle_transition("WAKE_LATENCY", 100, 4096, "WAKE_LATENCY up");
    set_and_settle("FILL_RATE", rate);
    settle_transition("WAKE_LATENCY", below, at, "WAKE_LATENCY to the first-bank data pages");
    settle_transition("WAKE_LATENCY", at, below, "WAKE_LATENCY below the first-bank data pages");
    set_and_settle("WAKE_LATENCY", below);
    settle_transition("FILL_RATE", rate, 511, "FILL_RATE up past the data pages");
    settle_transition("FILL_RATE", 511, rate, "FILL_RATE back below the data pages");
    settle_transition("FILL_RATE", rate, 0, "FILL_RATE to zero");
    set_and_settle("FILL_RATE", 128);
    set_and_settle("WAKE_LATENCY", 4096);
    apb_write(hdr("PDL_REG_IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  task automatic test_settle_geometry();
    int unsigned maximum;
    int unsigned beyond;
    int unsigned table_ctu64;
    int unsigned table_ctu16;

    settings_at_reset();
    maximum = spec_reset["PIC_SIZE"];
    table_ctu64 = table_pages_of(2, setting_width, setting_height);
    table_ctu16 = table_pages_of(0, setting_width, setting_height);

    // CTU 16 has one table page more than CTU 64 at the largest picture
    set_threshold(SpecBankPages - table_ctu16);
    settle_transition("SEQ_CFG", 2, 0, "SEQ_CFG to CTU 16 with no data page to spare");
    settle_transition("SEQ_CFG", 0, 2, "SEQ_CFG back to CTU 64");

    set_threshold(SpecBankPages - table_ctu64);
    settle_transition("PIC_SIZE", maximum, (64 << 16) | 64, "PIC_SIZE to one CTU");
    settle_transition("PIC_SIZE", (64 << 16) | 64, maximum, "PIC_SIZE back to the maximum");

    set_and_settle("FILL_RATE", 128);
    set_and_settle("WAKE_LATENCY", 4096);
    settle_transition("PIC_SIZE", maximum, maximum & 'hFFFF_0000, "PIC_SIZE to zero width");
    settle_transition("PIC_SIZE", maximum & 'hFFFF_0000, maximum, "PIC_SIZE from zero width");
    settle_transition("SEQ_CFG", 2, 'h12, "SEQ_CFG to 10-bit samples");
    settle_transition("SEQ_CFG", 'h12, 2, "SEQ_CFG back to 8-bit samples");
    settle_transition("PIC_SIZE", maximum, (720 << 16) | 1280, "PIC_SIZE to 1280x720");
    set_and_settle("PIC_SIZE", (720 << 16) | 1280);
    settle_transition("SEQ_CFG", 'h12, 2, "SEQ_CFG back to 8-bit samples at 1280x720");
    set_and_settle("PIC_SIZE", maximum);

    // A geometry beyond the build whose chain bound is over 8 banks, with every GEOMETRY field
    // still in range
    beyond = LargeBuild ? (4080 << 16) | 4080 : (2176 << 16) | 1920;
    set_and_settle("SEQ_CFG", LargeBuild ? 'h10 : 'h00);
    if (!spec_chain_over(setting_ctu, setting_bd10, beyond & 'hFFFF, beyond >> 16)) begin
      $fatal(1, "the geometry beyond the build is within the chain bound");
    end
    settle_transition("PIC_SIZE", maximum, beyond, "PIC_SIZE to a chain bound over 8 banks");
    settle_transition("PIC_SIZE", beyond, maximum, "PIC_SIZE back from a chain bound over 8 banks");
    set_and_settle("SEQ_CFG", 2);
    apb_write(hdr("PDL_REG_IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  // Threshold and configuration check over the formula's edges and at random settings
  task automatic test_threshold_formula();
    int unsigned latencies[$] = '{
        0,
        1,
        240,
        241,
        255,
        256,
        4080,
        4081,
        4095,
        4096,
        4097,
        32768,
        65535
    };
    int unsigned rates[$] = '{0, 1, 127, 128, 129, 256, 511};
    int unsigned pairs[$][2];
    int unsigned expected;
    int unsigned ctu_code;
    int unsigned bd10;
    int unsigned width;
    int unsigned height;
    string what;
    bit geometry_error;

    settings_at_reset();
    foreach (latencies[latency]) begin
      foreach (rates[rate]) pairs.push_back('{latencies[latency], rates[rate]});
    end
    for (int unsigned round = 0; round < 100; round++) begin
      pairs.push_back('{$urandom_range(0, 65535), $urandom_range(0, 511)});
    end
    foreach (pairs[index]) begin
      apb_write(hdr("PDL_REG_WAKE_LATENCY"), pairs[index][0]);
      apb_write(hdr("PDL_REG_FILL_RATE"), pairs[index][1]);
      settings_write("WAKE_LATENCY", pairs[index][0]);
      settings_write("FILL_RATE", pairs[index][1]);
      idle(3);
      expected = spec_threshold(setting_latency, setting_rate);
      expect_read(hdr("PDL_REG_WAKE_THRESHOLD"), expected, $sformatf(
                  "threshold at latency %0d and rate %0d", setting_latency, setting_rate));
      expected = settings_geometry(geometry_error) | (int'(settings_cfg_err()) << 24);
      expect_read(hdr("PDL_REG_GEOMETRY"), expected, $sformatf(
                  "CFG_ERR at latency %0d and rate %0d", setting_latency, setting_rate));
    end

    // Random geometries within the build at random wake settings
    for (int unsigned round = 0; round < 40; round++) begin
      ctu_code = $urandom_range(0, 2);
      bd10     = LargeBuild ? $urandom_range(0, 1) : 0;
      width    = 8 * $urandom_range(1, max_width / 8);
      height   = 8 * $urandom_range(1, max_height / 8);
      settings_write("SEQ_CFG", ctu_code | (bd10 << 4));
      settings_write("PIC_SIZE", width | (height << 16));
      settings_write("WAKE_LATENCY", $urandom_range(0, 65535));
      settings_write("FILL_RATE", $urandom_range(0, 160));
      apb_write(hdr("PDL_REG_SEQ_CFG"), ctu_code | (bd10 << 4));
      apb_write(hdr("PDL_REG_PIC_SIZE"), width | (height << 16));
      apb_write(hdr("PDL_REG_WAKE_LATENCY"), setting_latency);
      apb_write(hdr("PDL_REG_FILL_RATE"), setting_rate);
      idle(3);
      what = $sformatf(
          "ctu %0d bd10 %0d %0dx%0d latency %0d rate %0d",
          ctu_code,
          bd10,
          width,
          height,
          setting_latency,
          setting_rate
      );
      expect_read(hdr("PDL_REG_WAKE_THRESHOLD"), spec_threshold(setting_latency, setting_rate), {
                  "threshold at ", what});
      expected = settings_geometry(geometry_error) | (int'(settings_cfg_err()) << 24);
      expect_read(hdr("PDL_REG_GEOMETRY"), expected, {"GEOMETRY at ", what});
    end
    settings_at_reset();
    apb_write(hdr("PDL_REG_SEQ_CFG"), spec_reset["SEQ_CFG"]);
    apb_write(hdr("PDL_REG_PIC_SIZE"), spec_reset["PIC_SIZE"]);
    apb_write(hdr("PDL_REG_WAKE_LATENCY"), spec_reset["WAKE_LATENCY"]);
    apb_write(hdr("PDL_REG_FILL_RATE"), spec_reset["FILL_RATE"]);
    idle(6);
    apb_write(hdr("PDL_REG_IRQ_STATUS"), hdr("PDL_IRQ_ALL_MASK"));
  endtask

  // READS AFTER RESET
  // The first transfer's setup phase ends at clock edge `delay` + 1 after rst_n rises. Before the
  // reset the threshold, CFG_ERR and geometry are all moved away from their reset values.
  task automatic reset_and_read(input int unsigned delay, input string names[$],
                                output int unsigned data[$]);
    logic [ApbDataW-1:0] rdata;
    logic                error;

    apb_write(hdr("PDL_REG_WAKE_LATENCY"), 32'hFFFF);
    apb_write(hdr("PDL_REG_FILL_RATE"), 32'h1FF);
    apb_write(hdr("PDL_REG_PIC_SIZE"), (64 << 16) | 64);
    idle(6);

    @(negedge clk);
    rst_n = 1'b0;
    threshold_from_pwr = 1'b1;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (delay) @(negedge clk);
    data.delete();
    foreach (names[index]) begin
      if (index == 0) begin
        apb_access_now(1'b0, ApbAddrW'(hdr({"PDL_REG_", names[index]})), '0, 4'h0, rdata, error);
      end else begin
        apb_access(1'b0, ApbAddrW'(hdr({"PDL_REG_", names[index]})), '0, 4'h0, rdata, error);
      end
      check(error === 1'b0, {names[index], " read after reset without PSLVERR"});
      data.push_back(rdata);
    end
    settings_at_reset();
  endtask

  function automatic void check_sample(int unsigned data, int unsigned expected, string what);
    check(data == expected, $sformatf("%s is 0x%0h, expected 0x%0h", what, data, expected));
  endfunction

  task automatic test_settle_reset();
    int unsigned data[$];

    reset_and_read(0, '{"WAKE_THRESHOLD", "WAKE_THRESHOLD", "GEOMETRY"}, data);
    check_sample(data[0], 0, "WAKE_THRESHOLD sampled at edge 1 after reset");
    check_sample(data[1], SpecThresholdReset, "WAKE_THRESHOLD sampled at edge 3 after reset");
    check_sample(data[2], SpecGeometryReset, "GEOMETRY sampled at edge 5 after reset");

    reset_and_read(1, '{"WAKE_THRESHOLD", "WAKE_THRESHOLD"}, data);
    check_sample(data[0], SpecThresholdEarly, "WAKE_THRESHOLD sampled at edge 2 after reset");
    check_sample(data[1], SpecThresholdReset, "WAKE_THRESHOLD sampled at edge 4 after reset");

    reset_and_read(2, '{"WAKE_THRESHOLD"}, data);
    check_sample(data[0], SpecThresholdReset, "WAKE_THRESHOLD sampled at edge 3 after reset");

    reset_and_read(0, '{"GEOMETRY", "GEOMETRY", "IRQ_STATUS"}, data);
    check_sample(data[0], SpecGeometryReset, "GEOMETRY sampled at edge 1 after reset");
    check_sample(data[1], SpecGeometryReset, "GEOMETRY sampled at edge 3 after reset");
    check_sample(data[2], 0, "IRQ_STATUS sampled at edge 5 after reset");

    reset_and_read(1, '{"GEOMETRY", "ERR_INFO"}, data);
    check_sample(data[0], SpecGeometryReset, "GEOMETRY sampled at edge 2 after reset");
    check_sample(data[1], 0, "ERR_INFO sampled at edge 4 after reset");

    // Nothing moves later, and the settling raised no configuration error
    idle(8);
    expect_read(hdr("PDL_REG_WAKE_THRESHOLD"), SpecThresholdReset, "WAKE_THRESHOLD after reset");
    expect_read(hdr("PDL_REG_GEOMETRY"), SpecGeometryReset, "GEOMETRY after reset");
    expect_read(hdr("PDL_REG_IRQ_STATUS"), 0, "no interrupt status after reset");
    expect_read(hdr("PDL_REG_ERR_INFO"), 0, "no error record after reset");
  endtask

  // TEST SEQUENCE
  initial begin
    max_width  = LargeBuild ? hdr("PDL_LARGE_MAX_WIDTH") : hdr("PDL_SMALL_MAX_WIDTH");
    max_height = LargeBuild ? hdr("PDL_LARGE_MAX_HEIGHT") : hdr("PDL_SMALL_MAX_HEIGHT");
    max_depth  = LargeBuild ? hdr("PDL_LARGE_MAX_BIT_DEPTH") : hdr("PDL_SMALL_MAX_BIT_DEPTH");
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      chain_len[slot] = (ChainW + 1)'($urandom_range(0, ChainLen));
      chain_cur[slot] = ChainW'($urandom);
      next_page[slot] = (PageW + 1)'($urandom);
      for (int unsigned entry = 0; entry < ChainLen; entry++) begin
        chain_bank[slot][entry] = BankW'($urandom);
      end
    end
    wake_threshold = 16'($urandom);

    idle(3);
    check(pready === 1'b0, "PREADY low in reset");
    reset_then_access();
    $display("build %s", LargeBuild ? "large" : "small");
    test_header_against_package();
    test_reset_values();
    test_address_map();
    test_read_write_fields();
    test_geometry();
    test_lifecycle();
    test_watermark(0, max_height);
    test_watermark(2, max_height - 8);
    test_watermark(1, 200);
    test_counters();
    test_interrupts();
    test_reset_mid_release();

    load_spec();
    test_header_against_spec();
    test_settle_reset();
    test_header_over_apb();
    test_settle_wake();
    test_settle_geometry();
    test_threshold_formula();

    if (errors == 0) begin
      $display("PASS tb_pdl_regs %0d checks", checks);
    end else begin
      $fatal(1, "FAIL tb_pdl_regs %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
