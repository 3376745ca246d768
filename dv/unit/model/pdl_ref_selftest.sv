module pdl_ref_selftest;
  import pdl_pkg::*;
  import pdl_ref_pkg::*;

  typedef enum int {
    ContentMixed,
    ContentFlat,
    ContentFull
  } content_e;

  // Z-order of a 4x4 grid, written out so that the stimulus does not share
  // the model's ordering code
  localparam int ZX[16] = '{0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
  localparam int ZY[16] = '{0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

  int unsigned failures = 0;
  int unsigned checks = 0;

  logic [15:0][9:0] expected[longint unsigned];
  pdl_wr_beat_t beats[8][$];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $display("FAIL: %s", message);
    end
  endfunction

  function automatic longint unsigned key(int unsigned slot, int unsigned plane, int unsigned x,
                                          int unsigned y);
    return (longint'(slot) << 48) | (longint'(plane) << 40) | (longint'(x) << 20) | longint'(y);
  endfunction

  function automatic logic [15:0][9:0] make_samples(content_e kind, int unsigned depth);
    logic [15:0][9:0] samples;
    int unsigned range_bits, base, top;
    top = (1 << depth) - 1;
    case (kind)
      ContentFlat: begin
        base = $urandom_range(top);
        for (int j = 0; j < 16; j++) samples[j] = 10'(base);
      end
      ContentFull: begin
        for (int j = 0; j < 16; j++) samples[j] = 10'($urandom_range(top));
        samples[$urandom_range(7)] = 0;
        samples[8+$urandom_range(7)] = 10'(top);
      end
      default: begin
        range_bits = $urandom_range(depth);
        base = $urandom_range(top - ((1 << range_bits) - 1));
        for (int j = 0; j < 16; j++) samples[j] = 10'(base + $urandom_range((1 << range_bits) - 1));
      end
    endcase
    // Bits above the depth must be ignored
    if (depth == 8) for (int j = 0; j < 16; j++) samples[j][9:8] = 2'($urandom_range(3));
    return samples;
  endfunction

  function automatic logic [15:0][9:0] mask_samples(logic [15:0][9:0] samples, int unsigned depth);
    for (int j = 0; j < 16; j++) if (depth == 8) samples[j][9:8] = 0;
    return samples;
  endfunction

  // Real blocks of one CTU row in stream order, then its commit
  function automatic void queue_row(int unsigned ctx, int unsigned slot, int unsigned row,
                                    int unsigned ctu, int unsigned width, int unsigned height,
                                    int unsigned depth, content_e kind);
    pdl_wr_beat_t beat;
    int unsigned units, cols, luma_x, luma_y, x, y;
    units = ctu / 16;
    cols = (width + ctu - 1) / ctu;
    for (int col = 0; col < int'(cols); col++) begin
      for (int unit = 0; unit < int'(units * units); unit++) begin
        luma_x = col * ctu + ZX[unit] * 16;
        luma_y = row * ctu + ZY[unit] * 16;
        for (int plane = 0; plane < 3; plane++) begin
          for (int member = 0; member < (plane == 0 ? 16 : 4); member++) begin
            if (plane == 0) begin
              x = luma_x / 4 + ZX[member];
              y = luma_y / 4 + ZY[member];
              if (x * 4 >= width || y * 4 >= height) continue;
            end else begin
              x = luma_x / 8 + ZX[member];
              y = luma_y / 8 + ZY[member];
              if (x * 8 >= width || y * 8 >= height) continue;
            end
            beat = '0;
            beat.ctx = 3'(ctx);
            beat.slot = 4'(slot);
            beat.plane = pdl_plane_e'(plane);
            beat.x = 10'(x);
            beat.y = 10'(y);
            beat.samples = make_samples(kind, depth);
            expected[key(slot, plane, x, y)] = mask_samples(beat.samples, depth);
            beats[ctx].push_back(beat);
          end
        end
      end
    end
    beat = '0;
    beat.commit = 1;
    beat.ctx = 3'(ctx);
    beat.slot = 4'(slot);
    beat.y = 10'(row);
    beats[ctx].push_back(beat);
  endfunction

  // Two pictures written by two contexts: context c writes row r of picture
  // p when r + p + c is even, so each context alternates between pictures
  // and both write into each picture, mostly not at the same time. With
  // tiles set, context 0 writes the upper and context 1 the lower half of
  // the rows, first of one picture and then of the other, so the two
  // contexts write one picture at the same time.
  task automatic run_picture(pdl_ref_model model, int unsigned ctu, int unsigned width,
                             int unsigned height, int unsigned depth, content_e kind,
                             bit tiles = 0);
    int unsigned rows, ctx, blocks_read, slots[2];
    int unsigned busy[$];
    logic [15:0][9:0] samples;
    pdl_ref_model::beat_result_e result;
    int unsigned failures_before = failures;
    slots = '{3, 9};
    expected.delete();
    model.set_geometry(ctu, width, height, depth == 10);
    foreach (slots[p]) model.allocate(slots[p]);
    rows = (height + ctu - 1) / ctu;

    if (tiles) begin
      for (int p = 0; p < 2; p++)
        for (int r = 0; r < int'(rows); r++)
          queue_row(2 * r >= rows, slots[p], r, ctu, width, height, depth, kind);
    end else begin
      for (int r = 0; r < int'(rows); r++)
        for (int p = 0; p < 2; p++)
          queue_row((r + p) % 2, slots[p], r, ctu, width, height, depth, kind);
    end

    // Interleave the two contexts beat by beat
    forever begin
      busy.delete();
      for (int c = 0; c < 2; c++) if (beats[c].size() > 0) busy.push_back(c);
      if (busy.size() == 0) break;
      ctx = busy[$urandom_range(busy.size() - 1)];
      result = model.write_beat(beats[ctx].pop_front());
      check(result == pdl_ref_model::BeatOk, $sformatf("beat refused (%s)", result.name()));
    end

    // Read every block back
    blocks_read = 0;
    foreach (slots[p]) begin
      check(model.watermark(slots[p]) == rows, $sformatf("watermark %0d of %0d rows",
                                                        model.watermark(slots[p]), rows));
      for (int plane = 0; plane < 3; plane++) begin
        int unsigned plane_w = plane == 0 ? width / 4 : width / 8;
        int unsigned plane_h = plane == 0 ? height / 4 : height / 8;
        for (int y = 0; y < int'(plane_h); y++) begin
          for (int x = 0; x < int'(plane_w); x++) begin
            bit ok = model.read_block(slots[p], plane, x, y, samples);
            longint unsigned position = key(slots[p], plane, x, y);
            check(ok && expected.exists(position) && samples == expected[position] &&
                  samples == model.last_written(slots[p], plane, x, y),
                  $sformatf("slot %0d plane %0d block (%0d,%0d) read %h expected %h", slots[p],
                            plane, x, y, samples, expected[position]));
            blocks_read++;
          end
        end
        check(!model.read_block(slots[p], plane, plane_w, 0, samples), "read right of picture");
        check(!model.read_block(slots[p], plane, 0, plane_h, samples), "read below picture");
      end
    end
    check(model.missing_reads == 0, $sformatf("%0d words missing", model.missing_reads));
    check(model.chain_overflows == 0, "chain overflow");
    $display("picture ctu %0d %0dx%0d %0d-bit %s%s: %0d blocks read, pages %0d/%0d, chain %0d/%0d, %0d failures",
             ctu, width, height, depth, kind.name(), tiles ? " tiles" : "", blocks_read, model.pages_taken(slots[0]),
             model.pages_taken(slots[1]), model.chain_len_used(slots[0]),
             model.chain_len_used(slots[1]), failures - failures_before);
    foreach (slots[p]) model.release_slot(slots[p]);
    check(!model.read_block(slots[0], 0, 0, 0, samples), "read of a free slot");
  endtask

  // KNOWN ANSWER
  // One 16x16 picture, flat blocks with M equal to their stream index, then
  // one block with R = 1, laid out by hand.
  task automatic known_answer(pdl_ref_model model);
    pdl_wr_beat_t beat;
    logic [127:0] word;
    logic [31:0] base;
    int unsigned table_pages;
    pdl_ref_model::beat_result_e result;
    model.set_geometry(16, 16, 16, 0);
    model.allocate(0);
    table_pages = model.table_pages();
    check(table_pages == 1, "table pages of a one-group picture");
    expected.delete();
    beats[0].delete();
    queue_row(0, 0, 0, 16, 16, 16, 8, ContentFlat);
    for (int i = 0; i < 24; i++) beats[0][i].samples = {16{10'(i)}};
    beats[0][23].samples[5] = 24;  // block 23: M = 23, R = 1, delta 1 at sample 5
    while (beats[0].size() > 0) begin
      result = model.write_beat(beats[0].pop_front());
      check(result == pdl_ref_model::BeatOk, "known-answer beat refused");
    end

    base = 32'(table_pages * PageBits);
    word = '0;
    for (int i = 0; i < 16; i++) word[8*i+:8] = 8'(i);
    check(model.get_word(0, 0, table_pages * PageWords) == word, "known-answer data word 0");
    word = '0;
    for (int i = 0; i < 8; i++) word[8*i+:8] = 8'(16 + i);
    word[64+5] = 1'b1;
    check(model.get_word(0, 0, table_pages * PageWords + 1) == word, "known-answer data word 1");
    check(!model.has_word(0, 0, table_pages * PageWords + 2), "known-answer no third word");
    word = '0;
    word[31:0] = base;
    word[32+4*23+:4] = 4'd1;
    check(model.get_word(0, 0, 0) == word, "known-answer address word");
    check(model.get_word(0, 0, 1) == {96'b0, base + 32'(23 * 8 + 24)}, "known-answer trailer");
    check(model.pages_taken(0) == 1, "known-answer one page");
    model.release_slot(0);
  endtask

  // ORDER AND SLOT ERRORS
  task automatic errors(pdl_ref_model model);
    pdl_wr_beat_t row[$];
    pdl_wr_beat_t beat;
    model.set_geometry(16, 32, 32, 0);
    model.allocate(1);
    expected.delete();
    beats[2].delete();
    queue_row(2, 1, 0, 16, 32, 32, 8, ContentMixed);
    row = beats[2];
    beats[2].delete();

    beat = row[0];
    beat.slot = 2;
    check(model.write_beat(beat) == pdl_ref_model::BeatSlotErr, "beat for a free slot");
    check(model.write_beat(row[1]) == pdl_ref_model::BeatOrderErr, "no row start");
    check(model.write_beat(row[row.size()-1]) == pdl_ref_model::BeatOrderErr, "commit, no row");
    beat = row[0];
    beat.y = 1;
    check(model.write_beat(beat) == pdl_ref_model::BeatOrderErr, "row start off the CTU grid");
    beat.y = 8;
    check(model.write_beat(beat) == pdl_ref_model::BeatOrderErr, "row start below the picture");
    check(model.write_beat(row[0]) == pdl_ref_model::BeatOk, "row start");
    check(model.write_beat(row[2]) == pdl_ref_model::BeatOrderErr, "skipped position");
    check(model.write_beat(row[0]) == pdl_ref_model::BeatOrderErr, "repeated position");
    beat = row[1];
    beat.slot = 2;
    check(model.write_beat(beat) == pdl_ref_model::BeatSlotErr, "open row, free slot");
    model.allocate(2);
    check(model.write_beat(beat) == pdl_ref_model::BeatOrderErr, "open row, other slot");
    check(model.write_beat(row[row.size()-1]) == pdl_ref_model::BeatOrderErr, "early commit");
    for (int i = 1; i < row.size() - 1; i++)
      check(model.write_beat(row[i]) == pdl_ref_model::BeatOk, "row beat");
    beat = row[row.size()-1];
    beat.y = 1;
    check(model.write_beat(beat) == pdl_ref_model::BeatOrderErr, "commit of the wrong row");
    check(model.write_beat(row[row.size()-1]) == pdl_ref_model::BeatOk, "commit");
    check(model.row_committed(1, 0) && model.watermark(1) == 1, "row committed");
    check(model.write_beat(row[0]) == pdl_ref_model::BeatOrderErr, "row start, committed row");
    check(model.write_beat(row[row.size()-1]) == pdl_ref_model::BeatOrderErr, "second commit");

    // Release clears the context
    check(model.write_beat(row[0]) == pdl_ref_model::BeatOrderErr, "committed row again");
    beat = row[0];
    beat.y = 4;
    check(model.write_beat(beat) == pdl_ref_model::BeatOk, "second row start");
    model.release_slot(1);
    check(model.write_beat(row[1]) == pdl_ref_model::BeatSlotErr, "beat after release");
    beat.slot = 2;
    check(model.write_beat(beat) == pdl_ref_model::BeatOk, "row start in another slot");
    model.release_slot(2);
  endtask

  function automatic logic [15:0][9:0] samples_with_r(int unsigned r, int unsigned depth);
    logic [15:0][9:0] samples;
    int unsigned base, spread;
    base = $urandom_range((1 << depth) - (1 << r));
    for (int j = 0; j < 16; j++) samples[j] = 10'(base + (r == 0 ? 0 : $urandom_range((1 << r) - 1)));
    if (r > 0) begin
      samples[0] = 10'(base);
      samples[15] = 10'(base + (1 << (r - 1)) + $urandom_range((1 << (r - 1)) - 1));
    end
    return samples;
  endfunction

  // One CTU row of a 16-wide picture with CTU 16: 24 blocks with the given R
  task automatic write_row(pdl_ref_model model, int unsigned ctx, int unsigned slot,
                           int unsigned row, int unsigned rs[$], bit with_commit);
    int unsigned plane, x, y;
    pdl_wr_beat_t beat;
    for (int i = 0; i < rs.size(); i++) begin
      void'(model.position(row, i, plane, x, y));
      beat = '0;
      beat.ctx = 3'(ctx);
      beat.slot = 4'(slot);
      beat.plane = pdl_plane_e'(plane);
      beat.x = 10'(x);
      beat.y = 10'(y);
      beat.samples = samples_with_r(rs[i], model.bit_depth);
      expected[key(slot, plane, x, y)] = beat.samples;
      check(model.write_beat(beat) == pdl_ref_model::BeatOk, "steered beat refused");
    end
    if (with_commit) begin
      beat = '0;
      beat.commit = 1;
      beat.ctx = 3'(ctx);
      beat.slot = 4'(slot);
      beat.y = 10'(row);
      check(model.write_beat(beat) == pdl_ref_model::BeatOk, "steered commit refused");
    end
  endtask

  // The last block of a row is split across a page end. With shared set,
  // a second context of the same picture takes the page after the first
  // context's open page before the split.
  task automatic trailer_split(pdl_ref_model model, bit shared);
    int unsigned rs[$];
    int unsigned remaining, row, plane, x, y, bad;
    logic [15:0][9:0] samples;
    int unsigned failures_before = failures;
    model.set_geometry(16, 16, 640, 0);
    model.allocate(5);
    expected.delete();
    row = 0;
    forever begin
      remaining = PageBits - model.stream_position(0, 5);
      if (row > 0 && remaining >= 400 && remaining <= 3100) break;
      if (row == 0 || remaining >= 3328 + 400) begin
        rs = {};
        repeat (24) rs.push_back(8);
      end else begin
        int unsigned leave = 1500;
        while (!model.plan_r(24, 0, remaining - leave, rs)) leave += 8;
      end
      write_row(model, 0, 5, row, rs, 1);
      row++;
    end
    if (shared) begin
      rs = {0};
      write_row(model, 1, 5, 39, rs, 0);
    end
    check(model.plan_r(23, 0, remaining - 8, rs), "no plan for the split");
    rs.push_back(8);
    write_row(model, 0, 5, row, rs, 1);
    check(model.stream_position(0, 5) == 128, "split tail is not one word");
    if (shared) begin
      rs = {};
      for (int i = 1; i < 24; i++) rs.push_back($urandom_range(8));
      begin
        pdl_wr_beat_t beat;
        for (int i = 1; i < 24; i++) begin
          void'(model.position(39, i, plane, x, y));
          beat = '0;
          beat.ctx = 1;
          beat.slot = 5;
          beat.plane = pdl_plane_e'(plane);
          beat.x = 10'(x);
          beat.y = 10'(y);
          beat.samples = samples_with_r(rs[i-1], 8);
          expected[key(5, plane, x, y)] = beat.samples;
          check(model.write_beat(beat) == pdl_ref_model::BeatOk, "row 39 beat refused");
        end
        beat = '0;
        beat.commit = 1;
        beat.ctx = 1;
        beat.slot = 5;
        beat.y = 39;
        check(model.write_beat(beat) == pdl_ref_model::BeatOk, "row 39 commit refused");
      end
    end

    bad = 0;
    foreach (expected[position]) begin
      plane = int'((position >> 40) & 255);
      x = int'((position >> 20) & 20'hFFFFF);
      y = int'(position & 20'hFFFFF);
      void'(model.read_block(5, plane, x, y, samples));
      if (samples != expected[position]) begin
        bad++;
        $display("trailer_split%s: plane %0d block (%0d,%0d) read %h expected %h",
                 shared ? " shared" : "", plane, x, y, samples, expected[position]);
      end
    end
    check(bad == 0, $sformatf("trailer_split%s: %0d of %0d blocks read wrong",
                              shared ? " shared" : "", bad, expected.size()));
    $display("trailer_split%s: %0d rows, %0d blocks read, %0d wrong", shared ? " shared" : "",
             row + 1, expected.size(), bad);
    model.release_slot(5);
  endtask

  initial begin
    pdl_ref_model small_model, large_model;
    static int unsigned ctus[3] = '{16, 32, 64};
    static int unsigned widths[2] = '{1920, 1864};
    static content_e kinds[3] = '{ContentMixed, ContentFlat, ContentFull};
    int unsigned seed;
    string depths;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("depths=%s", depths)) depths = "8,10";

    small_model = new(bank_offset_bits(CfgSmall), bank_pages(CfgSmall), CfgSmall.NumCtx);
    large_model = new(bank_offset_bits(CfgLarge), bank_pages(CfgLarge), CfgLarge.NumCtx);

    known_answer(small_model);
    errors(small_model);
    trailer_split(small_model, 0);
    trailer_split(small_model, 1);
    foreach (ctus[c]) begin
      foreach (widths[w])
        foreach (kinds[k]) begin
          if (depths == "8" || depths == "8,10")
            run_picture(small_model, ctus[c], widths[w], 1080, 8, kinds[k]);
          if (depths == "10" || depths == "8,10")
            run_picture(large_model, ctus[c], widths[w], 1080, 10, kinds[k]);
        end
      if (depths == "8" || depths == "8,10")
        run_picture(small_model, ctus[c], 1920, 1080, 8, ContentMixed, 1);
      if (depths == "10" || depths == "8,10")
        run_picture(large_model, ctus[c], 1920, 1080, 10, ContentMixed, 1);
    end

    $display("pdl_ref_selftest seed %0d: %0d checks, %0d failures", seed, checks, failures);
    if (failures != 0) $fatal(1, "pdl_ref_selftest FAILED");
    $display("pdl_ref_selftest PASSED");
    $finish;
  end

endmodule
