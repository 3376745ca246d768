class pdl_scoreboard;
  pdl_ref_model  model;
  pdl_bank_model banks[];
  pdl_host       host;
  int unsigned   num_banks;

  // BEAT ACCOUNTING
  longint unsigned beats = 0;
  longint unsigned order_errors = 0;
  longint unsigned slot_errors = 0;
  bit              slot_used[NumSlots];
  bit              first_error_seen = 0;
  bit              record_held = 0;  // ERR_INFO keeps an earlier record after a clear
  logic [31:0]     record_info;
  pdl_wr_beat_t    first_error_beat;
  int unsigned     first_error_code;

  // CHECK TOTALS
  longint unsigned words_checked = 0;
  longint unsigned rows_checked = 0;
  int unsigned     mismatches_shown = 0;

  function new(pdl_ref_model model, pdl_bank_model banks[], pdl_host host);
    this.model = model;
    this.banks = banks;
    this.host = host;
    num_banks = banks.size();
    foreach (slot_used[s]) slot_used[s] = 0;
  endfunction

  // A reset of the block empties it, so the model starts again
  function void restart(pdl_ref_model model);
    this.model = model;
    beats = 0;
    order_errors = 0;
    slot_errors = 0;
    first_error_seen = 0;
    foreach (slot_used[s]) slot_used[s] = 0;
  endfunction

  function string beat_text(pdl_wr_beat_t beat);
    if (beat.commit)
      return $sformatf("commit ctx %0d slot %0d row %0d", beat.ctx, beat.slot, beat.y);
    return $sformatf("block ctx %0d slot %0d plane %0d x %0d y %0d", beat.ctx, beat.slot,
                     beat.plane, beat.x, beat.y);
  endfunction

  // Every accepted beat goes to the model in acceptance order
  function void beat_accepted(pdl_wr_beat_t beat, int expected);
    pdl_ref_model::beat_result_e result, intended;
    result = model.write_beat(beat);
    intended = pdl_ref_model::beat_result_e'(expected);
    beats++;
    slot_used[beat.slot] = 1;
    if (int'(result) != expected)
      pdl_log::error($sformatf("%s: model says %s, test intended %s", beat_text(beat),
                               result.name(), intended.name()));
    if (result == pdl_ref_model::BeatOk) return;
    if (result == pdl_ref_model::BeatOrderErr) order_errors++;
    else slot_errors++;
    if (!first_error_seen) begin
      first_error_seen = 1;
      first_error_beat = beat;
      first_error_code = (result == pdl_ref_model::BeatOrderErr ? IrqWrOrderErr : IrqWrSlotErr) + 1;
    end
  endfunction

  function void mismatch(string text);
    mismatches_shown++;
    if (mismatches_shown <= 12) pdl_log::error(text);
    else pdl_log::errors++;
  endfunction

  // Waits until the watermark register of a slot reaches the model's
  task wait_watermark(int unsigned slot, int unsigned timeout);
    int unsigned rows, expected;
    longint unsigned start = pdl_log::cycle;
    expected = model.watermark(slot);
    forever begin
      host.watermark(slot, rows);
      if (rows > expected) begin
        pdl_log::error($sformatf("slot %0d: watermark %0d beyond the %0d committed leading rows",
                                 slot, rows, expected));
        return;
      end
      if (rows == expected) return;
      if (pdl_log::cycle - start > timeout) begin
        pdl_log::error($sformatf("slot %0d: watermark stuck at %0d, expected %0d after %0d clocks",
                                 slot, rows, expected, timeout));
        return;
      end
      repeat (64) @(negedge host.apb.vif.clk_i);
    end
  endtask

  // Chain, watermark and every stored word of a slot against the model
  task check_slot(int unsigned slot, output pdl_slot_view view);
    int unsigned chains[$], addrs[$];
    int unsigned bank, used;
    logic [WordBits-1:0] expected;

    host.read_slot(slot, view);
    if (view.state != SlotAllocated)
      pdl_log::error($sformatf("slot %0d: state %0d, expected ALLOCATED", slot, view.state));
    if (view.watermark != model.watermark(slot))
      pdl_log::error($sformatf("slot %0d: watermark %0d, model %0d", slot, view.watermark,
                               model.watermark(slot)));
    if (view.complete != (view.watermark == model.height_ctus))
      pdl_log::error($sformatf("slot %0d: complete %0b with watermark %0d of %0d rows", slot,
                               view.complete, view.watermark, model.height_ctus));
    used = model.chain_len_used(slot);
    if (view.chain_len < used || view.chain_len > ChainLen)
      pdl_log::error($sformatf("slot %0d: chain length %0d, model uses %0d banks", slot,
                               view.chain_len, used));
    for (int e = 0; e < ChainLen; e++) begin
      if (view.valid[e] != (e < int'(view.chain_len)))
        pdl_log::error($sformatf("slot %0d: chain entry %0d valid %0b with length %0d", slot, e,
                                 view.valid[e], view.chain_len));
      if (view.valid[e] && view.bank[e] >= num_banks)
        pdl_log::error($sformatf("slot %0d: chain entry %0d names bank %0d", slot, e,
                                 view.bank[e]));
    end
    if (model.chain_overflows != 0)
      pdl_log::error($sformatf("model ran past the last chain bank %0d times",
                               model.chain_overflows));

    // Committed rows, word by word
    for (int unsigned row = 0; row < model.height_ctus; row++) begin
      if (!model.row_committed(slot, row)) continue;
      rows_checked++;
      model.row_words(slot, row, chains, addrs);
      foreach (chains[k]) begin
        words_checked++;
        if (chains[k] >= view.chain_len) begin
          mismatch($sformatf("slot %0d row %0d: word at chain %0d addr 0x%0h beyond the chain",
                             slot, row, chains[k], addrs[k]));
          continue;
        end
        bank = view.bank[chains[k]];
        expected = model.get_word(slot, chains[k], addrs[k]);
        if (!banks[bank].has(addrs[k]))
          mismatch($sformatf("slot %0d row %0d: chain %0d (bank %0d) addr 0x%0h never written",
                             slot, row, chains[k], bank, addrs[k]));
        else if (banks[bank].peek(addrs[k]) !== expected)
          mismatch($sformatf(
                   "slot %0d row %0d: chain %0d (bank %0d) addr 0x%0h is %032h, model %032h",
                   slot, row, chains[k], bank, addrs[k], banks[bank].peek(addrs[k]), expected));
      end
    end

    // Every word the block wrote into the chain must be a model word, once
    for (int e = 0; e < int'(view.chain_len) && e < ChainLen; e++) begin
      bank = view.bank[e];
      if (bank >= num_banks) continue;
      foreach (banks[bank].write_count[addr]) begin
        if (banks[bank].write_count[addr] > 1)
          mismatch($sformatf("slot %0d: bank %0d addr 0x%0h written %0d times", slot, bank, addr,
                             banks[bank].write_count[addr]));
        if (!model.has_word(slot, e, addr))
          mismatch($sformatf("slot %0d: bank %0d (chain %0d) addr 0x%0h written, not in the model",
                             slot, bank, e, addr));
        else if (banks[bank].peek(addr) !== model.get_word(slot, e, addr))
          mismatch($sformatf("slot %0d: bank %0d (chain %0d) addr 0x%0h is %032h, model %032h",
                             slot, bank, e, addr, banks[bank].peek(addr),
                             model.get_word(slot, e, addr)));
      end
    end
  endtask

  // Exclusive ownership over the given slots, and no writes outside them
  function void check_ownership(pdl_slot_view views[int unsigned]);
    int owner[int unsigned];
    foreach (views[slot]) begin
      for (int e = 0; e < int'(views[slot].chain_len) && e < ChainLen; e++) begin
        if (owner.exists(views[slot].bank[e]))
          pdl_log::error($sformatf("bank %0d is in the chains of slots %0d and %0d",
                                   views[slot].bank[e], owner[views[slot].bank[e]], slot));
        else owner[views[slot].bank[e]] = slot;
      end
    end
    for (int b = 0; b < int'(num_banks); b++) begin
      if (!owner.exists(b) && banks[b].write_count.size() != 0)
        pdl_log::error($sformatf("bank %0d holds %0d written words but belongs to no picture", b,
                                 banks[b].write_count.size()));
    end
  endfunction

  // Interrupt status and the first error against the beats the model rejected
  task check_errors(logic [31:0] required, logic [31:0] allowed);
    logic [31:0] status, info, position;
    logic [31:0] expected;
    expected = required;
    if (order_errors != 0) expected[IrqWrOrderErr] = 1;
    if (slot_errors != 0) expected[IrqWrSlotErr] = 1;
    host.irq_status(status);
    if ((status & expected) != expected || (status & ~expected & ~allowed) != 0)
      pdl_log::error($sformatf("IRQ_STATUS 0x%02h, expected 0x%02h (may also have 0x%02h)", status,
                               expected, allowed));
    host.apb.read(RegErrInfo, info);
    host.apb.read(RegErrPos, position);
    if (!first_error_seen && record_held) begin
      if (info != record_info)
        pdl_log::error($sformatf("ERR_INFO 0x%08h, expected the earlier record 0x%08h", info,
                                 record_info));
      return;
    end
    if (!first_error_seen) begin
      if (info[3:0] != 0 && !allowed[info[3:0]-1] && !required[info[3:0]-1])
        pdl_log::error($sformatf("ERR_INFO 0x%08h recorded with no write error expected", info));
      return;
    end
    if (info[3:0] != first_error_code || info[11:8] != first_error_beat.slot ||
        info[18:16] != first_error_beat.ctx)
      pdl_log::error($sformatf("ERR_INFO 0x%08h, expected code %0d slot %0d context %0d (%s)",
                               info, first_error_code, first_error_beat.slot, first_error_beat.ctx,
                               beat_text(first_error_beat)));
    if (!first_error_beat.commit &&
        (info[21:20] != first_error_beat.plane || position[9:0] != first_error_beat.x ||
         position[25:16] != first_error_beat.y))
      pdl_log::error($sformatf("ERR_INFO 0x%08h ERR_POS 0x%08h, expected plane %0d x %0d y %0d",
                               info, position, first_error_beat.plane, first_error_beat.x,
                               first_error_beat.y));
  endtask
endclass
