class pdl_mc_out_monitor;
  virtual pdl_mc_tb_if vif;
  pdl_mc_scoreboard    scoreboard;

  // BACK-PRESSURE
  int unsigned     ready_percent = 100;
  longint unsigned hold_until = 0;  // ready stays low up to this clock

  longint unsigned beats = 0;
  longint unsigned held_cycles = 0;
  bit              log_held = 0;
  longint unsigned held_edges[$];  // clocks with a beat held, while log_held is set

  function new(virtual pdl_mc_tb_if vif, pdl_mc_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  function void idle();
    vif.out_ready = 0;
  endfunction

  function void step();
    if (vif.out_fire_q) begin
      beats++;
      scoreboard.beat(vif.out_q);
    end
    if (vif.out_held_q) begin
      held_cycles++;
      if (log_held) held_edges.push_back(vif.edge_q);
    end
    vif.out_ready = pdl_mc_log::cycle >= hold_until && $urandom_range(99) < ready_percent;
  endfunction
endclass
