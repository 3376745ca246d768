module pdl_pack_tb;
  import pdl_pkg::*;
  import pdl_ref_pkg::*;
  import pdl_pack_tb_pkg::*;

  parameter bit Large = 0;
  localparam pdl_cfg_t Cfg = Large ? CfgLarge : CfgSmall;
  localparam int unsigned NumCtx = Cfg.NumCtx;
  localparam int unsigned BankPages = Cfg.BankWords / PageWords;

  typedef struct {
    pdl_irq_e    code;
    int unsigned slot;
    int unsigned ctx;
    bit          commit;
    int unsigned plane;
    int unsigned x;
    int unsigned y;
    bit          optional;  // may be reported, after a release of its slot
    bit          any_code;
  } expected_error_t;

  typedef struct {
    int unsigned slot;
    int unsigned ctx;
    int unsigned chain;
    int unsigned page;
    bit          known;
    longint      due;
  } take_entry_t;

  typedef struct {
    int unsigned  ctx;
    int unsigned  bank;
    int unsigned  addr;
    logic [127:0] data;
    longint       due;
  } write_entry_t;

  typedef struct {
    pdl_wr_beat_t beat;
    longint       cycle;
  } recent_beat_t;

  // CLOCK AND DUT
  logic clk = 0;
  logic rst_ni = 0;
  always #5 clk = ~clk;

  pdl_geom_t                                    geom;
  logic      [NumSlots-1:0]                     slot_alloc;
  logic      [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank;
  logic                                         in_valid;
  logic                                         in_ready;
  pdl_cblk_t                                    in_blk;
  logic                                         take_valid;
  logic                                         take_ready;
  pdl_take_req_t                                take_req;
  logic                                         take_rsp_valid;
  pdl_take_rsp_t                                take_rsp;
  logic      [1:0]                              wr_valid;
  logic                                         wr_ready;
  pdl_bwr_t  [1:0]                              wr;
  logic      [NumCtx-1:0]                       ctx_wr_pending;
  logic      [NumCtx-1:0]                       commit_pending;
  logic                                         commit_valid;
  logic      [SlotW-1:0]                        commit_slot;
  logic      [RowW-1:0]                         commit_row;
  logic      [SlotW-1:0]                        row_query_slot;
  logic      [RowW-1:0]                         row_query_row;
  logic                                         row_query_committed;
  logic                                         err_valid;
  pdl_err_t                                     err;
  logic      [NumSlots-1:0]                     slot_idle;

  logic      [NumSlots-1:0][255:0]              committed_bits;

  assign row_query_committed = committed_bits[row_query_slot][row_query_row];

  pdl_pack #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .geom_i               (geom),
      .slot_alloc_i         (slot_alloc),
      .chain_bank_i         (chain_bank),
      .in_valid_i           (in_valid),
      .in_ready_o           (in_ready),
      .in_blk_i             (in_blk),
      .take_valid_o         (take_valid),
      .take_ready_i         (take_ready),
      .take_req_o           (take_req),
      .take_rsp_valid_i     (take_rsp_valid),
      .take_rsp_i           (take_rsp),
      .wr_valid_o           (wr_valid),
      .wr_ready_i           (wr_ready),
      .wr_o                 (wr),
      .ctx_wr_pending_i     (ctx_wr_pending),
      .commit_pending_o     (commit_pending),
      .commit_valid_o       (commit_valid),
      .commit_slot_o        (commit_slot),
      .commit_row_o         (commit_row),
      .row_query_slot_o     (row_query_slot),
      .row_query_row_o      (row_query_row),
      .row_query_committed_i(row_query_committed),
      .err_valid_o          (err_valid),
      .err_o                (err),
      .slot_idle_o          (slot_idle)
  );

  // TESTBENCH STATE
  pdl_ref_model model;
  pack_stimulus stim;

  pdl_wr_beat_t    ordered_queue[$];
  pdl_wr_beat_t    ctx_queue    [NumCtx][$];
  pdl_wr_beat_t    presented;
  expected_error_t expected_errors[$];
  take_entry_t     expected_takes[$];
  take_entry_t     take_history[$];
  take_entry_t     take_responses[$];
  write_entry_t    write_queue[$];
  recent_beat_t    recent_beats[NumSlots][$];
  bit              expected_commits[longint unsigned];
  logic [127:0]    memory[NumSlots][longint unsigned];

  bit          slot_live    [NumSlots];  // ALLOCATED as driven on slot_alloc
  bit          slot_released[NumSlots];  // released, banks not yet back
  int          bank_slot    [32];        // -1 when free
  int unsigned bank_chain   [32];
  bit          chain_known  [NumSlots][ChainLen];
  bit          alloc_request[NumSlots];
  bit          release_request[NumSlots];

  // Knobs, in percent or cycles
  int unsigned gap_percent = 0;
  int unsigned wr_ready_percent = 100;
  int unsigned take_ready_percent = 100;
  int unsigned take_delay_min = 0;
  int unsigned take_delay_max = 0;
  int unsigned issue_delay_max = 0;

  longint      cycle = 0;
  longint      last_progress = 0;
  longint      max_cycles = 3_000_000;
  int unsigned failures = 0;
  int unsigned checks = 0;
  int unsigned beats_sent = 0;
  int unsigned words_checked = 0;
  int unsigned commits_seen = 0;
  int unsigned errors_seen = 0;
  int unsigned cancels_sent = 0;
  bit          verbose = 0;
  int unsigned reset_cycles = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 30) $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  function automatic longint unsigned word_key(int unsigned chain, int unsigned addr);
    return (longint'(chain) << 32) | longint'(addr);
  endfunction

  function automatic pdl_geom_t make_geom(int unsigned ctu, int unsigned width,
                                          int unsigned height, bit bd10);
    pdl_geom_t g;
    int unsigned cols, rows, groups;
    cols = (width + ctu - 1) / ctu;
    rows = (height + ctu - 1) / ctu;
    groups = (ctu / 16) * (ctu / 16);
    g = '0;
    g.ctu_size = ctu == 16 ? Ctu16 : ctu == 32 ? Ctu32 : Ctu64;
    g.bd10 = bd10;
    g.width = PelW'(width);
    g.height = PelW'(height);
    g.width_ctus = 8'(cols);
    g.height_ctus = RowW'(rows);
    g.groups_per_ctu = 5'(groups);
    g.row_words = 10'(cols * groups + 1);
    g.table_words = TableWordW'(rows * (cols * groups + 1));
    g.table_pages = 8'((rows * (cols * groups + 1) + PageWords - 1) / PageWords);
    g.err = width > Cfg.MaxWidth || height > Cfg.MaxHeight || (bd10 && Cfg.MaxBitDepth < 10);
    return g;
  endfunction

  function automatic pdl_cblk_t to_cblk(pdl_wr_beat_t beat);
    pdl_cblk_t blk;
    logic [169:0] bits;
    int unsigned size, r;
    blk = '0;
    blk.commit = beat.commit;
    blk.ctx = beat.ctx;
    blk.slot = beat.slot;
    blk.plane = beat.plane;
    blk.x = beat.x;
    blk.y = beat.y;
    if (!beat.commit) begin
      model.compress(beat.samples, geom.bd10, bits, size, r);
      blk.r = RW'(r);
      blk.size = BlkSizeW'(size);
      blk.bits = bits;
    end
    return blk;
  endfunction

  function automatic int free_bank();
    int candidates[$];
    for (int b = 0; b < int'(Cfg.NumBanks); b++) if (bank_slot[b] < 0) candidates.push_back(b);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit work_pending();
    if (ordered_queue.size() > 0 || in_valid || take_responses.size() > 0) return 1;
    if (write_queue.size() > 0 || expected_commits.size() > 0) return 1;
    for (int c = 0; c < int'(NumCtx); c++) if (ctx_queue[c].size() > 0) return 1;
    return 0;
  endfunction

  // WRITE PORT BEAT ACCEPTED
  function automatic void accept_beat(pdl_wr_beat_t beat);
    pdl_ref_model::beat_result_e result;
    expected_error_t error;
    recent_beat_t recent;
    result = model.write_beat(beat);
    beats_sent++;
    while (model.takes.size() > 0) begin
      take_entry_t entry;
      entry.slot = model.takes[0].slot;
      entry.ctx = model.takes[0].ctx;
      entry.chain = model.takes[0].chain;
      entry.page = model.takes[0].page;
      entry.known = 1;
      entry.due = 0;
      expected_takes.push_back(entry);
      take_history.push_back(entry);
      void'(model.takes.pop_front());
    end
    while (model.commits.size() > 0) begin
      expected_commits[longint'(model.commits[0].slot) * 256 + model.commits[0].row] = 1;
      void'(model.commits.pop_front());
    end
    if (verbose)
      $display("[%0d] beat ctx %0d slot %0d commit %0d plane %0d (%0d,%0d): %s", cycle, beat.ctx,
               beat.slot, beat.commit, beat.plane, beat.x, beat.y, result.name());
    if (result != pdl_ref_model::BeatOk) begin
      error.code = result == pdl_ref_model::BeatSlotErr ? IrqWrSlotErr : IrqWrOrderErr;
      error.slot = beat.slot;
      error.ctx = beat.ctx;
      error.commit = beat.commit;
      error.plane = beat.plane;
      error.x = beat.x;
      error.y = beat.y;
      error.optional = 0;
      error.any_code = 0;
      expected_errors.push_back(error);
    end else begin
      recent.beat = beat;
      recent.cycle = cycle;
      recent_beats[beat.slot].push_back(recent);
      if (recent_beats[beat.slot].size() > 64) void'(recent_beats[beat.slot].pop_front());
    end
  endfunction

  // Beats of a released slot that were still inside the block may be
  // reported as slot errors, and its waiting errors may change code.
  function automatic void release_now(int unsigned slot);
    expected_error_t error;
    model.release_slot(slot);
    slot_live[slot] = 0;
    slot_released[slot] = 1;
    foreach (expected_errors[i]) begin
      if (expected_errors[i].slot == slot) begin
        expected_errors[i].optional = 1;
        expected_errors[i].any_code = 1;
      end
    end
    foreach (recent_beats[slot][i]) begin
      error.code = IrqWrSlotErr;
      error.slot = slot;
      error.ctx = recent_beats[slot][i].beat.ctx;
      error.commit = recent_beats[slot][i].beat.commit;
      error.plane = recent_beats[slot][i].beat.plane;
      error.x = recent_beats[slot][i].beat.x;
      error.y = recent_beats[slot][i].beat.y;
      error.optional = 1;
      error.any_code = 0;
      expected_errors.push_back(error);
    end
    recent_beats[slot].delete();
    for (int i = expected_takes.size() - 1; i >= 0; i--)
      if (expected_takes[i].slot == slot) expected_takes.delete(i);
    begin
      longint unsigned keys[$];
      foreach (expected_commits[key]) if (key / 256 == slot) keys.push_back(key);
      foreach (keys[i]) expected_commits.delete(keys[i]);
    end
    for (int c = 0; c < int'(NumCtx); c++)
      if (stim.row_open[c] && stim.row_slot[c] == slot) stim.row_open[c] = 0;
  endfunction

  // Exact matches of required reports first, so that a loose optional entry
  // (a commit, or any code after a release) never takes another's report
  function automatic void match_error(pdl_err_t seen);
    int found = -1;
    expected_error_t e;
    for (int pass = 0; pass < 3 && found < 0; pass++) begin
      foreach (expected_errors[i]) begin
        e = expected_errors[i];
        if (e.slot != seen.slot || e.ctx != seen.source) continue;
        if (pass == 0 && e.optional) continue;
        if (pass < 2 && (e.code != seen.code || e.plane != seen.plane || e.x != seen.x ||
                         e.y != seen.y))
          continue;
        if (pass == 2 && !e.any_code && e.code != seen.code) continue;
        if (pass == 2 && !e.commit && (e.plane != seen.plane || e.x != seen.x || e.y != seen.y))
          continue;
        found = i;
        break;
      end
    end
    if (found >= 0) expected_errors.delete(found);
    check(found >= 0, $sformatf("unexpected error report %s slot %0d ctx %0d plane %0d (%0d,%0d)",
                                seen.code.name(), seen.slot, seen.source, seen.plane, seen.x,
                                seen.y));
    if (verbose)
      $display("[%0d] error report %s slot %0d ctx %0d plane %0d (%0d,%0d)", cycle,
               seen.code.name(), seen.slot, seen.source, seen.plane, seen.x, seen.y);
  endfunction

  // CLOCKED RESPONDERS
  always @(posedge clk) begin
    take_entry_t     take_entry;
    take_entry_t     take_expected;
    pdl_take_rsp_t   response;
    write_entry_t    write_entry;
    int              bank;
    int unsigned     slot;
    int unsigned     chain;
    longint unsigned key;
    int unsigned     chains[$];
    int unsigned     addrs[$];
    int unsigned     busy[$];
    bit              pending;
    logic [31:0]     bank_busy;
    if (!rst_ni) begin
      if (reset_cycles++ > 0)
        check(!take_valid && wr_valid == 0 && !commit_valid && !err_valid,
              "take, write, commit or error valid during reset");
      slot_alloc <= '0;
      chain_bank <= '0;
      committed_bits <= '0;
      in_valid <= 0;
      take_ready <= 0;
      take_rsp_valid <= 0;
      take_rsp <= '0;
      wr_ready <= 0;
      ctx_wr_pending <= '0;
    end else begin
      cycle++;
      reset_cycles = 0;
      if (cycle > max_cycles) $fatal(1, "watchdog: cycle limit %0d reached", max_cycles);
      if (work_pending() && cycle - last_progress > 20000)
        $fatal(1, "watchdog: no progress for 20000 cycles");

      // Write port
      if (in_valid && in_ready) begin
        accept_beat(presented);
        last_progress = cycle;
      end

      // Page take requests
      if (take_valid && take_ready) begin
        last_progress = cycle;
        take_entry.slot = take_req.slot;
        take_entry.ctx = take_req.ctx;
        take_entry.chain = 0;
        take_entry.page = 0;
        take_entry.known = 0;
        take_entry.due = cycle + 1 + take_delay_min + $urandom_range(take_delay_max);
        if (slot_live[take_req.slot]) begin
          if (expected_takes.size() == 0) begin
            check(0, $sformatf("page take slot %0d ctx %0d not expected", take_req.slot,
                               take_req.ctx));
          end else begin
            take_expected = expected_takes.pop_front();
            check(take_expected.slot == take_req.slot && take_expected.ctx == take_req.ctx,
                  $sformatf("page take slot %0d ctx %0d, expected slot %0d ctx %0d",
                            take_req.slot, take_req.ctx, take_expected.slot, take_expected.ctx));
            take_entry.chain = take_expected.chain;
            take_entry.page = take_expected.page;
            take_entry.known = 1;
          end
        end else begin
          check(slot_released[take_req.slot],
                $sformatf("page take for slot %0d never allocated", take_req.slot));
        end
        if (take_responses.size() > 0 && take_responses[$].due >= take_entry.due)
          take_entry.due = take_responses[$].due + 1;
        take_responses.push_back(take_entry);
      end

      // Page take responses, in order
      take_rsp_valid <= 0;
      if (take_responses.size() > 0 && (take_responses[0].due <= cycle ||
                                        !slot_live[take_responses[0].slot])) begin
        take_entry = take_responses.pop_front();
        response = '0;
        if (!slot_live[take_entry.slot] || !take_entry.known) begin
          response.cancel = 1;
          cancels_sent++;
        end else begin
          if (!chain_known[take_entry.slot][take_entry.chain]) begin
            bank = free_bank();
            if (bank < 0) $fatal(1, "testbench out of banks");
            bank_slot[bank] = take_entry.slot;
            bank_chain[bank] = take_entry.chain;
            chain_known[take_entry.slot][take_entry.chain] = 1;
            chain_bank[take_entry.slot][take_entry.chain] <= BankW'(bank);
            response.bank = BankW'(bank);
          end else begin
            response.bank = chain_bank[take_entry.slot][take_entry.chain];
          end
          response.chain = ChainW'(take_entry.chain);
          response.page = PageW'(take_entry.page);
        end
        take_rsp_valid <= 1;
        take_rsp <= response;
      end

      // Bank write lanes
      if (wr_ready && wr_valid != 0) begin
        last_progress = cycle;
        for (int lane = 0; lane < 2; lane++) begin
          if (wr_valid[lane]) begin
            write_entry.ctx = wr[lane].ctx;
            write_entry.bank = wr[lane].bank;
            write_entry.addr = wr[lane].addr;
            write_entry.data = wr[lane].data;
            write_entry.due = cycle + $urandom_range(issue_delay_max);
            write_queue.push_back(write_entry);
          end
        end
      end

      // Writes issue one per bank per clock, oldest first. A context with a
      // commit pending has its writes issued within a few clocks.
      bank_busy = '0;
      for (int i = 0; i < write_queue.size(); i++) begin
        if (write_queue[i].ctx < NumCtx && commit_pending[write_queue[i].ctx] &&
            write_queue[i].due > cycle + 3)
          write_queue[i].due = cycle + 1 + $urandom_range(2);
      end
      for (int i = 0; i < write_queue.size(); i++) begin
        write_entry = write_queue[i];
        if (write_entry.bank < 32 && bank_busy[write_entry.bank]) continue;
        if (write_entry.bank < 32) bank_busy[write_entry.bank] = 1;
        if (write_entry.due > cycle) continue;
        write_queue.delete(i);
        i--;
        check(write_entry.bank < Cfg.NumBanks && bank_slot[write_entry.bank] >= 0,
              $sformatf("write to bank %0d, which no slot owns", write_entry.bank));
        check(write_entry.addr < Cfg.BankWords,
              $sformatf("write address %0d beyond the bank", write_entry.addr));
        if (write_entry.bank < Cfg.NumBanks && bank_slot[write_entry.bank] >= 0) begin
          slot = bank_slot[write_entry.bank];
          chain = bank_chain[write_entry.bank];
          key = word_key(chain, write_entry.addr);
          if (slot_live[slot]) begin
            words_checked++;
            check(!memory[slot].exists(key), $sformatf(
                  "slot %0d chain %0d word %0d written twice", slot, chain, write_entry.addr));
            check(model.has_word(slot, chain, write_entry.addr), $sformatf(
                  "slot %0d chain %0d word %0d written, not in the model", slot, chain,
                  write_entry.addr));
            check(model.get_word(slot, chain, write_entry.addr) == write_entry.data, $sformatf(
                  "slot %0d chain %0d word %0d: %h, model %h", slot, chain, write_entry.addr,
                  write_entry.data, model.get_word(slot, chain, write_entry.addr)));
            memory[slot][key] = write_entry.data;
          end
        end
      end
      for (int c = 0; c < int'(NumCtx); c++) begin
        pending = 0;
        foreach (write_queue[i]) if (write_queue[i].ctx == c) pending = 1;
        ctx_wr_pending[c] <= pending;
      end

      // Row commits
      if (commit_valid) begin
        key = longint'(commit_slot) * 256 + commit_row;
        last_progress = cycle;
        commits_seen++;
        if (!slot_live[commit_slot]) begin
          check(slot_released[commit_slot], $sformatf("commit for free slot %0d", commit_slot));
        end else if (!expected_commits.exists(key)) begin
          check(0, $sformatf("commit slot %0d row %0d not expected", commit_slot, commit_row));
        end else begin
          expected_commits.delete(key);
          model.row_words(commit_slot, commit_row, chains, addrs);
          check(chains.size() > 0, "committed row has no words in the model");
          foreach (chains[i]) begin
            key = word_key(chains[i], addrs[i]);
            check(memory[commit_slot].exists(key) &&
                  memory[commit_slot][key] == model.get_word(commit_slot, chains[i], addrs[i]),
                  $sformatf("slot %0d row %0d committed before chain %0d word %0d was issued",
                            commit_slot, commit_row, chains[i], addrs[i]));
          end
          committed_bits[commit_slot][commit_row] <= 1;
        end
      end

      // Error reports
      if (err_valid) begin
        errors_seen++;
        last_progress = cycle;
        match_error(err);
      end

      // Slot commands from the test
      for (int s = 0; s < NumSlots; s++) begin
        if (release_request[s]) begin
          release_request[s] = 0;
          release_now(s);
          slot_alloc[s] <= 0;
          committed_bits[s] <= '0;
        end
        if (alloc_request[s]) begin
          bank = free_bank();
          alloc_request[s] = 0;
          if (bank < 0) $fatal(1, "testbench out of banks");
          model.allocate(s);
          slot_live[s] = 1;
          slot_released[s] = 0;
          foreach (chain_known[s][c]) chain_known[s][c] = 0;
          chain_known[s][0] = 1;
          bank_slot[bank] = s;
          bank_chain[bank] = 0;
          chain_bank[s][0] <= BankW'(bank);
          slot_alloc[s] <= 1;
          committed_bits[s] <= '0;
        end
      end

      // Next beat
      if (!in_valid || in_ready) begin
        in_valid <= 0;
        if (ordered_queue.size() > 0 && !chance(gap_percent)) begin
          presented = ordered_queue.pop_front();
          in_valid <= 1;
          in_blk <= to_cblk(presented);
        end else if (ordered_queue.size() == 0 && !chance(gap_percent)) begin
          busy.delete();
          for (int c = 0; c < int'(NumCtx); c++) if (ctx_queue[c].size() > 0) busy.push_back(c);
          if (busy.size() > 0) begin
            presented = ctx_queue[busy[$urandom_range(busy.size() - 1)]].pop_front();
            in_valid <= 1;
            in_blk <= to_cblk(presented);
          end
        end
      end
      take_ready <= chance(take_ready_percent);
      wr_ready <= chance(wr_ready_percent) && write_queue.size() < 32;
    end
  end

  // TEST STEPS
  task automatic clocks(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
    rst_ni = 0;
    model.set_geometry(ctu, width, height, bd10);
    geom = make_geom(ctu, width, height, bd10);
    check(geom.table_pages == model.table_pages(), "table pages of the geometry");
    for (int c = 0; c < int'(NumCtx); c++) begin
      model.clear_context(c);
      stim.row_open[c] = 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (model.allocated[s]) model.release_slot(s);
      memory[s].delete();
      recent_beats[s].delete();
      slot_live[s] = 0;
      slot_released[s] = 0;
      alloc_request[s] = 0;
      release_request[s] = 0;
    end
    for (int b = 0; b < 32; b++) bank_slot[b] = -1;
    clocks(5);
    rst_ni = 1;
    clocks(2);
  endtask

  task automatic allocate(int unsigned slot);
    alloc_request[slot] = 1;
    clocks(1);
  endtask

  task automatic release_slot(int unsigned slot);
    release_request[slot] = 1;
    clocks(1);
  endtask

  // Waits for the slot's work to leave the block, then returns its banks
  task automatic await_slot_idle(int unsigned slot);
    longint start = cycle;
    bit busy;
    do begin
      clocks(1);
      busy = !slot_idle[slot];
      foreach (write_queue[i]) if (bank_slot[write_queue[i].bank] == int'(slot)) busy = 1;
      foreach (take_responses[i]) if (take_responses[i].slot == slot) busy = 1;
      if (cycle - start > 5000) $fatal(1, "watchdog: slot %0d never idle after release", slot);
    end while (busy);
    for (int b = 0; b < 32; b++) if (bank_slot[b] == int'(slot)) bank_slot[b] = -1;
    slot_released[slot] = 0;
    memory[slot].delete();
  endtask

  task automatic wait_sent();
    bit busy;
    do begin
      clocks(1);
      busy = ordered_queue.size() > 0 || in_valid;
      for (int c = 0; c < int'(NumCtx); c++) if (ctx_queue[c].size() > 0) busy = 1;
    end while (busy);
  endtask

  task automatic drain();
    wait_sent();
    while (work_pending()) clocks(1);
    clocks(20);
  endtask

  function automatic void send(pdl_wr_beat_t beat, bit ordered);
    if (ordered) ordered_queue.push_back(beat);
    else ctx_queue[beat.ctx].push_back(beat);
  endfunction

  // Up to count real blocks of the context's open row
  function automatic void blocks(int unsigned ctx, int unsigned count, bit ordered,
                                 int r = -1);
    repeat (count) begin
      if (!stim.row_open[ctx]) return;
      if (stim.row_done(ctx)) return;
      send(stim.block(ctx, r < 0 ? stim.random_r() : r), ordered);
    end
  endfunction

  function automatic void finish_row(int unsigned ctx, bit ordered);
    while (stim.row_open[ctx] && !stim.row_done(ctx)) send(stim.block(ctx, stim.random_r()), ordered);
    if (stim.row_open[ctx]) send(stim.commit(ctx), ordered);
  endfunction

  function automatic void whole_row(int unsigned ctx, int unsigned slot, int unsigned row,
                                    bit ordered);
    stim.open_row(ctx, slot, row);
    finish_row(ctx, ordered);
  endfunction

  // Sends blocks so that the context's next real block starts at page bit
  // start, then that block with R target_r. The model must be up to date
  // with the context, so every earlier beat has to be accepted first.
  task automatic steer(int unsigned ctx, int unsigned start, int unsigned target_r);
    int unsigned position, reals, filler_bits, target, index;
    int unsigned rs[$];
    wait_sent();
    position = model.stream_position(ctx, stim.row_slot[ctx]);
    target = (start + PageBits - position) % PageBits;
    index = stim.next_real(ctx);
    for (int n = 0; n < 4000; n++) begin
      if (index >= model.row_blocks()) break;
      stim.count_to(ctx, index, reals, filler_bits);
      if (reals == n && model.plan_r(n, filler_bits, target, rs)) begin
        foreach (rs[i]) send(stim.block(ctx, rs[i]), 1);
        send(stim.block(ctx, target_r), 1);
        return;
      end
      // Next real position
      index++;
      while (index < model.row_blocks()) begin
        int unsigned plane, x, y;
        if (model.position(stim.row_index[ctx], index, plane, x, y)) break;
        index++;
      end
    end
    check(0, $sformatf("no steering to page bit %0d for ctx %0d", start, ctx));
  endtask

  // DIRECTED TESTS

  // Straddles in one row of a 1920x1080 picture with CTU 64. Each pair is
  // the block's R and the bits it places in the old page.
  task automatic test_straddle();
    int unsigned cases[$][2];
    int unsigned depth;
    reset_dut(64, 1920, 1080, Large);
    depth = model.bit_depth;
    allocate(0);
    stim.open_row(0, 0, 0);
    if (depth == 8) cases = '{'{8, 8}, '{8, 128}, '{1, 8}, '{1, 16}, '{8, 136}, '{0, 8}, '{8, 120}};
    else cases = '{'{10, 2}, '{10, 42}, '{10, 168}, '{1, 24}, '{0, 2}, '{0, 10}, '{10, 170},
                   '{10, 128}};
    foreach (cases[i]) begin
      steer(0, PageBits - cases[i][1], cases[i][0]);
      blocks(0, 3, 1);
    end
    finish_row(0, 1);
    drain();
  endtask

  // Two 170-bit (or 136-bit) blocks each completing two words, back to back
  task automatic test_back_to_back();
    reset_dut(32, 640, 128, Large);
    stim.content = ContentFull;
    allocate(1);
    allocate(2);
    whole_row(0, 1, 0, 1);
    whole_row(0, 2, 1, 1);
    whole_row(1, 1, 1, 1);
    whole_row(0, 1, 2, 1);
    drain();
  endtask

  // The last block of a row splits over a page end, in a picture of CTU 16
  // and width 16, so a row is 24 blocks. With shared set, another context
  // of the picture takes the next page just before the split, so the new
  // page is not the next logical page and the trailer must point into it.
  task automatic test_row_end(bit shared);
    int unsigned row, remaining, head, rs[$], checked_rows[$];
    logic [15:0][9:0] samples;
    reset_dut(16, 16, 1024, Large);
    allocate(3);
    head = model.bit_depth == 8 ? 8 : 10;
    row = 0;
    for (int round = 1; round <= 3; round++) begin
      forever begin
        wait_sent();
        remaining = PageBits - model.stream_position(0, 3);
        if (remaining >= 400 && remaining <= 3100 && remaining != PageBits) break;
        if (row + 5 >= model.height_ctus) $fatal(1, "row_end ran out of rows");
        stim.open_row(0, 3, row);
        // Full rows can tile a page exactly, so they stop well before its end
        if (remaining >= 6000) begin
          stim.content = ContentFull;
          finish_row(0, 1);
        end else begin
          int unsigned leave;
          for (leave = 1500; !model.plan_r(24, 0, remaining - leave, rs); leave += 2)
            if (leave > remaining) $fatal(1, "no plan for a filling row");
          foreach (rs[i]) send(stim.block(0, rs[i]), 1);
          send(stim.commit(0), 1);
        end
        row++;
      end
      if (shared) begin
        stim.open_row(round, 3, model.height_ctus - round);
        send(stim.block(round, stim.random_r()), 1);
      end
      stim.open_row(0, 3, row);
      check(model.plan_r(23, 0, remaining - head, rs), "no plan for a split last block");
      foreach (rs[i]) send(stim.block(0, rs[i]), 1);
      send(stim.block(0, model.bit_depth), 1);
      send(stim.commit(0), 1);
      checked_rows.push_back(row);
      if (shared) begin
        finish_row(round, 1);
        checked_rows.push_back(model.height_ctus - round);
      end
      row++;
      head += 16;
    end
    drain();

    // Read back through the successor rule
    foreach (checked_rows[i]) begin
      for (int index = 0; index < 24; index++) begin
        int unsigned plane, x, y;
        void'(model.position(checked_rows[i], index, plane, x, y));
        check(model.read_block(3, plane, x, y, samples) &&
              samples == model.last_written(3, plane, x, y),
              $sformatf("row %0d block %0d reads back wrong", checked_rows[i], index));
      end
    end
  endtask

  // A straddle from the last page of the first bank into the next chain bank
  task automatic test_new_bank();
    int unsigned row, reals, filler_bits;
    reset_dut(64, 1920, 1080, Large);
    allocate(4);
    stim.content = ContentFull;
    row = 0;
    stim.open_row(0, 4, row);
    forever begin
      wait_sent();
      if (model.page_chain[0] != 0) break;
      if (model.page_number[0] == BankPages - 1 && model.page_bit[0] < PageBits - 4000) break;
      stim.count_to(0, model.row_blocks(), reals, filler_bits);
      if (reals < 400) begin
        finish_row(0, 1);
        row++;
        stim.open_row(0, 4, row);
      end
      blocks(0, model.page_number[0] >= BankPages - 2 ? 4 : 150, 1);
    end
    check(model.page_chain[0] == 0 && model.page_number[0] == BankPages - 1,
          "did not stop in the last page of the bank");
    steer(0, PageBits - (model.bit_depth == 8 ? 8 : 2), model.bit_depth);
    blocks(0, 50, 1);
    wait_sent();
    check(model.page_chain[0] == 1 && model.page_number[0] == 0, "straddle did not reach chain 1");
    finish_row(0, 1);
    drain();
  endtask

  // One context alternates between two pictures, another shares one of them
  task automatic test_alternate();
    reset_dut(16, 64, 64, Large);
    allocate(5);
    allocate(6);
    for (int row = 0; row < 4; row++) begin
      whole_row(0, row % 2 ? 6 : 5, row, 1);
      whole_row(0, row % 2 ? 5 : 6, row, 1);
    end
    drain();
    reset_dut(32, 96, 64, Large);
    allocate(5);
    allocate(6);
    stim.open_row(0, 5, 0);
    stim.open_row(1, 6, 0);
    while (stim.row_open[0] || stim.row_open[1]) begin
      for (int c = 0; c < 2; c++) begin
        if (stim.row_open[c] && !stim.row_done(c)) blocks(c, 1 + $urandom_range(5), 1);
        else if (stim.row_open[c]) send(stim.commit(c), 1);
      end
    end
    whole_row(1, 5, 1, 1);
    whole_row(0, 6, 1, 1);
    drain();
  endtask

  // Context 0's Cr block ends a page exactly and fillers follow it. Context
  // 1's row start in the same picture needs a page before context 0 goes on.
  // In the bottom CTU row of 1920x1080 with CTU 64, unit 10 of the first CTU
  // has luma blocks 8 to 15, Cb 18 and 19 and Cr 22 and 23 below the picture.
  task automatic test_filler_race();
    int unsigned cr_index, reals, filler_bits, position, history_mark, rs[$];
    reset_dut(64, 1920, 1080, Large);
    allocate(7);
    stim.open_row(0, 7, 16);
    send(stim.block(0, stim.random_r()), 1);
    wait_sent();
    cr_index = 10 * GroupBlocks + 21;
    stim.count_to(0, cr_index + 1, reals, filler_bits);
    position = model.stream_position(0, 7);
    // At 10 bits a row cannot end a block on a page end here, so the Cr block
    // ends 4 bits short and the first filler is split instead.
    check(model.plan_r(reals, filler_bits, PageBits - position - (model.bit_depth == 10 ? 4 : 0),
                       rs), "no plan for the Cr block");
    foreach (rs[i]) send(stim.block(0, rs[i]), 1);
    check(stim.next_index[0] == cr_index + 1, "Cr block is not the steered one");
    wait_sent();
    history_mark = take_history.size();
    stim.open_row(1, 7, 0);
    send(stim.block(1, stim.random_r()), 1);
    blocks(0, 5, 1);
    blocks(1, 5, 1);
    wait_sent();
    // The filler's take comes before context 1's, on the next page
    check(history_mark >= 1 && take_history.size() > history_mark &&
          take_history[history_mark-1].ctx == 0 && take_history[history_mark].ctx == 1 &&
          take_history[history_mark].page == take_history[history_mark-1].page + 1,
          "filler and row start takes are not in the expected order");
    check(model.page_bit[0] > 0 && model.page_bit[0] < PageBits, "context 0 is not on a new page");
    finish_row(0, 1);
    finish_row(1, 1);
    drain();
  endtask

  // Order and slot errors between good beats
  task automatic test_errors();
    pdl_wr_beat_t beat, saved;
    reset_dut(16, 64, 48, Large);
    allocate(8);
    stim.open_row(0, 8, 0);
    blocks(0, 3, 1);
    saved = stim.block(0, 2);
    beat = saved;
    beat.x += 1;
    send(beat, 1);  // wrong position
    beat = saved;
    beat.slot = 9;
    send(beat, 1);  // free slot
    send(stim.commit(0), 1);  // early commit
    stim.row_open[0] = 1;
    send(saved, 1);
    beat = saved;
    send(beat, 1);  // repeated position
    blocks(0, 10, 1);
    beat = stim.commit(0);
    beat.y = 1;
    send(beat, 1);  // commit of another row
    stim.row_open[0] = 1;
    finish_row(0, 1);
    whole_row(1, 8, 1, 1);
    drain();

    // Committed row, block without a row start, commit without a row
    stim.open_row(0, 8, 0);
    send(stim.block(0, 3), 1);
    stim.open_row(0, 8, 2);
    void'(stim.block(0, 1));
    send(stim.block(0, 1), 1);
    send(stim.commit(0), 1);
    beat = '0;
    beat.commit = 1;
    beat.ctx = 2;
    beat.slot = 9;
    send(beat, 1);  // commit for a free slot
    beat = '0;
    beat.ctx = 2;
    beat.slot = 8;
    beat.y = 4;
    send(beat, 1);  // row start off the CTU grid
    beat.y = 12;
    send(beat, 1);  // row start below the picture
    whole_row(2, 8, 2, 1);
    drain();
    check(expected_errors.size() == 0, "error reports missing");
  endtask

  // A context commits two rows back to back. The words of the second row keep
  // the first commit from being reported, so the row starts that follow meet
  // one committed row that is reported late and one that is not reported yet.
  task automatic test_restart();
    gap_percent = 0;
    wr_ready_percent = 100;
    take_ready_percent = 100;
    take_delay_max = 0;
    issue_delay_max = 0;
    reset_dut(16, 256, 64, Large);
    allocate(6);
    stim.content = ContentFull;
    whole_row(0, 6, 0, 1);
    whole_row(0, 6, 1, 1);
    stim.open_row(1, 6, 0);
    send(stim.block(1, 2), 1);
    stim.open_row(2, 6, 1);
    send(stim.block(2, 2), 1);
    stim.content = ContentMixed;
    whole_row(1, 6, 2, 1);
    whole_row(2, 6, 3, 1);
    drain();
    check(expected_errors.size() == 0, "error reports missing");
    check(model.watermark(6) == 4, $sformatf("slot 6 watermark %0d of 4", model.watermark(6)));
  endtask

  // RANDOM TESTS

  // Up to NumCtx contexts in two or three pictures, random gaps and
  // backpressure, with a few bad beats mixed in
  task automatic test_random(bit with_release);
    int unsigned ctus[3] = '{16, 32, 64};
    int unsigned ctu, width, height, rows, slots[$], contexts;
    int unsigned todo[$];
    reset_dut(ctus[$urandom_range(2)], 8 * (2 + $urandom_range(38)), 8 * (2 + $urandom_range(22)),
              Large && $urandom_range(1));
    ctu = model.ctu_size;
    width = model.width;
    height = model.height;
    rows = model.height_ctus;
    contexts = 2 + $urandom_range(NumCtx - 2);
    gap_percent = $urandom_range(30);
    wr_ready_percent = 40 + $urandom_range(60);
    take_ready_percent = 30 + $urandom_range(70);
    take_delay_max = $urandom_range(40);
    issue_delay_max = $urandom_range(30);
    $display("random: ctu %0d %0dx%0d %0d-bit, %0d contexts, gap %0d%%, wr_ready %0d%%",
             ctu, width, height, model.bit_depth, contexts, gap_percent, wr_ready_percent);
    slots = '{2, 11, 14};
    foreach (slots[i]) allocate(slots[i]);
    foreach (slots[i]) for (int r = 0; r < int'(rows); r++) todo.push_back(slots[i] * 256 + r);
    todo.shuffle();

    for (int round = 0; todo.size() > 0 || round < 3; round++) begin
      for (int c = 0; c < int'(contexts); c++) begin
        if (!stim.row_open[c] && todo.size() > 0) begin
          int unsigned job = todo.pop_front();
          if (!slot_live[job / 256]) continue;
          stim.content = content_e'($urandom_range(2));
          whole_row(c, job / 256, job % 256, 0);
          // Bad beats never start a row, so every planned row stays free
          // for the context it is given to.
          if (!with_release && chance(20)) begin
            pdl_wr_beat_t beat;
            beat = '0;
            beat.ctx = 3'(c);
            beat.slot = 4'(slots[$urandom_range(2)]);
            beat.plane = pdl_plane_e'($urandom_range(2));
            beat.x = 10'(1 + $urandom_range(7));
            beat.y = 10'($urandom_range(8));
            beat.commit = chance(30);
            ctx_queue[c].insert($urandom_range(ctx_queue[c].size()), beat);
          end
        end
      end
      // Beats of slot 11 still queued after the release are slot errors.
      // The slot is allocated again only once none is left.
      if (with_release && round == 4) begin
        clocks($urandom_range(200));
        release_slot(11);
        wait_sent();
        await_slot_idle(11);
        for (int i = todo.size() - 1; i >= 0; i--) if (todo[i] / 256 == 11) todo.delete(i);
        allocate(11);
        for (int r = 0; r < int'(rows); r++) todo.push_back(11 * 256 + r);
      end
      if (round % 4 == 3) wait_sent();
    end
    drain();
    foreach (slots[i]) check(model.watermark(slots[i]) == rows,
                             $sformatf("slot %0d watermark %0d of %0d", slots[i],
                                       model.watermark(slots[i]), rows));
  endtask

  // Reset in mid-traffic drops everything in the block. A beat is presented
  // in the first clock after reset for a slot that is not allocated.
  task automatic test_reset();
    reset_dut(32, 256, 128, Large);
    allocate(2);
    allocate(3);
    stim.content = ContentFull;
    whole_row(0, 2, 0, 0);
    whole_row(1, 3, 0, 0);
    whole_row(2, 2, 1, 0);
    clocks(200 + $urandom_range(800));

    rst_ni = 0;
    ordered_queue.delete();
    for (int c = 0; c < int'(NumCtx); c++) ctx_queue[c].delete();
    expected_errors.delete();
    expected_takes.delete();
    expected_commits.delete();
    take_responses.delete();
    write_queue.delete();
    for (int c = 0; c < int'(NumCtx); c++) begin
      model.clear_context(c);
      stim.row_open[c] = 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (model.allocated[s]) model.release_slot(s);
      slot_live[s] = 0;
      slot_released[s] = 0;
      memory[s].delete();
      recent_beats[s].delete();
    end
    for (int b = 0; b < 32; b++) bank_slot[b] = -1;
    clocks(3 + $urandom_range(5));
    stim.open_row(0, 2, 0);
    send(stim.block(0, 3), 1);
    rst_ni = 1;
    wait_sent();
    allocate(2);
    allocate(3);
    whole_row(0, 2, 0, 0);
    whole_row(1, 3, 0, 0);
    whole_row(2, 2, 1, 0);
    whole_row(3, 3, 1, 0);
    drain();
    check(model.watermark(2) == 2 && model.watermark(3) == 2, "rows after reset not committed");
  endtask

  // Two whole 1920x1080 pictures, every context writing rows of both, so
  // that chains grow to several banks with contexts sharing them
  task automatic test_picture();
    int unsigned ctus[3] = '{16, 32, 64};
    int unsigned todo[$];
    reset_dut(ctus[$urandom_range(2)], 1920, 1080, Large);
    gap_percent = 5;
    wr_ready_percent = 90;
    take_ready_percent = 80;
    take_delay_max = 8;
    issue_delay_max = 8;
    max_cycles = 8_000_000;
    allocate(0);
    allocate(15);
    for (int r = 0; r < int'(model.height_ctus); r++) begin
      todo.push_back(r);
      todo.push_back(15 * 256 + r);
    end
    todo.shuffle();
    while (todo.size() > 0) begin
      for (int c = 0; c < int'(NumCtx) && todo.size() > 0; c++) begin
        if (!stim.row_open[c]) begin
          int unsigned job = todo.pop_front();
          stim.content = chance(70) ? ContentFull : ContentMixed;
          whole_row(c, job / 256, job % 256, 0);
        end
      end
      wait_sent();
    end
    drain();
    $display("picture: ctu %0d, chains %0d and %0d banks", model.ctu_size,
             model.chain_len_used(0), model.chain_len_used(15));
    check(model.watermark(0) == model.height_ctus && model.watermark(15) == model.height_ctus,
          "pictures not complete");
  endtask

  // A release while a page take of the slot waits, answered with cancel
  task automatic test_cancel();
    reset_dut(32, 256, 128, Large);
    allocate(12);
    allocate(13);
    take_delay_min = 400;
    take_delay_max = 0;
    stim.content = ContentFull;
    stim.open_row(0, 12, 0);
    stim.open_row(1, 13, 0);
    blocks(0, 40, 1);
    blocks(1, 40, 1);
    clocks(150);
    release_slot(12);
    take_delay_min = 0;
    take_delay_max = 10;
    wait_sent();
    await_slot_idle(12);
    check(cancels_sent > 0, "no take was cancelled");
    finish_row(1, 1);
    whole_row(0, 13, 1, 1);
    allocate(12);
    whole_row(0, 12, 0, 1);
    drain();
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "straddle";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    model = new(bank_offset_bits(Cfg), bank_pages(Cfg), NumCtx);
    stim = new(model);
    gap_percent = $urandom_range(20);
    wr_ready_percent = 50 + $urandom_range(50);
    take_ready_percent = 50 + $urandom_range(50);
    take_delay_max = $urandom_range(12);
    issue_delay_max = $urandom_range(16);

    case (test)
      "straddle": test_straddle();
      "back_to_back": begin
        gap_percent = 0;
        wr_ready_percent = 100;
        take_ready_percent = 100;
        take_delay_max = 0;
        test_back_to_back();
      end
      "row_end": test_row_end(0);
      "row_end_shared": test_row_end(1);
      "new_bank": test_new_bank();
      "alternate": test_alternate();
      "filler_race": begin
        gap_percent = 0;
        test_filler_race();
      end
      "errors": test_errors();
      "restart": test_restart();
      "random": test_random(0);
      "release": test_random(1);
      "cancel": test_cancel();
      "reset": test_reset();
      "picture": test_picture();
      default: $fatal(1, "unknown test %s", test);
    endcase

    check(expected_takes.size() == 0, $sformatf("%0d page takes never made", expected_takes.size()));
    check(expected_commits.size() == 0, $sformatf("%0d commits never reported",
                                                  expected_commits.size()));
    foreach (expected_errors[i]) check(expected_errors[i].optional, $sformatf(
        "error %s slot %0d ctx %0d commit %0d plane %0d (%0d,%0d) never reported",
        expected_errors[i].code.name(), expected_errors[i].slot, expected_errors[i].ctx,
        expected_errors[i].commit, expected_errors[i].plane, expected_errors[i].x,
        expected_errors[i].y));
    check(beats_sent > 0 && words_checked > 0, "no traffic");
    $display("pdl_pack_tb %s seed %0d: %0d beats, %0d words, %0d commits, %0d errors, %0d cycles",
             test, seed, beats_sent, words_checked, commits_seen, errors_seen, cycle);
    $display("pdl_pack_tb %s seed %0d: %0d checks, %0d failures", test, seed, checks, failures);
    if (failures != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
