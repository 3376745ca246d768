// Block reads against the model's read order. Each pipe's stream is rebuilt from its ports,
// block k of the pipe on its port k mod (NumPorts / 2), and must be the reads of its jobs in
// command order: L0 on pipe 0 and L1 on pipe 1 for a bi command, and the whole of a uni
// command on the one pipe whose stream matches it.
class pdl_mc_read_checker;
  typedef struct {
    bit          bi;
    int          pipe;  // uni only: -1 until a pipe's stream matches it
    pdl_rd_req_t reads[2][$];  // by list for bi, in reads[0] for uni
  } entry_t;

  virtual pdl_mc_port_if vif;
  pdl_mc_ref_model       model;
  int unsigned           pipe_ports;

  entry_t          commands[$];
  longint unsigned base = 0;  // command number of commands[0]
  longint unsigned next_cmd[2];  // next command each pipe may serve
  pdl_rd_req_t     port_log[8][$];
  longint unsigned taken[2];  // blocks of each pipe's stream checked

  bit              failed = 0;
  longint unsigned blocks_checked = 0;

  function new(virtual pdl_mc_port_if vif, pdl_mc_ref_model model);
    this.vif = vif;
    this.model = model;
    pipe_ports = NumPorts / 2;
    restart();
  endfunction

  function void restart();
    commands.delete();
    base = 0;
    foreach (next_cmd[p]) begin
      next_cmd[p] = 0;
      taken[p] = 0;
    end
    foreach (port_log[p]) port_log[p].delete();
  endfunction

  function void command(pdl_mc_cmd_t cmd, int unsigned width, int unsigned height,
                        int unsigned depth);
    entry_t entry;
    entry.bi = cmd.list[0].pred && cmd.list[1].pred;
    entry.pipe = -1;
    if (entry.bi) begin
      model.expect_reads(cmd, 0, width, height, depth, entry.reads[0]);
      model.expect_reads(cmd, 1, width, height, depth, entry.reads[1]);
    end else begin
      model.expect_reads(cmd, cmd.list[1].pred, width, height, depth, entry.reads[0]);
    end
    commands.push_back(entry);
  endfunction

  // The k-th block of a pipe's stream, if its port has taken it
  function bit stream_at(int unsigned pipe, longint unsigned k, output pdl_rd_req_t request);
    int unsigned port = pipe * pipe_ports + int'(k % pipe_ports);
    longint unsigned index = k / pipe_ports;
    if (index >= port_log[port].size()) return 0;
    request = port_log[port][index];
    return 1;
  endfunction

  // 1: whole match, 0: still matching but not all taken, -1: mismatch at position at
  function int compare(int unsigned pipe, ref pdl_rd_req_t reads[$], output int at);
    pdl_rd_req_t request;
    foreach (reads[i]) begin
      at = i;
      if (!stream_at(pipe, taken[pipe] + i, request)) return 0;
      if (request != reads[i]) return -1;
    end
    return 1;
  endfunction

  function string request_text(pdl_rd_req_t request);
    return $sformatf("slot %0d plane %0d x %0d y %0d", request.slot, request.plane, request.x,
                     request.y);
  endfunction

  function void report(int unsigned pipe, longint unsigned number, ref pdl_rd_req_t reads[$],
                       input int at);
    pdl_rd_req_t request;
    void'(stream_at(pipe, taken[pipe] + at, request));
    pdl_mc_log::error($sformatf(
                      "pipe %0d block %0d (read %0d of command %0d): %s requested, model reads %s",
                      pipe, taken[pipe] + at, at, number, request_text(request),
                      request_text(reads[at])));
    failed = 1;
  endfunction

  // PER CLOCK
  function void step();
    for (int p = 0; p < int'(NumPorts); p++)
      if (vif.rst_n_q && vif.req_valid_q[p] && vif.req_ready_q[p]) port_log[p].push_back(vif.req_q[p]);
    if (failed) return;
    for (int pipe = 0; pipe < 2; pipe++) advance(pipe);
    retire();
  endfunction

  function void advance(int unsigned pipe);
    int result, at;
    forever begin
      longint unsigned number = next_cmd[pipe];
      longint unsigned slot_index;
      if (number < base || number - base >= commands.size()) return;
      slot_index = number - base;
      if (commands[slot_index].bi) begin
        result = compare(pipe, commands[slot_index].reads[pipe], at);
        if (result < 0) begin
          report(pipe, number, commands[slot_index].reads[pipe], at);
          return;
        end
        if (result == 0) return;
        consume(pipe, commands[slot_index].reads[pipe].size());
        continue;
      end
      if (commands[slot_index].pipe == 1 - int'(pipe) || commands[slot_index].reads[0].size() == 0) begin
        next_cmd[pipe]++;
        continue;
      end
      result = compare(pipe, commands[slot_index].reads[0], at);
      if (result < 0) begin
        if (commands[slot_index].pipe == int'(pipe)) begin
          report(pipe, number, commands[slot_index].reads[0], at);
          return;
        end
        commands[slot_index].pipe = 1 - int'(pipe);
        next_cmd[pipe]++;
        continue;
      end
      if (result == 0) return;
      commands[slot_index].pipe = pipe;
      consume(pipe, commands[slot_index].reads[0].size());
    end
  endfunction

  function void consume(int unsigned pipe, int unsigned blocks);
    taken[pipe] += blocks;
    blocks_checked += blocks;
    next_cmd[pipe]++;
  endfunction

  // Commands both pipes have passed
  function void retire();
    while (commands.size() != 0 && next_cmd[0] > base && next_cmd[1] > base) begin
      void'(commands.pop_front());
      base++;
    end
  endfunction

  // Every read of every command made, and no other
  function void final_check();
    pdl_rd_req_t request;
    if (failed) return;
    for (int pipe = 0; pipe < 2; pipe++) begin
      advance(pipe);
      if (stream_at(pipe, taken[pipe], request))
        pdl_mc_log::error($sformatf("pipe %0d: block %0d (%s) requested beyond the model's reads",
                                    pipe, taken[pipe], request_text(request)));
    end
    retire();
    foreach (commands[i])
      if (commands[i].reads[0].size() != 0 || commands[i].reads[1].size() != 0) begin
        pdl_mc_log::error($sformatf("command %0d: reads not all made (pipe 0 at %0d, pipe 1 at %0d)",
                                    base + i, next_cmd[0], next_cmd[1]));
        break;
      end
  endfunction
endclass
