class pdl_pwr_cycle;
  int unsigned     bank;
  longint unsigned request_rise;
  longint unsigned ack_rise;  // 0 until the acknowledge rises
  longint unsigned first_write;  // 0 while unwritten
  longint unsigned request_fall;  // 0 while requested
  longint unsigned ack_fall;
  longint unsigned release_cycle;  // RELEASE command of the owning picture, 0 if none
  int              slot = -1;
endclass

// Power and write-stall monitor on the bank and write ports. It counts
// power-request cycles per bank, keeps every power cycle with its first write
// and the release of its picture, and checks that no bank is used before its
// acknowledge has been seen low since the last reset.
class pdl_pwr_monitor;
  virtual pdl_sys_if  sys;
  virtual pdl_bank_if bank_vif;
  virtual pdl_wr_if   wr_vif;
  int unsigned        num_banks;

  // BANK STATE
  bit              req_before    [];
  bit              ack_before    [];
  bit              ack_low_seen  [];  // since the last reset
  pdl_pwr_cycle    open_cycle    [];
  pdl_pwr_cycle    cycles        [$];

  // ON COUNTS SINCE THE LAST CLEAR
  longint unsigned req_cycles    [];
  longint unsigned req_total = 0;
  longint unsigned ack_total = 0;
  longint unsigned both_total = 0;

  // WRITE STALLS
  longint unsigned stall_cycles = 0;
  longint unsigned stall_run = 0;  // current run of stalled clocks
  longint unsigned wake_stalls = 0;
  longint unsigned long_stalls = 0;  // runs of 1,024 clocks or more
  longint unsigned longest_stall = 0;
  int unsigned     wake_stall_min = 16;  // stalled clocks before an acknowledge that make a wake stall

  int unsigned     early_uses = 0;

  function new(virtual pdl_sys_if sys, virtual pdl_bank_if bank_vif, virtual pdl_wr_if wr_vif,
               int unsigned num_banks);
    this.sys = sys;
    this.bank_vif = bank_vif;
    this.wr_vif = wr_vif;
    this.num_banks = num_banks;
    req_before = new[num_banks];
    ack_before = new[num_banks];
    ack_low_seen = new[num_banks];
    open_cycle = new[num_banks];
    req_cycles = new[num_banks];
    foreach (req_before[b]) begin
      req_before[b] = 0;
      ack_before[b] = 0;
      ack_low_seen[b] = 0;
      open_cycle[b] = null;
      req_cycles[b] = 0;
    end
  endfunction

  task run();
    forever begin
      @(negedge sys.clk_i);
      step();
    end
  endtask

  function void clear_counts();
    foreach (req_cycles[b]) req_cycles[b] = 0;
    req_total = 0;
    ack_total = 0;
    both_total = 0;
  endfunction

  function void clear_stalls();
    stall_cycles = 0;
    stall_run = 0;
    wake_stalls = 0;
    long_stalls = 0;
    longest_stall = 0;
  endfunction

  // Called on the falling edge with what the rising edge sampled
  function void step();
    bit in_reset = !sys.rst_n_q;
    bit req_now, ack_now;
    pdl_bank_req_t request;

    for (int b = 0; b < int'(num_banks); b++) begin
      req_now = bank_vif.pwr_req_q[b];
      ack_now = bank_vif.pwr_ack_q[b];
      request = bank_vif.req_q[b];

      // Acknowledge seen low since reset
      if (in_reset) ack_low_seen[b] = !ack_now;
      else if (!ack_now) ack_low_seen[b] = 1;
      if (!in_reset && req_now && !req_before[b] && !ack_low_seen[b]) begin
        early_uses++;
        pdl_log::error($sformatf("bank %0d: request rose before its acknowledge was seen low after reset", b));
      end
      if (!in_reset && request.en && !ack_low_seen[b]) begin
        early_uses++;
        pdl_log::error($sformatf("bank %0d: access before its acknowledge was seen low after reset", b));
      end

      // On counts
      if (req_now) begin
        req_cycles[b]++;
        req_total++;
      end
      if (ack_now) ack_total++;
      if (req_now && ack_now) both_total++;

      // Power cycles
      if (req_now && !req_before[b]) begin
        open_cycle[b] = new();
        open_cycle[b].bank = b;
        open_cycle[b].request_rise = pdl_log::cycle;
        cycles.push_back(open_cycle[b]);
      end
      if (open_cycle[b] != null) begin
        if (ack_now && !ack_before[b] && open_cycle[b].ack_rise == 0) begin
          open_cycle[b].ack_rise = pdl_log::cycle;
          if (!in_reset && stall_run >= wake_stall_min) wake_stall(b);
        end
        if (request.en && request.we && open_cycle[b].first_write == 0)
          open_cycle[b].first_write = pdl_log::cycle;
        if (!req_now && req_before[b]) open_cycle[b].request_fall = pdl_log::cycle;
        if (!ack_now && ack_before[b] && open_cycle[b].request_fall != 0) begin
          open_cycle[b].ack_fall = pdl_log::cycle;
          open_cycle[b] = null;
        end
      end
      req_before[b] = req_now;
      ack_before[b] = ack_now;
    end

    // Write stalls
    if (!in_reset && wr_vif.stall_q) begin
      stall_cycles++;
      stall_run++;
    end else begin
      if (stall_run >= 1024) long_stalls++;
      if (stall_run > longest_stall) longest_stall = stall_run;
      stall_run = 0;
    end
  endfunction

  // The write port had been held for a while when a bank acknowledged, which
  // is what a page take waiting for a late bank looks like from outside
  function void wake_stall(int unsigned bank);
    wake_stalls++;
    pdl_log::info($sformatf("bank %0d acknowledged with the write port held for %0d clocks",
                            bank, stall_run));
  endfunction

  // The picture's banks end their ideal on-time at its RELEASE command
  function void note_release(int unsigned slot, int unsigned banks[$]);
    foreach (banks[i]) begin
      if (banks[i] >= num_banks || open_cycle[banks[i]] == null) continue;
      open_cycle[banks[i]].slot = slot;
      open_cycle[banks[i]].release_cycle = pdl_log::cycle;
    end
  endfunction

  // Sum over the released power cycles of first write to release
  function longint unsigned ideal_on();
    longint unsigned total = 0;
    foreach (cycles[i])
      if (cycles[i].first_write != 0 && cycles[i].release_cycle > cycles[i].first_write)
        total += cycles[i].release_cycle - cycles[i].first_write;
    return total;
  endfunction

  function int unsigned cycles_without_release();
    int unsigned count = 0;
    foreach (cycles[i]) if (cycles[i].release_cycle == 0) count++;
    return count;
  endfunction

  function bit all_off();
    for (int b = 0; b < int'(num_banks); b++)
      if (bank_vif.pwr_req_q[b] || bank_vif.pwr_ack_q[b]) return 0;
    return 1;
  endfunction
endclass
