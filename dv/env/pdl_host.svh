class pdl_slot_view;
  int unsigned state;
  bit          complete;
  int unsigned watermark;
  int unsigned chain_len;
  int unsigned chain_cur;
  int unsigned bank      [ChainLen];
  bit          valid     [ChainLen];
  int unsigned next_page;
endclass

class pdl_host;
  pdl_apb_driver apb;
  int unsigned   num_ctx;

  function new(pdl_apb_driver apb, int unsigned num_ctx);
    this.apb = apb;
    this.num_ctx = num_ctx;
  endfunction

  function logic [ApbAddrW-1:0] slot_reg(int unsigned slot, logic [ApbAddrW-1:0] offset);
    return RegSlotBase + ApbAddrW'(16 * slot) + offset;
  endfunction

  // SEQUENCE CONFIGURATION
  task configure(pdl_geometry geometry, bit expect_err = 0);
    apb.write(RegSeqCfg, {27'b0, geometry.bd10, 2'b0, geometry.ctu_code()}, expect_err);
    apb.write(RegPicSize, {3'b0, 13'(geometry.height), 3'b0, 13'(geometry.width)}, expect_err);
  endtask

  task check_geometry(pdl_geometry geometry, bit cfg_err = 0);
    logic [31:0] value;
    apb.read(RegGeometry, value);
    if (value[7:0] != 8'(geometry.width_ctus) || value[15:8] != 8'(geometry.height_ctus) ||
        value[23:16] != 8'(geometry.table_pages) || value[24] != cfg_err)
      pdl_log::error($sformatf(
                     "GEOMETRY 0x%08h: expected %0d CTUs across, %0d rows, %0d table pages, error %0b",
                     value, geometry.width_ctus, geometry.height_ctus, geometry.table_pages, cfg_err));
  endtask

  // Run-ahead D of the wake threshold: PackOutDepth + StageDepth + PoolDepth words
  static int unsigned run_ahead = 8 + 4 + 16;

  function int unsigned threshold(int unsigned wake_latency, int unsigned fill_rate);
    longint unsigned bits = longint'(wake_latency) * fill_rate + run_ahead * 128;
    return int'((bits + PageBits - 1) / PageBits) + num_ctx + 1;
  endfunction

  task set_power(int unsigned wake_latency, int unsigned fill_rate);
    logic [31:0] value;
    apb.write(RegWakeLatency, wake_latency);
    apb.write(RegFillRate, fill_rate);

    // The threshold is computed in a pipeline whose latency the registers do not state
    repeat (16) @(negedge apb.vif.clk_i);
    apb.read(RegWakeThreshold, value);
    if (value[15:0] != 16'(threshold(wake_latency, fill_rate)))
      pdl_log::error($sformatf("WAKE_THRESHOLD %0d for latency %0d and rate %0d, expected %0d",
                               value[15:0], wake_latency, fill_rate,
                               threshold(wake_latency, fill_rate)));
  endtask

  // PICTURE TABLE
  task allocate(int unsigned slot, bit expect_err = 0);
    apb.write(RegAlloc, slot, expect_err);
  endtask

  task release_slot(int unsigned slot, bit expect_err = 0);
    apb.write(RegRelease, slot, expect_err);
  endtask

  task slot_state(int unsigned slot, output int unsigned state);
    logic [31:0] value;
    apb.read(RegSlotState, value);
    state = (value >> (2 * slot)) & 3;
  endtask

  task read_slot(int unsigned slot, output pdl_slot_view view);
    logic [31:0] info, low, high, page;
    view = new();
    apb.read(slot_reg(slot, RegSlotInfo), info);
    apb.read(slot_reg(slot, RegSlotChainLo), low);
    apb.read(slot_reg(slot, RegSlotChainHi), high);
    apb.read(slot_reg(slot, RegSlotNextPage), page);
    view.state = info[1:0];
    view.complete = info[2];
    view.watermark = info[15:8];
    view.chain_len = info[19:16];
    view.chain_cur = info[26:24];
    for (int e = 0; e < ChainLen; e++) begin
      logic [7:0] entry;
      entry = e < 4 ? low[8*e+:8] : high[8*(e-4)+:8];
      view.bank[e] = entry[4:0];
      view.valid[e] = entry[7];
    end
    view.next_page = page[9:0];
  endtask

  task watermark(int unsigned slot, output int unsigned rows);
    logic [31:0] info;
    apb.read(slot_reg(slot, RegSlotInfo), info);
    rows = info[15:8];
  endtask

  // Polls until the slot is FREE, done stays low after the timeout
  task wait_free(int unsigned slot, int unsigned timeout, output bit done);
    int unsigned state;
    longint unsigned start = pdl_log::cycle;
    done = 0;
    while (pdl_log::cycle - start < timeout) begin
      slot_state(slot, state);
      if (state == SlotFree) begin
        done = 1;
        return;
      end
      repeat (32) @(negedge apb.vif.clk_i);
    end
  endtask

  // INTERRUPTS AND COUNTERS
  task irq_status(output logic [31:0] value);
    apb.read(RegIrqStatus, value);
  endtask

  // Polls until every bit of mask is set in IRQ_STATUS, or the timeout passes
  task wait_irq(logic [31:0] mask, int unsigned timeout, output logic [31:0] value);
    longint unsigned start = pdl_log::cycle;
    do begin
      apb.read(RegIrqStatus, value);
    end while ((value & mask) != mask && pdl_log::cycle - start < timeout);
  endtask

  task clear_irq(logic [31:0] mask);
    apb.write(RegIrqStatus, mask);
  endtask

  task counter(logic [ApbAddrW-1:0] addr, output logic [31:0] value);
    apb.read(addr, value);
  endtask
endclass
