// Testbench counts of the events that the DUT counters add up, taken from the
// ports on the falling edge. A test zeroes them at the edge where CNT_CTRL
// clears the DUT counters, so both sides start from the same clock.
class pdl_life_monitor;
  virtual pdl_sys_if  sys;
  virtual pdl_wr_if   wr_vif;
  virtual pdl_rd_if   rd_vif;
  virtual pdl_bank_if bank_vif;
  int unsigned        num_ports;
  int unsigned        num_banks;

  // TABLE WORDS
  bit          table_bank[int unsigned];  // first chain bank of a live picture
  int unsigned table_words = 0;  // words below this in a first bank are table words

  // COUNTS SINCE THE LAST CLEAR
  longint unsigned wr_beats;
  longint unsigned rd_requests;
  longint unsigned table_reads;
  longint unsigned data_reads;
  longint unsigned word_writes;
  longint unsigned not_ready[];  // port clocks with a request valid and not taken

  function new(virtual pdl_sys_if sys, virtual pdl_wr_if wr_vif, virtual pdl_rd_if rd_vif,
               virtual pdl_bank_if bank_vif, int unsigned num_ports, int unsigned num_banks);
    this.sys = sys;
    this.wr_vif = wr_vif;
    this.rd_vif = rd_vif;
    this.bank_vif = bank_vif;
    this.num_ports = num_ports;
    this.num_banks = num_banks;
    not_ready = new[num_ports];
    clear();
  endfunction

  function void clear();
    wr_beats = 0;
    rd_requests = 0;
    table_reads = 0;
    data_reads = 0;
    word_writes = 0;
    foreach (not_ready[p]) not_ready[p] = 0;
  endfunction

  function longint unsigned not_ready_total();
    longint unsigned total = 0;
    foreach (not_ready[p]) total += not_ready[p];
    return total;
  endfunction

  task run();
    forever begin
      @(negedge sys.clk_i);
      if (sys.rst_n_q) step();
    end
  endtask

  // What the rising edge before this falling edge transferred
  function void step();
    pdl_bank_req_t request;
    if (wr_vif.fire_q) wr_beats++;
    for (int p = 0; p < int'(num_ports); p++) begin
      if (rd_vif.req_fire_q[p]) rd_requests++;
    end
    for (int b = 0; b < int'(num_banks); b++) begin
      request = bank_vif.req_q[b];
      if (!request.en) continue;
      if (request.we) word_writes++;
      else if (table_bank.exists(b) && int'(request.addr) < int'(table_words)) table_reads++;
      else data_reads++;
    end
  endfunction

  // Sampled half a clock before the edge that decides the transfer, after the
  // drivers have set valid and the ready of the last edge has settled
  task count_not_ready();
    forever begin
      @(negedge sys.clk_i);
      #0.5;
      if (!sys.rst_n || !sys.rst_n_q) continue;
      for (int p = 0; p < int'(num_ports); p++)
        if (rd_vif.req_valid[p] && !rd_vif.req_ready[p]) not_ready[p]++;
    end
  endtask
endclass
