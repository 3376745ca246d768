class pdl_mc_scoreboard;
  pdl_mc_ref_model    model;
  pdl_mc_read_checker reads;
  pdl_mc_exp_beat_t   expected[$];

  // Geometry and bit depth as the engine holds them
  int unsigned pic_width = Cfg.MaxWidth;
  int unsigned pic_height = Cfg.MaxHeight;
  int unsigned bit_depth = 8;

  // COMMAND TIMING
  longint unsigned accept_cycles[$];  // commands whose first beat has not left
  bit              first_pending = 1;  // the next beat starts a command
  bit              batch_armed = 0;  // the next command starts a measured batch
  longint unsigned batch_start_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned     latency_min = '1;
  int unsigned     latency_max = 0;
  longint unsigned latency_sum = 0;
  longint unsigned latency_count = 0;

  // TOTALS
  longint unsigned commands = 0;
  longint unsigned illegal_commands = 0;
  longint unsigned finished = 0;
  longint unsigned most_unfinished = 0;  // commands taken and not finished, at most
  longint unsigned beats = 0;
  longint unsigned samples_checked = 0;
  longint unsigned luma_samples = 0;  // of the legal commands accepted
  longint unsigned flagged_beats = 0;
  longint unsigned read_error_commands = 0;
  int unsigned     mismatches = 0;

  // REGISTER EXPECTATIONS
  // Kept from the model's beats as they are taken at the output.
  bit          cmd_err = 0;
  bit          read_err = 0;
  bit          fail_valid = 0;
  int unsigned fail_id = 0;
  int unsigned fail_status = 0;

  function new(pdl_mc_ref_model model, pdl_mc_read_checker reads);
    this.model = model;
    this.reads = reads;
  endfunction

  // A reset of the engine empties it
  function void restart();
    expected.delete();
    accept_cycles.delete();
    first_pending = 1;
    cmd_err = 0;
    read_err = 0;
    fail_valid = 0;
  endfunction

  function bit idle();
    return expected.size() == 0;
  endfunction

  function void command(pdl_mc_cmd_t cmd);
    pdl_mc_exp_beat_t beats_of_cmd[$];
    model.expect_beats(cmd, pic_width, pic_height, bit_depth, beats_of_cmd);
    reads.command(cmd, pic_width, pic_height, bit_depth);
    if (beats_of_cmd.size() == 0) begin
      pdl_mc_log::error($sformatf("model gives no beat for command id %0d", cmd.id));
      return;
    end
    if (batch_armed) begin
      batch_armed = 0;
      batch_start_cycle = pdl_mc_log::cycle;
    end
    commands++;
    if (beats_of_cmd[0].status == McIllegal) illegal_commands++;
    else luma_samples += cmd.w * cmd.h;
    foreach (beats_of_cmd[b]) expected.push_back(beats_of_cmd[b]);
    if (commands - finished > most_unfinished) most_unfinished = commands - finished;
    accept_cycles.push_back(pdl_mc_log::cycle);
  endfunction

  function void mismatch(string text);
    mismatches++;
    if (mismatches <= 12) pdl_mc_log::error(text);
    else pdl_mc_log::errors++;
  endfunction

  function void beat(pdl_mc_beat10_t raw);
    pdl_mc_exp_beat_t seen, want;
    int unsigned latency;
    seen = beat_from10(raw);
    beats++;
    last_beat_cycle = pdl_mc_log::cycle;
    if (expected.size() == 0) begin
      mismatch($sformatf("beat with no command outstanding: %s", beat_string(seen)));
      return;
    end
    want = expected.pop_front();
    if (first_pending) begin
      latency = int'(pdl_mc_log::cycle - accept_cycles.pop_front());
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_sum += latency;
      latency_count++;
    end
    first_pending = want.last;
    if (!beats_equal(seen, want))
      mismatch($sformatf("beat %0d\n    seen     %s\n    expected %s", beats, beat_string(seen),
                         beat_string(want)));
    else samples_checked += want.count;
    if (want.err) flagged_beats++;
    if (!want.last) return;

    // Command finished
    finished++;
    if (want.status == McIllegal) cmd_err = 1;
    if (want.status == McReadErr) begin
      read_err = 1;
      read_error_commands++;
    end
    if (want.status != McDone && !fail_valid) begin
      fail_valid = 1;
      fail_id = want.id;
      fail_status = want.status;
    end
  endfunction

  function string summary();
    return $sformatf(
        "%0d commands (%0d illegal, %0d luma samples), %0d beats, %0d samples checked, %0d flagged beats, %0d read-error commands, %0d mismatches",
        commands, illegal_commands, luma_samples, beats, samples_checked, flagged_beats,
        read_error_commands, mismatches);
  endfunction
endclass
