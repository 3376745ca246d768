module pdl_mc_ref_selftest;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_ref_pkg::*;

  localparam int unsigned Width = 64;
  localparam int unsigned Height = 32;

  int unsigned failures = 0;
  int unsigned checks = 0;

  pdl_mc_ref_model model;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", message);
    end
  endfunction

  function automatic void check_value(int seen, int expected, string message);
    check(seen == expected, $sformatf("%s: %0d, expected %0d", message, seen, expected));
  endfunction

  // STIMULUS HELPERS
  function automatic pdl_mc_cmd_t uni(int unsigned x, int unsigned y, int unsigned w, int unsigned h,
                                      int mv_x, int mv_y);
    pdl_mc_cmd_t cmd = '0;
    cmd.id = 8'h5a;
    cmd.x = McPosW'(x);
    cmd.y = McPosW'(y);
    cmd.w = McSizeW'(w);
    cmd.h = McSizeW'(h);
    cmd.list[0].pred = 1;
    cmd.list[0].slot = 0;
    cmd.list[0].mv.x = McMvW'(mv_x);
    cmd.list[0].mv.y = McMvW'(mv_y);
    return cmd;
  endfunction

  function automatic pdl_mc_picture picture_of(int unsigned depth);
    pdl_mc_picture picture = new(Width, Height, depth);
    model.set_picture(0, picture);
    model.set_picture(1, picture);
    return picture;
  endfunction

  // Output sample at (col, row) of a plane of the command, default weighting
  function automatic int output_at(pdl_mc_cmd_t cmd, int unsigned bit_depth, int unsigned plane,
                                   int unsigned col, int unsigned row);
    pdl_mc_exp_beat_t beats[$];
    model.expect_beats(cmd, Width, Height, bit_depth, beats);
    foreach (beats[n])
      if (beats[n].plane == plane && beats[n].row == row && beats[n].col == col / 8 * 8)
        return beats[n].samples[col%8];
    check(0, $sformatf("no beat at plane %0d row %0d col %0d", plane, row, col));
    return -1;
  endfunction

  function automatic int pred_at(pdl_mc_cmd_t cmd, int unsigned bit_depth, int unsigned plane,
                                 int unsigned col, int unsigned row);
    pdl_mc_window_t window;
    int pred[];
    window = model.window_of(cmd, 0, plane, Width, Height);
    model.predict(window, bit_depth, pred);
    return pred[row*window.w+col];
  endfunction

  // Checks predSample and output of one position against hand-computed values
  function automatic void check_position(pdl_mc_cmd_t cmd, int unsigned bit_depth,
                                         int unsigned plane, int unsigned col, int unsigned row,
                                         int pred, int sample, string name);
    check_value(pred_at(cmd, bit_depth, plane, col, row), pred, {name, " predSample"});
    check_value(output_at(cmd, bit_depth, plane, col, row), sample, {name, " sample"});
  endfunction

  // INTEGER VECTORS
  // A whole-sample vector returns the reference sample shifted by 14 - BD,
  // and default weighting shifts it back.
  task automatic integer_vectors();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    int unsigned expected;
    for (int d = 0; d < 2; d++) begin
      int unsigned depth = d == 0 ? 8 : 10;
      picture = picture_of(depth);
      picture.fill_random(100 + depth);
      cmd = uni(16, 8, 16, 8, 8, -16);  // luma (+2, -4), chroma (+1, -2)
      for (int plane = 0; plane < 3; plane++) begin
        for (int unsigned row = 0; row < (plane == 0 ? 8 : 4); row++) begin
          for (int unsigned col = 0; col < (plane == 0 ? 16 : 8); col++) begin
            if (plane == 0) expected = picture.get(0, 16 + col + 2, 8 + row - 4);
            else expected = picture.get(plane, 8 + col + 1, 4 + row - 2);
            check_value(output_at(cmd, depth, plane, col, row), expected,
                        $sformatf("integer %0d bit plane %0d (%0d, %0d)", depth, plane, col, row));
          end
        end
      end
    end

    // Literal predSamples: 200 << 6 at 8 bits, 1000 << 4 at 10 bits
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternFlat, 200);
    check_position(uni(8, 8, 8, 8, -4, 4), 8, 0, 3, 2, 12800, 200, "integer flat 8 bit luma");
    check_position(uni(8, 8, 8, 8, 8, -8), 8, 1, 1, 1, 12800, 200, "integer flat 8 bit chroma");
    picture = picture_of(10);
    picture.fill_pattern(pdl_mc_picture::PatternFlat, 1000);
    check_position(uni(8, 8, 8, 8, -4, 4), 10, 0, 3, 2, 16000, 1000, "integer flat 10 bit luma");
    check_position(uni(8, 8, 8, 8, 8, -8), 10, 2, 1, 1, 16000, 1000, "integer flat 10 bit chroma");
  endtask

  // LUMA FRACTIONS
  // The PU is 8x8 at (8, 8) with mv.x = f, so output column n sits at xInt = 8 + n.
  // On a ramp v(x) = 4x the horizontal sum is 4 * (64 xInt - 192 + sum k tap(f, k)).
  // The first moments sum k tap(f, k) are 192, 207, 224 and 241, so
  // p = 256 xInt + {0, 60, 128, 196}. At xInt = 10: p = 2560, 2620, 2688, 2756 and
  // (p + 32) >> 6 = 40, 41, 42, 43. A vertical ramp v(y) = 4y gives the same
  // values, since t = 256 y and the vertical sum is divided by 64.
  task automatic luma_fractions();
    pdl_mc_picture picture;
    int ramp_pred[4] = '{2560, 2620, 2688, 2756};
    int ramp_8[4] = '{40, 41, 42, 43};
    // 10 bit, v(x) = 16x: the sum is 16 * (64 xInt + d) >> 2, the same p, and
    // (p + 8) >> 4 = 160, 164, 168, 172
    int ramp_10[4] = '{160, 164, 168, 172};
    // Step of 0 to 200 at column 12. At xInt = 11 the taps k = 4 to 7 see 200,
    // summing to 0, 13, 32, 51: p = 0, 2600, 6400, 10200, samples 0, 41, 100, 159.
    // At xInt = 12 taps k = 3 to 7 sum to 64, 71, 72, 68: p = 12800, 14200,
    // 14400, 13600, samples 200, 222, 225, 213.
    int step11_pred[4] = '{0, 2600, 6400, 10200};
    int step11_8[4] = '{0, 41, 100, 159};
    int step12_pred[4] = '{12800, 14200, 14400, 13600};
    int step12_8[4] = '{200, 222, 225, 213};
    // 10 bit step of 0 to 1000: at xInt = 11, (1000 * {0, 13, 32, 51}) >> 2 =
    // 0, 3250, 8000, 12750, samples (p + 8) >> 4 = 0, 203, 500, 797. At xInt =
    // 12, (1000 * {64, 71, 72, 68}) >> 2 = 16000, 17750, 18000, 17000, samples
    // 1000, 1109, 1125, 1063, clipped to 1000, 1023, 1023, 1023.
    int step11_pred10[4] = '{0, 3250, 8000, 12750};
    int step11_10[4] = '{0, 203, 500, 797};
    int step12_pred10[4] = '{16000, 17750, 18000, 17000};
    int step12_10[4] = '{1000, 1023, 1023, 1023};

    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternRampX, 0, 4);
    for (int f = 0; f < 4; f++)
      check_position(uni(8, 8, 8, 8, f, 0), 8, 0, 2, 0, ramp_pred[f], ramp_8[f],
                     $sformatf("luma ramp x fraction %0d", f));
    picture.fill_pattern(pdl_mc_picture::PatternRampY, 0, 4);
    for (int f = 0; f < 4; f++)
      check_position(uni(8, 8, 8, 8, 0, f), 8, 0, 5, 2, ramp_pred[f], ramp_8[f],
                     $sformatf("luma ramp y fraction %0d", f));
    picture.fill_pattern(pdl_mc_picture::PatternStepX, 0, 1, 12, 200);
    for (int f = 0; f < 4; f++) begin
      check_position(uni(8, 8, 8, 8, f, 0), 8, 0, 3, 4, step11_pred[f], step11_8[f],
                     $sformatf("luma step x at 11 fraction %0d", f));
      check_position(uni(8, 8, 8, 8, f, 0), 8, 0, 4, 4, step12_pred[f], step12_8[f],
                     $sformatf("luma step x at 12 fraction %0d", f));
    end
    picture.fill_pattern(pdl_mc_picture::PatternStepY, 0, 1, 12, 200);
    for (int f = 0; f < 4; f++) begin
      check_position(uni(8, 8, 8, 8, 0, f), 8, 0, 6, 3, step11_pred[f], step11_8[f],
                     $sformatf("luma step y at 11 fraction %0d", f));
      check_position(uni(8, 8, 8, 8, 0, f), 8, 0, 6, 4, step12_pred[f], step12_8[f],
                     $sformatf("luma step y at 12 fraction %0d", f));
    end

    picture = picture_of(10);
    picture.fill_pattern(pdl_mc_picture::PatternRampX, 0, 16);
    for (int f = 0; f < 4; f++)
      check_position(uni(8, 8, 8, 8, f, 0), 10, 0, 2, 0, ramp_pred[f], ramp_10[f],
                     $sformatf("luma 10 bit ramp x fraction %0d", f));
    picture.fill_pattern(pdl_mc_picture::PatternStepX, 0, 1, 12, 1000);
    for (int f = 0; f < 4; f++) begin
      check_position(uni(8, 8, 8, 8, f, 0), 10, 0, 3, 1, step11_pred10[f], step11_10[f],
                     $sformatf("luma 10 bit step x at 11 fraction %0d", f));
      check_position(uni(8, 8, 8, 8, f, 0), 10, 0, 4, 1, step12_pred10[f], step12_10[f],
                     $sformatf("luma 10 bit step x at 12 fraction %0d", f));
    end

    // Both fractions on v = 2x + 2y: p = 128 (xInt + yInt) + hx + hy with
    // h = 0, 30, 64, 98 by fraction. At (10, 10): (1,1) 2620 -> 41,
    // (2,2) 2688 -> 42, (3,3) 2756 -> 43, (1,3) 2688 -> 42, (3,2) 2722 -> 43.
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternRampXY, 0, 2);
    check_position(uni(8, 8, 8, 8, 1, 1), 8, 0, 2, 2, 2620, 41, "luma 2-D (1,1)");
    check_position(uni(8, 8, 8, 8, 2, 2), 8, 0, 2, 2, 2688, 42, "luma 2-D (2,2)");
    check_position(uni(8, 8, 8, 8, 3, 3), 8, 0, 2, 2, 2756, 43, "luma 2-D (3,3)");
    check_position(uni(8, 8, 8, 8, 1, 3), 8, 0, 2, 2, 2688, 42, "luma 2-D (1,3)");
    check_position(uni(8, 8, 8, 8, 3, 2), 8, 0, 2, 2, 2722, 43, "luma 2-D (3,2)");
    // With one more whole sample in each axis, xInt = yInt = 11: 2620 + 256
    check_position(uni(8, 8, 8, 8, 5, 5), 8, 0, 2, 2, 2876, 45, "luma 2-D (1,1) at (11, 11)");
  endtask

  // CHROMA FRACTIONS
  // The chroma PU is 4x4 at (4, 4); mv.x = f gives xInt = 4 + n. On v(x) = 4x
  // the sum is 4 * (64 (xInt - 1) + sum k tap(f, k)), with first moments 64,
  // 72, 80, 90, 96, 102, 112, 120, so p = 256 xInt + {0, 32, 64, 104, 128,
  // 152, 192, 224}. At xInt = 5: p = 1280 + that, (p + 32) >> 6 = 20, 21, 21,
  // 22, 22, 22, 23, 24.
  task automatic chroma_fractions();
    pdl_mc_picture picture;
    int ramp_pred[8] = '{1280, 1312, 1344, 1384, 1408, 1432, 1472, 1504};
    int ramp_8[8] = '{20, 21, 21, 22, 22, 22, 23, 24};
    // 10 bit on v(x) = 16x: the same p, (p + 8) >> 4
    int ramp_10[8] = '{80, 82, 84, 87, 88, 90, 92, 94};
    // Step of 0 to 200 at chroma column 6. At xInt = 5 taps 2 and 3 see 200,
    // summing to 0, 8, 14, 24, 32, 40, 50, 56. At xInt = 6 taps 1 to 3 sum to
    // 64, 66, 68, 70, 68, 68, 66, 66.
    int step5_pred[8] = '{0, 1600, 2800, 4800, 6400, 8000, 10000, 11200};
    int step5_8[8] = '{0, 25, 44, 75, 100, 125, 156, 175};
    int step6_pred[8] = '{12800, 13200, 13600, 14000, 13600, 13600, 13200, 13200};
    int step6_8[8] = '{200, 206, 213, 219, 213, 213, 206, 206};

    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternRampX, 0, 4);
    for (int f = 0; f < 8; f++)
      for (int plane = 1; plane < 3; plane++)
        check_position(uni(8, 8, 8, 8, f, 0), 8, plane, 1, 0, ramp_pred[f], ramp_8[f],
                       $sformatf("chroma %0d ramp x fraction %0d", plane, f));
    picture.fill_pattern(pdl_mc_picture::PatternRampY, 0, 4);
    for (int f = 0; f < 8; f++)
      check_position(uni(8, 8, 8, 8, 0, f), 8, 1, 3, 1, ramp_pred[f], ramp_8[f],
                     $sformatf("chroma ramp y fraction %0d", f));
    picture.fill_pattern(pdl_mc_picture::PatternStepX, 0, 1, 6, 200);
    for (int f = 0; f < 8; f++) begin
      check_position(uni(8, 8, 8, 8, f, 0), 8, 2, 1, 2, step5_pred[f], step5_8[f],
                     $sformatf("chroma step x at 5 fraction %0d", f));
      check_position(uni(8, 8, 8, 8, f, 0), 8, 2, 2, 2, step6_pred[f], step6_8[f],
                     $sformatf("chroma step x at 6 fraction %0d", f));
    end
    picture.fill_pattern(pdl_mc_picture::PatternStepY, 0, 1, 6, 200);
    for (int f = 0; f < 8; f++) begin
      check_position(uni(8, 8, 8, 8, 0, f), 8, 1, 0, 1, step5_pred[f], step5_8[f],
                     $sformatf("chroma step y at 5 fraction %0d", f));
      check_position(uni(8, 8, 8, 8, 0, f), 8, 1, 0, 2, step6_pred[f], step6_8[f],
                     $sformatf("chroma step y at 6 fraction %0d", f));
    end

    picture = picture_of(10);
    picture.fill_pattern(pdl_mc_picture::PatternRampX, 0, 16);
    for (int f = 0; f < 8; f++)
      check_position(uni(8, 8, 8, 8, f, 0), 10, 1, 1, 3, ramp_pred[f], ramp_10[f],
                     $sformatf("chroma 10 bit ramp x fraction %0d", f));
  endtask

  // WEIGHTING
  task automatic weighting();
    // Default, one list: (p + 32) >> 6 at 8 bits, (p + 8) >> 4 at 10 bits
    check_value(pdl_mc_ref_model::default_uni(8159, 8), 127, "default uni 8159 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(8160, 8), 128, "default uni 8160 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(-33, 8), 0, "default uni -33 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(16352, 8), 255, "default uni 16352 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(16351, 8), 255, "default uni 16351 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(16287, 8), 254, "default uni 16287 at 8 bits");
    check_value(pdl_mc_ref_model::default_uni(7, 10), 0, "default uni 7 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(8, 10), 1, "default uni 8 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(16375, 10), 1023, "default uni 16375 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(16376, 10), 1023, "default uni 16376 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(16359, 10), 1022, "default uni 16359 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(33247, 10), 1023, "default uni 33247 at 10 bits");
    check_value(pdl_mc_ref_model::default_uni(-16880, 10), 0, "default uni -16880 at 10 bits");

    // Default, both lists: (p0 + p1 + 64) >> 7 at 8 bits, (p0 + p1 + 16) >> 5 at 10
    check_value(pdl_mc_ref_model::default_bi(6400, 6463, 8), 100, "default bi 12863 at 8 bits");
    check_value(pdl_mc_ref_model::default_bi(6400, 6464, 8), 101, "default bi 12864 at 8 bits");
    check_value(pdl_mc_ref_model::default_bi(-16830, -16830, 8), 0, "default bi low at 8 bits");
    check_value(pdl_mc_ref_model::default_bi(33150, 33150, 8), 255, "default bi high at 8 bits");
    check_value(pdl_mc_ref_model::default_bi(-40, 40, 8), 0, "default bi zero sum at 8 bits");
    check_value(pdl_mc_ref_model::default_bi(100, -84, 10), 1, "default bi 16 at 10 bits");
    check_value(pdl_mc_ref_model::default_bi(100, -85, 10), 0, "default bi 15 at 10 bits");
    check_value(pdl_mc_ref_model::default_bi(33247, 33247, 10), 1023, "default bi high at 10 bits");
    check_value(pdl_mc_ref_model::default_bi(16000, 16047, 10), 1001,
                "default bi 32047 at 10 bits");  // (32047 + 16) >> 5 = 1001.97

    // Explicit, one list: ((p w + 2^(log2WD - 1)) >> log2WD) + o, log2WD = 6 at
    // denominator 0 and 8 bits
    // 520 * 255 = 132600, (132600 + 32) >> 6 = 2072, 2072 - 2048 = 24
    check_value(pdl_mc_ref_model::explicit_uni(520, 255, -2048, 6, 8), 24, "explicit uni 520 w 255");
    // 544 * 255 = 138720 is 2167.5 * 64 and rounds up to 2168, 2168 - 2048 = 120
    check_value(pdl_mc_ref_model::explicit_uni(544, 255, -2048, 6, 8), 120, "explicit uni 544 w 255");
    // 1000 * -128 = -128000, (-128000 + 32) >> 6 = -2000 (floor of -1999.5), + 2047 = 47
    check_value(pdl_mc_ref_model::explicit_uni(1000, -128, 2047, 6, 8), 47, "explicit uni 1000 w -128");
    // 1001 * -128 = -128128, (-128096) >> 6 = -2002 (floor of -2001.5), + 2047 = 45
    check_value(pdl_mc_ref_model::explicit_uni(1001, -128, 2047, 6, 8), 45, "explicit uni 1001 w -128");
    // Denominator 7 at 8 bits, log2WD = 13: 33150 * 255 = 8453250,
    // (8453250 + 4096) >> 13 = 1032, 1032 - 800 = 232
    check_value(pdl_mc_ref_model::explicit_uni(33150, 255, -800, 13, 8), 232, "explicit uni denom 7 high");
    // -16830 * -128 = 2154240, (2154240 + 4096) >> 13 = 263, 263 - 100 = 163
    check_value(pdl_mc_ref_model::explicit_uni(-16830, -128, -100, 13, 8), 163, "explicit uni denom 7 low");
    check_value(pdl_mc_ref_model::explicit_uni(33150, 255, -2048, 13, 8), 0, "explicit uni clip low");
    // Denominator 7 at 10 bits, log2WD = 11: 33247 * 60 = 1994820,
    // (1994820 + 1024) >> 11 = 974, 974 - 100 = 874
    check_value(pdl_mc_ref_model::explicit_uni(33247, 60, -100, 11, 10), 874, "explicit uni 10 bit denom 7");
    // Denominator 0 at 10 bits, log2WD = 4: -16880 * -128 = 2160640,
    // (2160640 + 8) >> 4 = 135040, clipped to 1023
    check_value(pdl_mc_ref_model::explicit_uni(-16880, -128, 2047, 4, 10), 1023, "explicit uni 10 bit clip high");
    // -16880 * 255 = -4304400, (-4304392) >> 4 = -269025, + 2047, clipped to 0
    check_value(pdl_mc_ref_model::explicit_uni(-16880, 255, 2047, 4, 10), 0, "explicit uni 10 bit clip low");
    // 1000 * 16 = 16000, (16000 + 8) >> 4 = 1000, + 0
    check_value(pdl_mc_ref_model::explicit_uni(1000, 16, 0, 4, 10), 1000, "explicit uni 10 bit unit weight");

    // Explicit, both lists: (p0 w0 + p1 w1 + ((o0 + o1 + 1) << log2WD)) >> (log2WD + 1)
    // 6400 + 6464 = 12864, offsets 2047 and -2048 add nothing, 12864 >> 7 = 100
    check_value(pdl_mc_ref_model::explicit_bi(6400, 6464, 1, 1, 2047, -2048, 6, 8), 100,
                "explicit bi offsets at their limits");
    // (12864 + (1 << 6)) >> 7 = 12928 >> 7 = 101
    check_value(pdl_mc_ref_model::explicit_bi(6400, 6464, 1, 1, 0, 0, 6, 8), 101,
                "explicit bi rounding");
    // 1000 * 255 + 1990 * -128 = 280, (280 + (31 << 6)) >> 7 = 2264 >> 7 = 17
    check_value(pdl_mc_ref_model::explicit_bi(1000, 1990, 255, -128, 10, 20, 6, 8), 17,
                "explicit bi weights 255 and -128");
    // Denominator 7 at 8 bits: 2 * 33150 * 255 = 16906500, (-1999 << 13) =
    // -16375808, 530692 >> 14 = 32
    check_value(pdl_mc_ref_model::explicit_bi(33150, 33150, 255, 255, -1000, -1000, 13, 8), 32,
                "explicit bi denom 7 at 8 bits");
    // Denominator 7 at 10 bits: 33247 * 255 + -16880 * -128 = 10638625,
    // (-4095 << 11) = -8386560, 2252065 >> 12 = 549
    check_value(pdl_mc_ref_model::explicit_bi(33247, -16880, 255, -128, -2048, -2048, 11, 10), 549,
                "explicit bi denom 7 at 10 bits");
    check_value(pdl_mc_ref_model::explicit_bi(33247, -16880, 255, -128, 2047, 2047, 11, 10), 1023,
                "explicit bi clip high at 10 bits");
    // Denominator 0 at 10 bits: 1000 * 16 + 1001 * 16 = 32016, (32016 + 16) >> 5 = 1001
    check_value(pdl_mc_ref_model::explicit_bi(1000, 1001, 16, 16, 0, 0, 4, 10), 1001,
                "explicit bi denom 0 at 10 bits");
    check_value(pdl_mc_ref_model::explicit_bi(1000, 1001, 16, 16, -2048, 2047, 4, 10), 1000,
                "explicit bi denom 0 offsets at their limits");
  endtask

  // Weighting reached through commands, so that denominators, lists and
  // planes are taken from the right fields
  task automatic weighting_commands();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternFlat, 100);  // p = 6400 everywhere

    // Default, both lists: (6400 + 6400 + 64) >> 7 = 100
    cmd = uni(8, 8, 8, 8, 1, 2);
    cmd.list[1] = cmd.list[0];
    cmd.list[1].slot = 1;
    check_value(output_at(cmd, 8, 0, 0, 0), 100, "command default bi");

    // Explicit, one list of L1: luma weight 3 at denominator 1 (log2WD 7),
    // (6400 * 3 + 64) >> 7 = 150, + 7 = 157. Cb weight -128 at denominator 7
    // (log2WD 13): (-819200 + 4096) >> 13 = -100 (floor of -99.5), + 2047 = 1947 -> 255.
    // Cr weight 255, denominator 7: (1632000 + 4096) >> 13 = 199, - 2048 -> 0.
    cmd = uni(8, 8, 8, 8, 0, 0);
    cmd.list[1] = cmd.list[0];
    cmd.list[0].pred = 0;
    cmd.explicit = 1;
    cmd.luma_denom = 1;
    cmd.chroma_denom = 7;
    cmd.list[1].wt[0].weight = 3;
    cmd.list[1].wt[0].offset = 7;
    cmd.list[1].wt[1].weight = -128;
    cmd.list[1].wt[1].offset = 2047;
    cmd.list[1].wt[2].weight = 255;
    cmd.list[1].wt[2].offset = -2048;
    cmd.list[0].wt[0].weight = -200;  // ignored, L0 does not predict
    check(model.legal(cmd, Width, Height, 8), "explicit L1 with an out-of-range L0 weight is legal");
    check_value(output_at(cmd, 8, 0, 0, 0), 157, "command explicit uni luma");
    check_value(output_at(cmd, 8, 1, 0, 0), 255, "command explicit uni Cb");
    check_value(output_at(cmd, 8, 2, 0, 0), 0, "command explicit uni Cr");

    // Explicit, both lists, Cb at denominator 2 (log2WD 8): weights 5 and -3,
    // offsets 10 and -20: (32000 - 19200 + (-9 << 8)) >> 9 = 10496 >> 9 = 20
    cmd.list[0].pred = 1;
    cmd.list[0].wt[0].weight = 0;
    cmd.chroma_denom = 2;
    cmd.list[0].wt[1].weight = 5;
    cmd.list[0].wt[1].offset = 10;
    cmd.list[1].wt[1].weight = -3;
    cmd.list[1].wt[1].offset = -20;
    check_value(output_at(cmd, 8, 1, 3, 3), 20, "command explicit bi Cb");
  endtask

  // WIDEST PREDSAMPLES
  // At luma (3 mod 8, 3 mod 8) with fractions (2, 2) the extreme pattern puts
  // max under every positive tap product. 8 bit: t = 88 * 255 = 22440 or
  // -24 * 255 = -6120, p = (88 * 22440 + 24 * 6120) >> 6 = 33150, and the
  // inverse (-88 * 6120 - 24 * 22440) >> 6 = -16830. 10 bit: t = 22506 or
  // -6138, p = 2127840 >> 6 = 33247 and -1080288 >> 6 = -16880 (floor of
  // -16879.5).
  task automatic widest();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    // PU at (8, 8), mv (2, 2) in quarters: xInt = 8 + n, so column 3 is at 11
    cmd = uni(8, 8, 8, 8, 2, 2);
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternExtremeHigh);
    check_position(cmd, 8, 0, 3, 3, 33150, 255, "widest high 8 bit");
    picture.fill_pattern(pdl_mc_picture::PatternExtremeLow);
    check_position(cmd, 8, 0, 3, 3, -16830, 0, "widest low 8 bit");
    check_value(model.inter_max, 22440, "largest horizontal result at 8 bits");
    check_value(model.inter_min, -6120, "smallest horizontal result at 8 bits");
    picture = picture_of(10);
    picture.fill_pattern(pdl_mc_picture::PatternExtremeHigh);
    check_position(cmd, 10, 0, 3, 3, 33247, 1023, "widest high 10 bit");
    picture.fill_pattern(pdl_mc_picture::PatternExtremeLow);
    check_position(cmd, 10, 0, 3, 3, -16880, 0, "widest low 10 bit");
    check_value(model.inter_max, 22506, "largest horizontal result at 10 bits");
    check_value(model.inter_min, -6138, "smallest horizontal result at 10 bits");
    check_value(model.pred_max, 33247, "largest predSample");
    check_value(model.pred_min, -16880, "smallest predSample");

    // 0/max checkerboard at fractions (2, 2), 8 bit. The odd taps (k = 1, 3,
    // 5, 7) sum to 4 + 40 - 11 - 1 = 32 and the even ones to -1 - 11 + 40 + 4
    // = 32, so t = 32 * 255 = 8160 on every row, p = 8160 and the output 128.
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternChecker, 0, 1, 1);
    check_position(cmd, 8, 0, 0, 0, 8160, 128, "checkerboard half-sample");
  endtask

  // EDGE CLAMPING
  task automatic edges();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    pdl_rd_req_t reads[$];
    int mv_x[8] = '{-32768, 32767, 0, 0, -32768, 32767, -32768, 32767};
    int mv_y[8] = '{0, 0, -32768, 32767, -32768, -32768, 32767, 32767};
    int unsigned x, y, plane_width, plane_height, expected_reads;
    picture = picture_of(10);
    picture.fill_random(7);
    for (int v = 0; v < 8; v++) begin
      cmd = uni(24, 12, 16, 8, mv_x[v], mv_y[v]);
      for (int plane = 0; plane < 3; plane++) begin
        plane_width = plane == 0 ? Width : Width / 2;
        plane_height = plane == 0 ? Height : Height / 2;
        for (int unsigned row = 0; row < (plane == 0 ? 8 : 4); row++) begin
          for (int unsigned col = 0; col < (plane == 0 ? 16 : 8); col++) begin
            // Far outside, every window sample is the edge sample of its row or
            // column, whatever the fraction
            x = mv_x[v] < 0 ? 0 : mv_x[v] > 0 ? plane_width - 1 : (plane == 0 ? 24 : 12) + col;
            y = mv_y[v] < 0 ? 0 : mv_y[v] > 0 ? plane_height - 1 : (plane == 0 ? 12 : 6) + row;
            check_value(output_at(cmd, 10, plane, col, row), picture.get(plane, x, y),
                        $sformatf("mv (%0d, %0d) plane %0d (%0d, %0d)", mv_x[v], mv_y[v], plane,
                                  col, row));
          end
        end
      end
      // Corners read one block per plane; edges one column or row of blocks
      reads.delete();
      model.expect_reads(cmd, 0, Width, Height, 10, reads);
      // Unclamped, the luma window of 23 x 15 at (21, 9) spans block columns
      // 5 to 10 and rows 2 to 5, and each chroma window of 11 x 7 at (11, 5)
      // spans columns 2 to 5 and rows 1 to 2. Far left or right leaves one
      // block column (4 + 2 + 2), far up or down one block row (6 + 4 + 4).
      expected_reads = v >= 4 ? 3 : v < 2 ? 8 : 14;
      check_value(reads.size(), expected_reads, $sformatf("reads of mv (%0d, %0d)", mv_x[v], mv_y[v]));
      foreach (reads[n])
        check(reads[n].x < (reads[n].plane == PlaneY ? Width : Width / 2) / 4 &&
              reads[n].y < (reads[n].plane == PlaneY ? Height : Height / 2) / 4,
              "read inside the plane");
    end

    // Partial clamp at the left edge on v = 100 + 4x, PU at x = 0, mv.x = -6
    // (xInt = n - 2, fraction 2). Column 0 reads 0,0,0,0,0,0,1,2: p = 6400 +
    // 4 * (4 * 1 - 1 * 2) = 6408 -> 100. Column 3 reads 0,0,0,1,2,3,4,5: p =
    // 6400 + 4 * (40 + 80 - 33 + 16 - 5) = 6792 -> 106.
    picture = picture_of(8);
    picture.fill_pattern(pdl_mc_picture::PatternRampX, 100, 4);
    check_position(uni(0, 8, 8, 8, -6, 0), 8, 0, 0, 0, 6408, 100, "partial clamp column 0");
    check_position(uni(0, 8, 8, 8, -6, 0), 8, 0, 3, 0, 6792, 106, "partial clamp column 3");
  endtask

  // LEGALITY
  typedef struct {
    int unsigned x, y, w, h;
    bit l0, l1;
    bit legal;
  } shape_t;

  task automatic legality();
    pdl_mc_cmd_t cmd;
    pdl_mc_exp_beat_t beats[$];
    pdl_rd_req_t reads_none[$];
    shape_t shapes[] = '{
        '{0, 0, 8, 4, 1, 0, 1},  // 32 samples
        '{0, 0, 4, 8, 0, 1, 1},
        '{0, 0, 4, 4, 1, 0, 0},  // 16 samples
        '{0, 0, 8, 4, 1, 1, 0},  // bi below 64 samples
        '{0, 0, 4, 8, 1, 1, 0},
        '{0, 0, 12, 4, 1, 1, 0},  // 48
        '{0, 0, 16, 4, 1, 1, 1},  // 64
        '{0, 0, 8, 8, 1, 1, 1},
        '{0, 0, 64, 32, 1, 1, 1},
        '{0, 0, 0, 8, 1, 0, 0},
        '{0, 0, 6, 8, 1, 0, 0},
        '{0, 0, 8, 6, 1, 0, 0},
        '{0, 0, 68, 8, 1, 0, 0},
        '{0, 0, 8, 68, 1, 0, 0},
        '{0, 0, 8, 8, 0, 0, 0},  // no list
        '{2, 0, 8, 8, 1, 0, 0},
        '{0, 6, 8, 8, 1, 0, 0},
        '{56, 24, 8, 8, 1, 0, 1},  // ends on the picture edge
        '{60, 24, 8, 8, 1, 0, 0},
        '{56, 28, 8, 8, 1, 0, 0},
        '{4092, 0, 64, 8, 1, 0, 0},
        '{0, 0, 64, 64, 1, 0, 0}  // taller than the picture
    };
    foreach (shapes[n]) begin
      cmd = uni(shapes[n].x, shapes[n].y, shapes[n].w, shapes[n].h, 0, 0);
      cmd.list[0].pred = shapes[n].l0;
      cmd.list[1].pred = shapes[n].l1;
      check_value(model.legal(cmd, Width, Height, 8), shapes[n].legal,
                  $sformatf("legal %0d,%0d %0dx%0d L0 %0d L1 %0d", shapes[n].x, shapes[n].y,
                            shapes[n].w, shapes[n].h, shapes[n].l0, shapes[n].l1));
    end
    check(model.legal(uni(0, 0, 64, 64, 0, 0), 64, 64, 8), "64x64 in a 64x64 picture");

    // Weights below -128 matter only on a predicting list with explicit set
    for (int list = 0; list < 2; list++) begin
      for (int plane = 0; plane < 3; plane++) begin
        cmd = uni(0, 0, 8, 8, 0, 0);
        cmd.list[1] = cmd.list[0];
        cmd.explicit = 1;
        cmd.list[list].wt[plane].weight = -128;
        check(model.legal(cmd, Width, Height, 8), "weight -128 is legal");
        cmd.list[list].wt[plane].weight = -129;
        check(!model.legal(cmd, Width, Height, 8),
              $sformatf("weight -129 of list %0d plane %0d is illegal", list, plane));
        cmd.list[list].wt[plane].weight = -256;
        check(!model.legal(cmd, Width, Height, 8), "weight -256 is illegal");
        cmd.explicit = 0;
        check(model.legal(cmd, Width, Height, 8), "weights are ignored without explicit");
        cmd.explicit = 1;
        cmd.list[list].pred = 0;
        check(model.legal(cmd, Width, Height, 8), "weights of a list that does not predict are ignored");
      end
    end

    // The beat of an illegal command
    cmd = uni(0, 0, 4, 4, 5, 5);
    cmd.id = 8'hc3;
    beats.delete();
    model.expect_beats(cmd, Width, Height, 8, beats);
    check_value(beats.size(), 1, "illegal command beats");
    check(beats[0].id == 8'hc3 && beats[0].plane == 0 && beats[0].row == 0 && beats[0].col == 0 &&
          beats[0].count == 0 && beats[0].err && beats[0].last && beats[0].status == 2,
          $sformatf("illegal beat %s", beat_string(beats[0])));
    foreach (beats[0].samples[i]) check_value(beats[0].samples[i], 0, "illegal beat sample");
    beats.delete();
    model.expect_reads(cmd, 0, Width, Height, 8, reads_none);
    check_value(reads_none.size(), 0, "reads of an illegal command");
  endtask

  // BEAT ORDER
  task automatic beat_order();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    pdl_mc_exp_beat_t beats[$];
    int unsigned n, width;
    picture = picture_of(8);
    picture.fill_random(3);
    // 20x8: luma rows of 8, 8, 4 samples, chroma rows of 8, 2
    cmd = uni(4, 8, 20, 8, 3, -5);
    model.expect_beats(cmd, Width, Height, 8, beats);
    check_value(beats.size(), 8 * 3 + 2 * 4 * 2, "beats of 20x8");
    n = 0;
    for (int plane = 0; plane < 3; plane++) begin
      width = plane == 0 ? 20 : 10;
      for (int unsigned row = 0; row < (plane == 0 ? 8 : 4); row++) begin
        for (int unsigned col = 0; col < width; col += 8) begin
          check(beats[n].plane == plane && beats[n].row == row && beats[n].col == col &&
                beats[n].count == (width - col < 8 ? width - col : 8) && beats[n].id == 8'h5a &&
                !beats[n].err && beats[n].status == 0 && beats[n].last == (n == beats.size() - 1),
                $sformatf("beat %0d: %s", n, beat_string(beats[n])));
          for (int i = beats[n].count; i < 8; i++)
            check_value(beats[n].samples[i], 0, "sample past count");
          n++;
        end
      end
    end

    // 4x8: chroma rows of 2 samples
    beats.delete();
    model.expect_beats(uni(0, 0, 4, 8, 0, 0), Width, Height, 8, beats);
    check_value(beats.size(), 8 + 4 + 4, "beats of 4x8");
    check_value(beats[8].count, 2, "count of a 2-sample chroma row");
    check_value(beats[15].last, 1, "last beat of 4x8");
  endtask

  // READ ERRORS
  // PU 8x8 at (16, 8), vector 0: the luma window is columns 13 to 27 and rows 5
  // to 19. An error in luma block (6, 1), columns 24 to 27 and rows 4 to 7,
  // flags beats whose rows row to row + 7 reach plane row 7: rows 0 to 2. The
  // Cr window is columns 7 to 13 and rows 3 to 9; Cr block (3, 2), columns 12
  // to 15 and rows 8 to 11, flags Cr rows 2 and 3.
  task automatic read_errors();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    pdl_mc_exp_beat_t beats[$];
    picture = picture_of(8);
    picture.fill_random(9);
    cmd = uni(16, 8, 8, 8, 0, 0);

    model.add_error_block(0, 0, 6, 1);
    model.add_error_block(0, 2, 3, 2);
    model.add_error_block(0, 1, 0, 0);  // outside the window, never read
    model.expect_beats(cmd, Width, Height, 8, beats);
    check_value(beats.size(), 16, "beats with errors");
    foreach (beats[n]) begin
      bit expected;
      expected = beats[n].plane == 0 ? beats[n].row <= 2 :
                 beats[n].plane == 2 ? beats[n].row >= 2 : 0;
      check_value(beats[n].err, expected, $sformatf("err of %s", beat_string(beats[n])));
    end
    check_value(beats[15].status, 1, "status with an error block read");
    // Outputs sit at columns 16 to 23 and rows 8 to 15, outside the block
    check_value(beats[0].samples[7], picture.get(0, 23, 8), "sample beside an error block");

    // An error block the PU does not read leaves the status clear
    model.clear_error_blocks();
    model.add_error_block(0, 1, 0, 0);
    beats.delete();
    model.expect_beats(cmd, Width, Height, 8, beats);
    foreach (beats[n]) check_value(beats[n].err, 0, "err with an unread error block");
    check_value(beats[15].status, 0, "status with an unread error block");

    // Luma block (4, 2) lies under outputs (0..3, 0..3), which read zero.
    // Beat row r reads plane rows 5 + r to 12 + r, so rows 0 to 6 reach
    // rows 8 to 11 and are flagged, row 7 is not.
    model.clear_error_blocks();
    model.add_error_block(0, 0, 4, 2);
    beats.delete();
    model.expect_beats(cmd, Width, Height, 8, beats);
    check_value(beats[0].samples[0], 0, "sample in an error block");
    check_value(beats[0].samples[4], picture.get(0, 20, 8), "sample beside an error block");
    foreach (beats[n])
      check_value(beats[n].err, beats[n].plane == 0 && beats[n].row <= 6,
                  $sformatf("err of %s", beat_string(beats[n])));

    // Blocks met only by the first or the last window column of a beat. With
    // mv.x = 4 the luma window is columns 14 to 28, and block (7, 2) holds
    // column 28 alone. With mv.x = 8 it is columns 15 to 29, and block (3, 2)
    // holds column 15 alone. Rows 8 to 11 flag beat rows 0 to 6 as above. The
    // Cb window of mv.x = 24 is columns 10 to 16, and Cb block (4, 1) holds
    // column 16 alone and rows 4 to 7, which Cb beat rows 0 to 3 all reach
    // (rows 3 + r to 6 + r).
    model.clear_error_blocks();
    model.add_error_block(0, 0, 7, 2);
    beats.delete();
    model.expect_beats(uni(16, 8, 8, 8, 4, 0), Width, Height, 8, beats);
    foreach (beats[n])
      check_value(beats[n].err, beats[n].plane == 0 && beats[n].row <= 6,
                  $sformatf("err with the last column in an error block: %s", beat_string(beats[n])));
    model.clear_error_blocks();
    model.add_error_block(0, 0, 3, 2);
    beats.delete();
    model.expect_beats(uni(16, 8, 8, 8, 8, 0), Width, Height, 8, beats);
    foreach (beats[n])
      check_value(beats[n].err, beats[n].plane == 0 && beats[n].row <= 6,
                  $sformatf("err with the first column in an error block: %s", beat_string(beats[n])));
    model.clear_error_blocks();
    model.add_error_block(0, 1, 4, 1);
    beats.delete();
    model.expect_beats(uni(16, 8, 8, 8, 24, 0), Width, Height, 8, beats);
    foreach (beats[n])
      check_value(beats[n].err, beats[n].plane == 1,
                  $sformatf("err with the last chroma column in an error block: %s",
                            beat_string(beats[n])));

    // A slot with no picture answers every block with an error
    model.clear_error_blocks();
    model.set_picture(5, null);
    cmd.list[0].slot = 5;
    beats.delete();
    model.expect_beats(cmd, Width, Height, 8, beats);
    foreach (beats[n]) begin
      check_value(beats[n].err, 1, "err of an empty slot");
      foreach (beats[n].samples[i]) check_value(beats[n].samples[i], 0, "sample of an empty slot");
    end
    check_value(beats[15].status, 1, "status of an empty slot");
  endtask

  // STANDARD CASES
  // A second reading of the interpolation, as the standard splits it: the
  // integer case shifted, one-dimensional sums over reference samples, and
  // the two-stage sum only when both fractions are non-zero. Random pictures,
  // shapes and vectors, every predSample compared with the model's.
  localparam int LumaTaps[4][8] = '{
      '{0, 0, 0, 64, 0, 0, 0, 0},
      '{-1, 4, -10, 58, 17, -5, 1, 0},
      '{-1, 4, -11, 40, 40, -11, 4, -1},
      '{0, 1, -5, 17, 58, -10, 4, -1}
  };
  localparam int ChromaTaps[8][4] = '{
      '{0, 64, 0, 0},
      '{-2, 58, 10, -2},
      '{-4, 54, 16, -2},
      '{-6, 46, 28, -4},
      '{-4, 36, 36, -4},
      '{-4, 28, 46, -6},
      '{-2, 16, 54, -4},
      '{-2, 10, 58, -2}
  };

  function automatic int reference(pdl_mc_picture picture, int plane, int x, int y);
    int last_x = picture.plane_width[plane] - 1;
    int last_y = picture.plane_height[plane] - 1;
    x = x < 0 ? 0 : x > last_x ? last_x : x;
    y = y < 0 ? 0 : y > last_y ? last_y : y;
    return picture.get(plane, x, y);
  endfunction

  function automatic int coefficient(int plane, int fraction, int k);
    return plane == 0 ? LumaTaps[fraction][k] : ChromaTaps[fraction][k];
  endfunction

  function automatic int standard_pred(pdl_mc_picture picture, int plane, int x_int, int y_int,
                                       int fx, int fy);
    int taps = plane == 0 ? 8 : 4;
    int back = plane == 0 ? 3 : 1;
    int shift1 = picture.depth - 8;
    int sum, row_sum;
    if (fx == 0 && fy == 0) return reference(picture, plane, x_int, y_int) << (14 - picture.depth);
    sum = 0;
    if (fy == 0) begin
      for (int k = 0; k < taps; k++)
        sum += coefficient(plane, fx, k) * reference(picture, plane, x_int - back + k, y_int);
      return sum >>> shift1;
    end
    if (fx == 0) begin
      for (int k = 0; k < taps; k++)
        sum += coefficient(plane, fy, k) * reference(picture, plane, x_int, y_int - back + k);
      return sum >>> shift1;
    end
    for (int r = 0; r < taps; r++) begin
      row_sum = 0;
      for (int k = 0; k < taps; k++)
        row_sum += coefficient(plane, fx, k) *
                   reference(picture, plane, x_int - back + k, y_int - back + r);
      sum += coefficient(plane, fy, r) * (row_sum >>> shift1);
    end
    return sum >>> 6;
  endfunction

  task automatic standard_cases();
    pdl_mc_picture picture;
    pdl_mc_cmd_t cmd;
    pdl_mc_window_t window;
    int pred[];
    int mv_x, mv_y, x_int, y_int, fx, fy, w, h, expected;
    int unsigned mismatches_before;
    void'($urandom(31));
    for (int d = 0; d < 2; d++) begin
      picture = picture_of(d == 0 ? 8 : 10);
      for (int n = 0; n < 200; n++) begin
        if (n % 50 == 0) picture.fill_random(1000 + n + d);
        if (n % 50 == 25) picture.fill_pattern(n % 100 == 25 ? pdl_mc_picture::PatternExtremeHigh :
                                               pdl_mc_picture::PatternExtremeLow);
        w = 4 * $urandom_range(16, 1);
        h = 4 * $urandom_range(Height / 4, 1);
        if (w * h < 32) w = 8;
        mv_x = $urandom_range(7) == 0 ? int'($urandom_range(65535)) - 32768 :
                                        int'($urandom_range(160)) - 80;
        mv_y = $urandom_range(7) == 0 ? int'($urandom_range(65535)) - 32768 :
                                        int'($urandom_range(160)) - 80;
        cmd = uni(4 * $urandom_range((Width - w) / 4), 4 * $urandom_range((Height - h) / 4), w, h,
                  mv_x, mv_y);
        mismatches_before = failures;
        for (int plane = 0; plane < 3; plane++) begin
          window = model.window_of(cmd, 0, plane, Width, Height);
          model.predict(window, picture.depth, pred);
          for (int j = 0; j < int'(window.h); j++) begin
            for (int i = 0; i < int'(window.w); i++) begin
              if (plane == 0) begin
                x_int = int'(cmd.x) + (mv_x >>> 2) + i;
                y_int = int'(cmd.y) + (mv_y >>> 2) + j;
                fx = mv_x & 3;
                fy = mv_y & 3;
              end else begin
                x_int = int'(cmd.x) / 2 + (mv_x >>> 3) + i;
                y_int = int'(cmd.y) / 2 + (mv_y >>> 3) + j;
                fx = mv_x & 7;
                fy = mv_y & 7;
              end
              expected = standard_pred(picture, plane, x_int, y_int, fx, fy);
              if (failures == mismatches_before)
                check_value(pred[j*window.w+i], expected,
                            $sformatf("standard case %0d bit mv (%0d, %0d) plane %0d (%0d, %0d)",
                                      picture.depth, mv_x, mv_y, plane, i, j));
              else checks++;
            end
          end
        end
      end
    end
  endtask

  // RAW PICTURES
  // A 16x8 source written here, one byte per sample at 8 bits and two
  // little-endian bytes at 10, then cropped to 8x4 by load
  function automatic int unsigned raw_value(int unsigned depth, int plane, int x, int y);
    return (plane * 97 + x * 13 + y * 29 + (depth == 10 ? 700 : 0)) % (1 << depth);
  endfunction

  task automatic raw_pictures();
    pdl_mc_picture picture;
    string path;
    int fd;
    for (int d = 0; d < 2; d++) begin
      int unsigned depth = d == 0 ? 8 : 10;
      path = $sformatf("pdl_mc_ref_selftest_%0d.yuv", depth);
      fd = $fopen(path, "wb");
      check(fd != 0, {"cannot write ", path});
      if (fd == 0) continue;
      for (int plane = 0; plane < 3; plane++)
        for (int y = 0; y < (plane == 0 ? 8 : 4); y++)
          for (int x = 0; x < (plane == 0 ? 16 : 8); x++) begin
            int unsigned value = raw_value(depth, plane, x, y);
            $fwrite(fd, "%c", 8'(value));
            if (depth == 10) $fwrite(fd, "%c", 8'(value >> 8));
          end
      $fclose(fd);

      picture = new(8, 4, depth);
      check(picture.load(path, 16, 8), $sformatf("load of %0d-bit raw picture", depth));
      for (int plane = 0; plane < 3; plane++)
        for (int y = 0; y < (plane == 0 ? 4 : 2); y++)
          for (int x = 0; x < (plane == 0 ? 8 : 4); x++)
            check_value(picture.get(plane, x, y), raw_value(depth, plane, x, y),
                        $sformatf("raw %0d bit plane %0d (%0d, %0d)", depth, plane, x, y));

      // Too short a file and too large a crop both fail
      $display("pdl_mc_ref_selftest: the two load errors reported next are made on purpose");
      picture = new(8, 4, depth);
      check(!picture.load(path, 16, 16), "load of a short raw picture fails");
      picture = new(32, 8, depth);
      check(!picture.load(path, 16, 8), "load of a larger picture fails");
    end
  endtask

  initial begin
    model = new();
    integer_vectors();
    luma_fractions();
    chroma_fractions();
    weighting();
    weighting_commands();
    widest();
    edges();
    legality();
    beat_order();
    read_errors();
    standard_cases();
    raw_pictures();
    check_value(model.range_errors, 0, "model range errors");
    check_value(model.usage_errors, 0, "model usage errors");
    if (checks < 500) begin
      failures++;
      $display("FAIL: only %0d checks ran", checks);
    end
    $display("pdl_mc_ref_selftest: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "pdl_mc_ref_selftest failed");
    $finish;
  end
endmodule
