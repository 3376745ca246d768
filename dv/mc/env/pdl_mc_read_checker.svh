class pdl_mc_read_checker;
  typedef struct {
    bit          bi;
    pdl_rd_req_t reads[2][$];  // by list for bi, in reads[0] for uni
  } entry_t;

  typedef struct {
    int unsigned     index;
    longint unsigned position[2];
    bit              second;  // pipe 1 already tried for this uni command
  } choice_t;

  virtual pdl_mc_port_if vif;
  pdl_mc_ref_model       model;
  int unsigned           pipe_ports;

  entry_t      commands[$];
  pdl_rd_req_t port_log[8][$];
  pdl_rd_req_t stream[2][$];
  int unsigned next_port[2];  // port of each pipe's next block, counted since reset
  bit          broken = 0;  // a failure leaves the striping unknown until the next reset

  longint unsigned blocks_checked = 0;
  longint unsigned commands_checked = 0;

  function new(virtual pdl_mc_port_if vif, pdl_mc_ref_model model);
    this.vif = vif;
    this.model = model;
    pipe_ports = NumPorts / 2;
  endfunction

  // At reset
  function void restart();
    clear();
    next_port = '{0, 0};
    broken = 0;
  endfunction

  function void clear();
    commands.delete();
    foreach (port_log[p]) port_log[p].delete();
  endfunction

  function void command(pdl_mc_cmd_t cmd, int unsigned width, int unsigned height,
                        int unsigned depth);
    entry_t entry;
    entry.bi = cmd.list[0].pred && cmd.list[1].pred;
    if (entry.bi) begin
      model.expect_reads(cmd, 0, width, height, depth, entry.reads[0]);
      model.expect_reads(cmd, 1, width, height, depth, entry.reads[1]);
    end else begin
      model.expect_reads(cmd, cmd.list[1].pred, width, height, depth, entry.reads[0]);
    end
    if (entry.reads[0].size() != 0 || entry.reads[1].size() != 0) commands.push_back(entry);
  endfunction

  function void step();
    for (int p = 0; p < int'(NumPorts); p++)
      if (vif.rst_n_q && vif.req_valid_q[p] && vif.req_ready_q[p]) port_log[p].push_back(vif.req_q[p]);
  endfunction

  function string request_text(pdl_rd_req_t request);
    return $sformatf("slot %0d plane %0d x %0d y %0d", request.slot, request.plane, request.x,
                     request.y);
  endfunction

  // STREAMS
  // Block k of a pipe must be on port k mod pipe_ports, so a port holding more than its
  // share breaks the striping.
  function bit build_streams();
    bit ok = 1;
    for (int pipe = 0; pipe < 2; pipe++) begin
      longint unsigned k = 0, total = 0;
      int unsigned cursor[8] = '{default: 0};
      stream[pipe].delete();
      for (int port = 0; port < int'(pipe_ports); port++)
        total += port_log[pipe * pipe_ports + port].size();
      forever begin
        int unsigned port = pipe * pipe_ports + (next_port[pipe] + int'(k % pipe_ports)) % pipe_ports;
        if (cursor[port] >= port_log[port].size()) break;
        stream[pipe].push_back(port_log[port][cursor[port]]);
        cursor[port]++;
        k++;
      end
      if (k != total) begin
        string counts = "";
        for (int port = 0; port < int'(pipe_ports); port++)
          counts = {counts, $sformatf(" %0d", port_log[pipe * pipe_ports + port].size())};
        pdl_mc_log::error($sformatf(
                          "pipe %0d: %0d blocks requested but only %0d follow the port striping (by port:%s)",
                          pipe, total, k, counts));
        for (int port = 0; port < int'(pipe_ports); port++)
          for (int i = cursor[pipe * pipe_ports + port];
               i < port_log[pipe * pipe_ports + port].size() && i < cursor[pipe * pipe_ports + port] + 3;
               i++)
            pdl_mc_log::info($sformatf("  port %0d request %0d: %s", pipe * pipe_ports + port, i,
                                       request_text(port_log[pipe * pipe_ports + port][i])));
        ok = 0;
      end
    end
    return ok;
  endfunction

  function bit fits(int unsigned pipe, longint unsigned position, ref pdl_rd_req_t reads[$]);
    if (position + reads.size() > stream[pipe].size()) return 0;
    foreach (reads[i]) if (stream[pipe][position+i] != reads[i]) return 0;
    return 1;
  endfunction

  // SEARCH
  // The engine picks the pipe of a uni command, and commands with identical reads make the
  // first match ambiguous, so the check runs with the engine drained and searches for a
  // placement that explains both streams. A failed state is kept by command and pipe 0
  // position, which together fix the pipe 1 position.
  function void resolve();
    choice_t stack[$];
    bit dead[string];
    int unsigned index = 0, deepest = 0;
    longint unsigned position[2] = '{0, 0}, deepest_position[2] = '{0, 0};
    bit failed;
    if (broken || !build_streams()) begin
      broken = 1;
      clear();
      return;
    end
    forever begin
      failed = 0;
      if (index == commands.size()) begin
        if (position[0] == stream[0].size() && position[1] == stream[1].size()) break;
        failed = 1;
      end else if (dead.exists($sformatf("%0d/%0d", index, position[0]))) begin
        failed = 1;
      end else if (commands[index].bi) begin
        if (fits(0, position[0], commands[index].reads[0]) &&
            fits(1, position[1], commands[index].reads[1])) begin
          position[0] += commands[index].reads[0].size();
          position[1] += commands[index].reads[1].size();
          index++;
        end else failed = 1;
      end else begin
        bit on0 = fits(0, position[0], commands[index].reads[0]);
        bit on1 = fits(1, position[1], commands[index].reads[0]);
        if (on0 && on1) stack.push_back('{index, position, 0});
        if (on0) position[0] += commands[index].reads[0].size();
        else if (on1) position[1] += commands[index].reads[0].size();
        else failed = 1;
        if (!failed) index++;
      end
      if (index > deepest) begin
        deepest = index;
        deepest_position = position;
      end
      if (!failed) continue;

      // Back to the last open choice, marking the abandoned states dead
      dead[$sformatf("%0d/%0d", index, position[0])] = 1;
      while (stack.size() != 0 && stack[$].second) begin
        dead[$sformatf("%0d/%0d", stack[$].index, stack[$].position[0])] = 1;
        void'(stack.pop_back());
      end
      if (stack.size() == 0) begin
        report(deepest, deepest_position);
        broken = 1;
        clear();
        return;
      end
      stack[$].second = 1;
      index = stack[$].index;
      position = stack[$].position;
      position[1] += commands[index].reads[0].size();
      index++;
    end
    blocks_checked += stream[0].size() + stream[1].size();
    commands_checked += commands.size();
    for (int pipe = 0; pipe < 2; pipe++)
      next_port[pipe] = (next_port[pipe] + stream[pipe].size()) % pipe_ports;
    clear();
  endfunction

  function void report(int unsigned index, longint unsigned position[2]);
    if (index >= commands.size()) begin
      pdl_mc_log::error($sformatf("block reads: %0d and %0d blocks requested beyond the model's reads",
                                  stream[0].size() - position[0], stream[1].size() - position[1]));
      return;
    end
    pdl_mc_log::error($sformatf(
                      "block reads: command %0d of %0d since the last check (%s, first read %s) fits neither pipe",
                      index, commands.size(), commands[index].bi ? "bi" : "uni",
                      request_text(commands[index].reads[0][0])));
    for (int pipe = 0; pipe < 2; pipe++)
      for (longint unsigned k = position[pipe]; k < position[pipe] + 4 && k < stream[pipe].size(); k++)
        pdl_mc_log::info($sformatf("  pipe %0d block %0d: %s", pipe, k, request_text(stream[pipe][k])));
  endfunction
endclass
