class pdl_mc_cmd_driver;
  virtual pdl_mc_tb_if vif;
  pdl_mc_scoreboard    scoreboard;

  pdl_mc_cmd_t queue[$];
  int unsigned gap_percent = 0;  // chance of an idle clock before a command

  longint unsigned accepted = 0;
  longint unsigned accept_edges[$];  // clocks of the acceptances
  longint unsigned stall_cycles = 0;

  function new(virtual pdl_mc_tb_if vif, pdl_mc_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  function void idle();
    vif.cmd_valid = 0;
    vif.cmd = pdl_mc_cmd_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom, $urandom, $urandom});
  endfunction

  function void push(pdl_mc_cmd_t cmd);
    queue.push_back(cmd);
  endfunction

  // Commands not yet accepted are dropped, as at a reset
  function void flush();
    queue.delete();
    idle();
  endfunction

  function bit busy();
    return queue.size() != 0;
  endfunction

  function void step();
    if (vif.cmd_fire_q && vif.cmd_valid) begin
      accepted++;
      accept_edges.push_back(vif.edge_q);
      scoreboard.command(queue.pop_front());
      vif.cmd_valid = 0;
    end else if (vif.cmd_stall_q) begin
      stall_cycles++;
    end
    if (!vif.cmd_valid && queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
      vif.cmd_valid = 1;
      vif.cmd = queue[0];
    end
  endfunction
endclass
