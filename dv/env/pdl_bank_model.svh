class pdl_bank_model;
  typedef struct {
    longint unsigned request_rise;
    longint unsigned ack_rise;
    longint unsigned first_write;  // 0 while unwritten
    longint unsigned request_fall;  // 0 while powered
  } power_cycle_t;

  typedef enum int {
    BankOff,
    BankWaking,
    BankOn,
    BankFalling
  } power_e;

  int unsigned index;
  int unsigned words;
  virtual pdl_bank_if vif;

  // STORAGE
  logic [WordBits-1:0] mem        [int unsigned];
  int unsigned         write_count[int unsigned];  // since the last power-up

  // POWER
  power_e      state;
  int unsigned countdown;
  int unsigned wake_max;
  int unsigned wake_min = 0;  // a test sets both for a fixed wake time
  int unsigned fall_max;
  int unsigned fall_min = 0;  // a test sets both to hold a release at its last step
  bit          req_seen;
  bit          ack;

  // READ PIPE
  bit                  stage_valid;
  logic [WordBits-1:0] stage_data;
  bit                  out_real;

  // MONITORS
  longint unsigned on_cycles;  // power request high
  longint unsigned first_write_cycle;
  longint unsigned power_ups;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned writes_total;
  power_cycle_t    power_cycles[$];

  function new(int unsigned index, int unsigned words, virtual pdl_bank_if vif,
               int unsigned wake_max, int unsigned fall_max);
    this.index = index;
    this.words = words;
    this.vif = vif;
    this.wake_max = wake_max;
    this.fall_max = fall_max;
    req_seen = 0;
    stage_valid = 0;
    out_real = 0;
    on_cycles = 0;
    first_write_cycle = 0;
    power_ups = 0;
    reads = 0;
    writes = 0;
    writes_total = 0;

    // A bank may still be powered from before reset, so half of them start
    // with the acknowledge high and lower it a random time later.
    if ($urandom_range(1, 0) == 1) begin
      state = BankFalling;
      ack = 1;
      countdown = $urandom_range(fall_max, 0);
    end else begin
      state = BankOff;
      ack = 0;
    end
  endfunction

  function void power_off();
    mem.delete();
    write_count.delete();
  endfunction

  function logic [WordBits-1:0] noise();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Called once per clock on the falling edge with what the rising edge sampled
  function void step(bit in_reset);
    pdl_bank_req_t request;
    bit req_now, ack_now;
    logic [WordBits-1:0] result;
    bit result_real;

    request = vif.req_q[index];
    req_now = vif.pwr_req_q[index];
    ack_now = vif.pwr_ack_q[index];
    if (req_now) on_cycles++;

    // Four-phase handshake
    if (req_now && !req_seen && ack_now)
      pdl_log::error($sformatf("bank %0d: power request rose with acknowledge high", index));
    if (!req_now && req_seen && !ack_now && !in_reset)
      pdl_log::error($sformatf("bank %0d: power request fell before acknowledge rose", index));

    case (state)
      BankOff: begin
        if (req_now) begin
          state = BankWaking;
          countdown = $urandom_range(wake_max, wake_min);
          power_cycles.push_back('{pdl_log::cycle, 0, 0, 0});
        end
      end
      BankWaking: begin
        if (!req_now) begin
          state = BankOff;
          power_cycles[$].request_fall = pdl_log::cycle;
        end
      end
      BankOn: begin
        if (!req_now) begin
          power_cycles[$].request_fall = pdl_log::cycle;
          state = BankFalling;
          countdown = $urandom_range(fall_max, fall_min);
        end
      end
      default: ;
    endcase

    if (state == BankWaking || state == BankFalling) begin
      if (countdown == 0) begin
        if (state == BankWaking) begin
          state = BankOn;
          ack = 1;
          power_ups++;
          first_write_cycle = 0;
          power_cycles[$].ack_rise = pdl_log::cycle;
        end else begin
          state = BankOff;
          ack = 0;
          power_off();
        end
      end else begin
        countdown--;
      end
    end
    req_seen = req_now;

    // Access
    result_real = 0;
    result = '0;
    if (request.en) begin
      if (!req_now || !ack_now || in_reset)
        pdl_log::error($sformatf("bank %0d: %s at 0x%0h while unpowered (req %0b ack %0b)",
                                 index, request.we ? "write" : "read", request.addr, req_now,
                                 ack_now));
      if (int'(request.addr) >= words)
        pdl_log::error($sformatf("bank %0d: address 0x%0h beyond the bank", index, request.addr));
      if (request.we) begin
        writes++;
        writes_total++;
        if (first_write_cycle == 0) begin
          first_write_cycle = pdl_log::cycle;
          if (power_cycles.size() != 0) power_cycles[$].first_write = pdl_log::cycle;
        end
        mem[int'(request.addr)] = request.wdata;
        if (write_count.exists(int'(request.addr))) write_count[int'(request.addr)]++;
        else write_count[int'(request.addr)] = 1;
      end else begin
        reads++;
        result_real = 1;
        result = mem.exists(int'(request.addr)) ? mem[int'(request.addr)] : noise();
      end
    end

    // Two-clock read return, with noise on the bus when no read is returning
    if (stage_valid) begin
      vif.rdata[index] = stage_data;
      out_real = 1;
    end else if (out_real) begin
      vif.rdata[index] = noise();
      out_real = 0;
    end
    stage_valid = result_real;
    stage_data = result;
    vif.pwr_ack[index] = ack;
  endfunction

  function bit has(int unsigned addr);
    return mem.exists(addr);
  endfunction

  function logic [WordBits-1:0] peek(int unsigned addr);
    return mem.exists(addr) ? mem[addr] : 'x;
  endfunction
endclass
