typedef class pdl_scoreboard;

class pdl_row_job;
  int unsigned slot;
  int unsigned row;
  pdl_geometry geometry;
  pdl_picture  picture;

  function new(int unsigned slot, int unsigned row, pdl_geometry geometry, pdl_picture picture);
    this.slot = slot;
    this.row = row;
    this.geometry = geometry;
    this.picture = picture;
  endfunction
endclass

class pdl_wr_driver;
  virtual pdl_wr_if vif;
  pdl_scoreboard    scoreboard;
  int unsigned      num_ctx;

  // STREAMS
  pdl_row_job  jobs       [][$];
  pdl_row_job  current    [];
  int unsigned positions  [][$];

  // TRAFFIC SHAPE
  int unsigned gap_percent = 10;  // chance of idle clocks before a beat
  int unsigned gap_max = 4;
  int unsigned switch_percent = 50;  // chance of moving to another context per beat
  int unsigned active_ctx;
  bit          abort = 0;  // set to drop the beat on the port and every queued job

  // MONITORS
  longint unsigned accepted = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned idle_cycles = 0;

  function new(virtual pdl_wr_if vif, int unsigned num_ctx);
    this.vif = vif;
    this.num_ctx = num_ctx;
    jobs = new[num_ctx];
    current = new[num_ctx];
    positions = new[num_ctx];
    for (int c = 0; c < int'(num_ctx); c++) current[c] = null;
    active_ctx = 0;
  endfunction

  function void idle();
    vif.valid = 0;
    vif.beat = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function void add_job(int unsigned ctx, pdl_row_job job);
    jobs[ctx].push_back(job);
  endfunction

  function bit context_busy(int unsigned ctx);
    return current[ctx] != null || jobs[ctx].size() > 0;
  endfunction

  function bit busy();
    for (int c = 0; c < int'(num_ctx); c++) if (context_busy(c)) return 1;
    return 0;
  endfunction

  // Next beat of a context's row stream, a commit after the last block
  function pdl_wr_beat_t next_beat(int unsigned ctx);
    pdl_wr_beat_t beat;
    int unsigned packed_position;
    if (current[ctx] == null) begin
      current[ctx] = jobs[ctx].pop_front();
      current[ctx].geometry.row_positions(current[ctx].row, positions[ctx]);
    end
    beat = '0;
    beat.ctx = CtxW'(ctx);
    beat.slot = SlotW'(current[ctx].slot);
    if (positions[ctx].size() == 0) begin
      beat.commit = 1;
      beat.y = BlkYW'(current[ctx].row);
      beat.plane = pdl_plane_e'($urandom_range(2, 0));
      beat.x = BlkXW'($urandom);
      beat.samples = {$urandom, $urandom, $urandom, $urandom, $urandom};
      current[ctx] = null;
      return beat;
    end
    packed_position = positions[ctx].pop_front();
    beat.plane = pdl_plane_e'(packed_position >> 20);
    beat.x = BlkXW'((packed_position >> 10) & 10'h3FF);
    beat.y = BlkYW'(packed_position & 10'h3FF);
    beat.samples = current[ctx].picture.block(beat.plane, beat.x, beat.y);
    return beat;
  endfunction

  // Presents a beat from a falling edge and returns on the falling edge after
  // it was accepted, so that a following beat goes out back to back
  task send(pdl_wr_beat_t beat, int expected);
    vif.valid = 1;
    vif.beat = beat;
    do begin
      @(negedge vif.clk_i);
      if (vif.stall_q) stall_cycles++;
      if (abort && !vif.fire_q) begin
        idle();
        return;
      end
    end while (!vif.fire_q);
    accepted++;
    scoreboard.beat_accepted(beat, expected);
    idle();
  endtask

  // Forgets every row in progress, as a reset of the block does
  function void flush();
    for (int c = 0; c < int'(num_ctx); c++) begin
      jobs[c].delete();
      current[c] = null;
      positions[c].delete();
    end
    accepted = 0;
  endfunction

  task gap(int unsigned cycles);
    repeat (cycles) begin
      @(negedge vif.clk_i);
      idle_cycles++;
    end
  endtask

  function int unsigned pick_context();
    int unsigned candidates[$];
    if (context_busy(active_ctx) && $urandom_range(99, 0) >= switch_percent) return active_ctx;
    for (int c = 0; c < int'(num_ctx); c++) if (context_busy(c)) candidates.push_back(c);
    active_ctx = candidates[$urandom_range(candidates.size() - 1, 0)];
    return active_ctx;
  endfunction

  // Runs every queued row job, contexts interleaved beat by beat
  task run();
    while (busy() && !abort) begin
      if ($urandom_range(99, 0) < gap_percent) gap($urandom_range(gap_max, 1));
      send(next_beat(pick_context()), pdl_ref_model::BeatOk);
    end
  endtask
endclass
