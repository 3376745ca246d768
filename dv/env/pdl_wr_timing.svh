// Clock edges of write beats and bank events, for the write bounds of the
// interface specification. Edge n is the n-th rising clock edge, taken from
// the simulation time, so threads that wake on one falling edge agree on it.
class pdl_wr_timing;
  virtual pdl_sys_if  sys;
  virtual pdl_wr_if   wr_vif;
  virtual pdl_bank_if bank_vif;
  int unsigned        num_banks;

  // BEATS AND WRITES
  longint unsigned accept_edges[$];  // in acceptance order, one per beat
  longint unsigned write_edge  [longint unsigned];  // first write of bank and address
  longint unsigned on_edge     [];  // latest clock a bank turned on, 0 before that
  bit              on_before   [];

  // READ OCCUPANCY OF ONE BANK
  int              read_bank = -1;
  longint unsigned read_start;
  bit              read_busy   [$];  // one entry per edge from read_start

  function new(virtual pdl_sys_if sys, virtual pdl_wr_if wr_vif, virtual pdl_bank_if bank_vif,
               int unsigned num_banks);
    this.sys = sys;
    this.wr_vif = wr_vif;
    this.bank_vif = bank_vif;
    this.num_banks = num_banks;
    on_edge = new[num_banks];
    on_before = new[num_banks];
    foreach (on_edge[b]) begin
      on_edge[b] = 0;
      on_before[b] = 0;
    end
  endfunction

  // Last rising edge at or before now; the clock rises at 1.5 ns and every 3 ns
  static function longint unsigned edge_now();
    return longint'($floor(($realtime - 1.5) / 3.0));
  endfunction

  static function longint unsigned key(int unsigned bank, int unsigned addr);
    return (longint'(bank) << 32) | longint'(addr);
  endfunction

  task run();
    forever begin
      @(negedge sys.clk_i);
      step();
    end
  endtask

  function void step();
    pdl_bank_req_t request;
    longint unsigned now = edge_now();
    bit on;
    if (!sys.rst_n_q) return;
    if (wr_vif.fire_q) accept_edges.push_back(now);
    for (int b = 0; b < int'(num_banks); b++) begin
      request = bank_vif.req_q[b];
      on = bank_vif.pwr_req_q[b] && bank_vif.pwr_ack_q[b];
      if (on && !on_before[b]) on_edge[b] = now;
      on_before[b] = on;
      if (request.en && request.we && !write_edge.exists(key(b, int'(request.addr))))
        write_edge[key(b, int'(request.addr))] = now;
      if (b == read_bank) read_busy.push_back(request.en && !request.we);
    end
  endfunction

  function void watch_reads(int unsigned bank);
    read_bank = bank;
    read_start = edge_now() + 1;
    read_busy.delete();
  endfunction

  // Clocks of the watched bank that issued a read, over edges first to last
  function longint unsigned reads_between(longint unsigned first, longint unsigned last);
    longint unsigned count = 0;
    for (longint unsigned e = first; e <= last; e++)
      if (e >= read_start && e - read_start < read_busy.size() && read_busy[e-read_start]) count++;
    return count;
  endfunction

  function bit written(int unsigned bank, int unsigned addr, output longint unsigned at);
    at = 0;
    if (!write_edge.exists(key(bank, addr))) return 0;
    at = write_edge[key(bank, addr)];
    return 1;
  endfunction
endclass
