package pdl_mc_ref_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;

  // EXPECTED BEAT
  typedef struct {
    int unsigned id;
    int unsigned plane;
    int unsigned row;
    int unsigned col;
    int unsigned count;
    bit          err;
    bit          last;
    int unsigned status;
    int unsigned samples[McLanes];
  } pdl_mc_exp_beat_t;

  // One list and plane of a command, in the samples of that plane
  typedef struct {
    int unsigned slot;
    int unsigned plane;
    int          ox;  // window origin
    int          oy;
    int unsigned fx;
    int unsigned fy;
    int unsigned w;  // PU size in the plane
    int unsigned h;
    int unsigned pw;  // plane size
    int unsigned ph;
    int unsigned taps;  // 8 luma, 4 chroma
  } pdl_mc_window_t;

  function automatic pdl_mc_exp_beat_t beat_from10(pdl_mc_beat10_t beat);
    pdl_mc_exp_beat_t result;
    result.id = beat.id;
    result.plane = beat.plane;
    result.row = beat.row;
    result.col = beat.col;
    result.count = beat.count;
    result.err = beat.err;
    result.last = beat.last;
    result.status = beat.status;
    for (int i = 0; i < McLanes; i++) result.samples[i] = beat.samples[i];
    return result;
  endfunction

  function automatic pdl_mc_exp_beat_t beat_from8(pdl_mc_beat8_t beat);
    pdl_mc_exp_beat_t result;
    result.id = beat.id;
    result.plane = beat.plane;
    result.row = beat.row;
    result.col = beat.col;
    result.count = beat.count;
    result.err = beat.err;
    result.last = beat.last;
    result.status = beat.status;
    for (int i = 0; i < McLanes; i++) result.samples[i] = beat.samples[i];
    return result;
  endfunction

  function automatic bit beats_equal(pdl_mc_exp_beat_t a, pdl_mc_exp_beat_t b);
    if (a.id != b.id || a.plane != b.plane || a.row != b.row || a.col != b.col ||
        a.count != b.count || a.err != b.err || a.last != b.last || a.status != b.status)
      return 0;
    for (int i = 0; i < McLanes; i++) if (a.samples[i] != b.samples[i]) return 0;
    return 1;
  endfunction

  function automatic string beat_string(pdl_mc_exp_beat_t beat);
    string text;
    text = $sformatf("id %0d plane %0d row %0d col %0d count %0d err %0b last %0b status %0d [",
                     beat.id, beat.plane, beat.row, beat.col, beat.count, beat.err, beat.last,
                     beat.status);
    for (int i = 0; i < McLanes; i++) text = {text, $sformatf(i == 0 ? "%0d" : " %0d", beat.samples[i])};
    return {text, "]"};
  endfunction

  // PICTURE
  class pdl_mc_picture;
    typedef enum int {
      PatternFlat,
      PatternRampX,     // value + column * step
      PatternRampY,     // value + row * step
      PatternRampXY,    // value + (column + row) * step
      PatternStepX,     // low left of column boundary, high from it
      PatternStepY,     // low above row boundary, high from it
      PatternChecker,   // 0 and max in squares of boundary samples
      PatternExtremeHigh,
      PatternExtremeLow
    } pattern_e;

    int unsigned width;  // luma samples
    int unsigned height;
    int unsigned depth;
    int unsigned plane_width[3];
    int unsigned plane_height[3];
    shortint unsigned samples_of[3][];

    function new(int unsigned width, int unsigned height, int unsigned depth);
      this.width = width;
      this.height = height;
      this.depth = depth;
      plane_width[0] = width;
      plane_height[0] = height;
      plane_width[1] = width / 2;
      plane_height[1] = height / 2;
      plane_width[2] = width / 2;
      plane_height[2] = height / 2;
      for (int p = 0; p < 3; p++) samples_of[p] = new[plane_width[p] * plane_height[p]];
    endfunction

    function int unsigned max_value();
      return (1 << depth) - 1;
    endfunction

    function int unsigned get(int unsigned plane, int unsigned x, int unsigned y);
      return samples_of[plane][y*plane_width[plane]+x];
    endfunction

    function void set(int unsigned plane, int unsigned x, int unsigned y, int unsigned value);
      samples_of[plane][y*plane_width[plane]+x] = shortint'(value & max_value());
    endfunction

    // Samples of one 4x4 block in raster order, sample 0 in the lowest bits
    function logic [BlockSamples-1:0][SampleW-1:0] block(int unsigned plane, int unsigned bx,
                                                         int unsigned by);
      logic [BlockSamples-1:0][SampleW-1:0] result;
      for (int j = 0; j < BlockSamples; j++)
        result[j] = SampleW'(get(plane, bx * 4 + j % 4, by * 4 + j / 4));
      return result;
    endfunction

    // RANDOM CONTENT
    // A private xorshift generator keeps the content of a seed the same
    // whatever else the simulation draws.
    function void fill_random(longint unsigned seed);
      longint unsigned state;
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      for (int p = 0; p < 3; p++) begin
        foreach (samples_of[p][i]) begin
          state ^= state << 13;
          state ^= state >> 7;
          state ^= state << 17;
          samples_of[p][i] = shortint'((state >> 20) % (max_value() + 1));
        end
      end
    endfunction

    // PATTERNS
    // Chroma planes take the same pattern on their own coordinates.
    function void fill_pattern(pattern_e pattern, int unsigned value = 0, int unsigned step = 1,
                               int unsigned boundary = 1, int unsigned high = 0);
      int unsigned result;
      for (int p = 0; p < 3; p++) begin
        for (int unsigned y = 0; y < plane_height[p]; y++) begin
          for (int unsigned x = 0; x < plane_width[p]; x++) begin
            case (pattern)
              PatternFlat: result = value;
              PatternRampX: result = value + x * step;
              PatternRampY: result = value + y * step;
              PatternRampXY: result = value + (x + y) * step;
              PatternStepX: result = x < boundary ? value : high;
              PatternStepY: result = y < boundary ? value : high;
              PatternChecker: result = ((x / boundary + y / boundary) % 2) == 0 ? 0 : max_value();
              PatternExtremeHigh: result = extreme(x, y, 0);
              default: result = extreme(x, y, 1);
            endcase
            set(p, x, y, result);
          end
        end
      end
    endfunction

    // Signs of the half-sample luma taps, repeated every 8 samples. An output
    // at a position of 3 mod 8 in both axes sees max where a product is
    // positive and 0 where it is negative, which gives the largest
    // predSample (or the smallest, inverted).
    static function bit half_tap_positive(int unsigned position);
      int unsigned k = position % 8;
      return k == 1 || k == 3 || k == 4 || k == 6;
    endfunction

    function int unsigned extreme(int unsigned x, int unsigned y, bit invert);
      return ((half_tap_positive(x) == half_tap_positive(y)) ^ invert) ? max_value() : 0;
    endfunction

    // RAW YUV
    // Crops the top left of a raw 4:2:0 picture of source_width x
    // source_height, one byte per sample at 8 bits and two little-endian bytes
    // at 10 bits (yuv420p and yuv420p10le).
    function bit load(string path, int unsigned source_width, int unsigned source_height);
      int fd, status, low, high, bytes;
      longint unsigned plane_base, line_base;
      int unsigned source_plane_width, source_plane_height;
      bytes = depth > 8 ? 2 : 1;
      if (width > source_width || height > source_height) begin
        $display("ERROR: picture %0dx%0d is larger than %s", width, height, path);
        return 0;
      end
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        $display("ERROR: cannot open %s", path);
        return 0;
      end
      plane_base = 0;
      for (int p = 0; p < 3; p++) begin
        source_plane_width = p == 0 ? source_width : source_width / 2;
        source_plane_height = p == 0 ? source_height : source_height / 2;
        for (int unsigned y = 0; y < plane_height[p]; y++) begin
          line_base = plane_base + longint'(y) * source_plane_width * bytes;
          status = $fseek(fd, line_base, 0);
          for (int unsigned x = 0; x < plane_width[p]; x++) begin
            low = $fgetc(fd);
            high = bytes == 2 ? $fgetc(fd) : 0;
            if (status != 0 || low < 0 || high < 0) begin
              $display("ERROR: %s is too short", path);
              $fclose(fd);
              return 0;
            end
            if (((high << 8) | low) > int'(max_value())) begin
              $display("ERROR: %s holds a sample above %0d bits", path, depth);
              $fclose(fd);
              return 0;
            end
            set(p, x, y, (high << 8) | low);
          end
        end
        plane_base += longint'(source_plane_width) * source_plane_height * bytes;
      end
      $fclose(fd);
      return 1;
    endfunction
  endclass

  // REFERENCE MODEL
  class pdl_mc_ref_model;
    pdl_mc_picture pictures[NumSlots];  // null reads as an error answer
    bit            error_blocks[longint unsigned];

    // A test fails when either count is not zero
    longint unsigned range_errors = 0;
    longint unsigned usage_errors = 0;

    // Extremes seen since construction
    int inter_min = 0;
    int inter_max = 0;
    int pred_min = 0;
    int pred_max = 0;

    // TAP TABLES
    static function int luma_tap(int unsigned fraction, int unsigned k);
      int taps[4][8] = '{
          '{0, 0, 0, 64, 0, 0, 0, 0},
          '{-1, 4, -10, 58, 17, -5, 1, 0},
          '{-1, 4, -11, 40, 40, -11, 4, -1},
          '{0, 1, -5, 17, 58, -10, 4, -1}
      };
      return taps[fraction][k];
    endfunction

    static function int chroma_tap(int unsigned fraction, int unsigned k);
      int taps[8][4] = '{
          '{0, 64, 0, 0},
          '{-2, 58, 10, -2},
          '{-4, 54, 16, -2},
          '{-6, 46, 28, -4},
          '{-4, 36, 36, -4},
          '{-4, 28, 46, -6},
          '{-2, 16, 54, -4},
          '{-2, 10, 58, -2}
      };
      return taps[fraction][k];
    endfunction

    static function int clamp(int value, int low, int high);
      return value < low ? low : value > high ? high : value;
    endfunction

    static function int clip(longint value, int unsigned bit_depth);
      longint top = (longint'(1) << bit_depth) - 1;
      return int'(value < 0 ? 0 : value > top ? top : value);
    endfunction

    static function longint unsigned block_key(int unsigned slot, int unsigned plane,
                                               int unsigned bx, int unsigned by);
      return (longint'(slot) << 40) | (longint'(plane) << 32) | (longint'(bx) << 16) | by;
    endfunction

    // PICTURES AND ERROR BLOCKS
    function void set_picture(int unsigned slot, pdl_mc_picture picture);
      pictures[slot] = picture;
    endfunction

    function void add_error_block(int unsigned slot, int unsigned plane, int unsigned bx,
                                  int unsigned by);
      error_blocks[block_key(slot, plane, bx, by)] = 1;
    endfunction

    function void clear_error_blocks();
      error_blocks.delete();
    endfunction

    // A slot without a picture answers every block with an error
    function bit is_error_block(int unsigned slot, int unsigned plane, int unsigned bx,
                                int unsigned by);
      return pictures[slot] == null || error_blocks.exists(block_key(slot, plane, bx, by));
    endfunction

    // The answer of the memory to one read
    function void answer(int unsigned slot, int unsigned plane, int unsigned bx, int unsigned by,
                         output bit err, output logic [BlockSamples-1:0][SampleW-1:0] samples);
      err = is_error_block(slot, plane, bx, by);
      samples = '0;
      if (!err) samples = pictures[slot].block(plane, bx, by);
    endfunction

    function void usage_error(string message);
      usage_errors++;
      $display("ERROR: pdl_mc_ref_model: %s", message);
    endfunction

    // LEGALITY
    function bit legal(pdl_mc_cmd_t cmd, int unsigned pic_width, int unsigned pic_height,
                       int unsigned bit_depth);
      int unsigned w = cmd.w;
      int unsigned h = cmd.h;
      bit both = cmd.list[0].pred && cmd.list[1].pred;
      if (bit_depth != 8 && bit_depth != 10) usage_error($sformatf("bit depth %0d", bit_depth));
      if (w % 4 != 0 || w < 4 || w > 64) return 0;
      if (h % 4 != 0 || h < 4 || h > 64) return 0;
      if (w * h < 32) return 0;
      if (cmd.x % 4 != 0 || cmd.y % 4 != 0) return 0;
      if (cmd.x + w > pic_width || cmd.y + h > pic_height) return 0;
      if (!cmd.list[0].pred && !cmd.list[1].pred) return 0;
      if (both && w * h < 64) return 0;
      if (cmd.explicit) begin
        for (int l = 0; l < 2; l++) begin
          if (!cmd.list[l].pred) continue;
          for (int c = 0; c < 3; c++) if (cmd.list[l].wt[c].weight < -128) return 0;
        end
      end
      return 1;
    endfunction

    // WINDOW
    function pdl_mc_window_t window_of(pdl_mc_cmd_t cmd, int unsigned list, int unsigned plane,
                                       int unsigned pic_width, int unsigned pic_height);
      pdl_mc_window_t window;
      int mv_x = cmd.list[list].mv.x;
      int mv_y = cmd.list[list].mv.y;
      window.slot = cmd.list[list].slot;
      window.plane = plane;
      if (plane == 0) begin
        window.ox = int'(cmd.x) + (mv_x >>> 2) - 3;
        window.oy = int'(cmd.y) + (mv_y >>> 2) - 3;
        window.fx = mv_x & 3;
        window.fy = mv_y & 3;
        window.w = cmd.w;
        window.h = cmd.h;
        window.pw = pic_width;
        window.ph = pic_height;
        window.taps = 8;
      end else begin
        window.ox = int'(cmd.x / 2) + (mv_x >>> 3) - 1;
        window.oy = int'(cmd.y / 2) + (mv_y >>> 3) - 1;
        window.fx = mv_x & 7;
        window.fy = mv_y & 7;
        window.w = cmd.w / 2;
        window.h = cmd.h / 2;
        window.pw = pic_width / 2;
        window.ph = pic_height / 2;
        window.taps = 4;
      end
      return window;
    endfunction

    // Plane column and row of window sample (c, r)
    function int unsigned window_x(pdl_mc_window_t window, int c);
      return clamp(window.ox + c, 0, window.pw - 1);
    endfunction

    function int unsigned window_y(pdl_mc_window_t window, int r);
      return clamp(window.oy + r, 0, window.ph - 1);
    endfunction

    function bit window_err(pdl_mc_window_t window, int c, int r);
      return is_error_block(window.slot, window.plane, window_x(window, c) / 4,
                            window_y(window, r) / 4);
    endfunction

    function int window_sample(pdl_mc_window_t window, int c, int r);
      int unsigned x = window_x(window, c);
      int unsigned y = window_y(window, r);
      if (is_error_block(window.slot, window.plane, x / 4, y / 4)) return 0;
      return pictures[window.slot].get(window.plane, x, y);
    endfunction

    // Blocks of the clamped window in read order
    function void window_reads(pdl_mc_window_t window, ref pdl_rd_req_t reads[$]);
      pdl_rd_req_t request;
      int unsigned bx0 = window_x(window, 0) / 4;
      int unsigned bx1 = window_x(window, window.w + window.taps - 2) / 4;
      int unsigned by0 = window_y(window, 0) / 4;
      int unsigned by1 = window_y(window, window.h + window.taps - 2) / 4;
      for (int unsigned by = by0; by <= by1; by++) begin
        for (int unsigned bx = bx0; bx <= bx1; bx++) begin
          request.slot = SlotW'(window.slot);
          request.plane = pdl_plane_e'(window.plane);
          request.x = BlkXW'(bx);
          request.y = BlkYW'(by);
          reads.push_back(request);
        end
      end
    endfunction

    // INTERPOLATION
    // predSamples of one window, pred[j * w + i]. Every job runs both stages,
    // the identity tap standing in for a zero fraction.
    function void predict(pdl_mc_window_t window, int unsigned bit_depth, ref int pred[]);
      int unsigned shift1 = bit_depth - 8;
      int unsigned rows = window.h + window.taps - 1;
      int inter[];
      longint sum;
      if (pictures[window.slot] == null) begin
        pred = new[window.w * window.h];
        foreach (pred[n]) pred[n] = 0;
        return;
      end
      if (pictures[window.slot].depth != bit_depth ||
          pictures[window.slot].plane_width[window.plane] != window.pw ||
          pictures[window.slot].plane_height[window.plane] != window.ph)
        usage_error($sformatf("picture of slot %0d is %0dx%0d at %0d bits, geometry %0dx%0d at %0d",
                              window.slot, pictures[window.slot].width,
                              pictures[window.slot].height, pictures[window.slot].depth,
                              window.plane == 0 ? window.pw : window.pw * 2,
                              window.plane == 0 ? window.ph : window.ph * 2, bit_depth));

      // Horizontal stage
      inter = new[window.w * rows];
      for (int r = 0; r < int'(rows); r++) begin
        for (int i = 0; i < int'(window.w); i++) begin
          sum = 0;
          for (int k = 0; k < int'(window.taps); k++)
            sum += longint'(tap(window, window.fx, k)) * window_sample(window, i + k, r);
          sum = sum >>> shift1;
          check_inter(sum);
          inter[r*window.w+i] = int'(sum);
        end
      end

      // Vertical stage
      pred = new[window.w * window.h];
      for (int j = 0; j < int'(window.h); j++) begin
        for (int i = 0; i < int'(window.w); i++) begin
          sum = 0;
          for (int k = 0; k < int'(window.taps); k++)
            sum += longint'(tap(window, window.fy, k)) * inter[(j+k)*window.w+i];
          sum = sum >>> 6;
          check_pred(sum);
          pred[j*window.w+i] = int'(sum);
        end
      end
    endfunction

    function int tap(pdl_mc_window_t window, int unsigned fraction, int k);
      return window.taps == 8 ? luma_tap(fraction, k) : chroma_tap(fraction, k);
    endfunction

    function void check_inter(longint value);
      if (value < inter_min) inter_min = int'(value);
      if (value > inter_max) inter_max = int'(value);
      if (value < -32768 || value > 32767) begin
        range_errors++;
        $display("ERROR: pdl_mc_ref_model: horizontal result %0d outside 16 bits", value);
      end
    endfunction

    function void check_pred(longint value);
      if (value < pred_min) pred_min = int'(value);
      if (value > pred_max) pred_max = int'(value);
      if (value < -65536 || value > 65535) begin
        range_errors++;
        $display("ERROR: pdl_mc_ref_model: predSample %0d outside 17 bits", value);
      end
    endfunction

    // WEIGHTED PREDICTION
    static function int default_uni(int p, int unsigned bit_depth);
      return clip((longint'(p) + (longint'(1) << (13 - bit_depth))) >>> (14 - bit_depth), bit_depth);
    endfunction

    static function int default_bi(int p0, int p1, int unsigned bit_depth);
      return clip((longint'(p0) + p1 + (longint'(1) << (14 - bit_depth))) >>> (15 - bit_depth),
                  bit_depth);
    endfunction

    static function int explicit_uni(int p, int weight, int offset, int unsigned log2wd,
                                     int unsigned bit_depth);
      return clip(((longint'(p) * weight + (longint'(1) << (log2wd - 1))) >>> log2wd) + offset,
                  bit_depth);
    endfunction

    static function int explicit_bi(int p0, int p1, int weight0, int weight1, int offset0,
                                    int offset1, int unsigned log2wd, int unsigned bit_depth);
      return clip((longint'(p0) * weight0 + longint'(p1) * weight1 +
                   ((longint'(offset0) + offset1 + 1) <<< log2wd)) >>> (log2wd + 1), bit_depth);
    endfunction

    // EXPECTED BEATS
    function void expect_beats(pdl_mc_cmd_t cmd, int unsigned pic_width, int unsigned pic_height,
                               int unsigned bit_depth, ref pdl_mc_exp_beat_t beats[$]);
      pdl_mc_exp_beat_t beat;
      pdl_mc_window_t window[2];
      int pred[2][];
      bit uses[2];
      bit bi;
      bit read_error;
      int unsigned status;
      int unsigned log2wd;
      int unsigned first;

      if (!legal(cmd, pic_width, pic_height, bit_depth)) begin
        beat = empty_beat(cmd.id);
        beat.err = 1;
        beat.last = 1;
        beat.status = McIllegal;
        beats.push_back(beat);
        return;
      end

      uses[0] = cmd.list[0].pred;
      uses[1] = cmd.list[1].pred;
      bi = uses[0] && uses[1];
      read_error = 0;
      for (int l = 0; l < 2; l++) begin
        if (!uses[l]) continue;
        for (int plane = 0; plane < 3; plane++)
          if (window_read_error(window_of(cmd, l, plane, pic_width, pic_height))) read_error = 1;
      end
      status = read_error ? McReadErr : McDone;

      first = beats.size();
      for (int plane = 0; plane < 3; plane++) begin
        for (int l = 0; l < 2; l++) begin
          window[l] = window_of(cmd, l, plane, pic_width, pic_height);
          if (uses[l]) predict(window[l], bit_depth, pred[l]);
        end
        log2wd = (plane == 0 ? cmd.luma_denom : cmd.chroma_denom) + 14 - bit_depth;
        for (int unsigned row = 0; row < window[0].h; row++) begin
          for (int unsigned col = 0; col < window[0].w; col += McLanes) begin
            beat = empty_beat(cmd.id);
            beat.plane = plane;
            beat.row = row;
            beat.col = col;
            beat.count = window[0].w - col < McLanes ? window[0].w - col : McLanes;
            for (int l = 0; l < 2; l++)
              if (uses[l] && beat_read_error(window[l], col, beat.count, row)) beat.err = 1;
            for (int unsigned n = 0; n < beat.count; n++) begin
              int unsigned at = row * window[0].w + col + n;
              if (bi && !cmd.explicit)
                beat.samples[n] = default_bi(pred[0][at], pred[1][at], bit_depth);
              else if (bi)
                beat.samples[n] = explicit_bi(pred[0][at], pred[1][at],
                                              cmd.list[0].wt[plane].weight,
                                              cmd.list[1].wt[plane].weight,
                                              cmd.list[0].wt[plane].offset,
                                              cmd.list[1].wt[plane].offset, log2wd, bit_depth);
              else begin
                int unsigned l = uses[0] ? 0 : 1;
                if (!cmd.explicit) beat.samples[n] = default_uni(pred[l][at], bit_depth);
                else
                  beat.samples[n] = explicit_uni(pred[l][at], cmd.list[l].wt[plane].weight,
                                                 cmd.list[l].wt[plane].offset, log2wd, bit_depth);
              end
            end
            beats.push_back(beat);
          end
        end
      end
      beats[beats.size()-1].last = 1;
      beats[beats.size()-1].status = status;
      if (beats.size() == first) usage_error("legal command without beats");
    endfunction

    function pdl_mc_exp_beat_t empty_beat(int unsigned id);
      pdl_mc_exp_beat_t beat;
      beat.id = id;
      beat.plane = 0;
      beat.row = 0;
      beat.col = 0;
      beat.count = 0;
      beat.err = 0;
      beat.last = 0;
      beat.status = McDone;
      foreach (beat.samples[i]) beat.samples[i] = 0;
      return beat;
    endfunction

    // Window samples in columns col to col + count + T - 2 and rows row to
    // row + T - 1 decide the flag of a beat
    function bit beat_read_error(pdl_mc_window_t window, int unsigned col, int unsigned count,
                                 int unsigned row);
      for (int r = int'(row); r <= int'(row + window.taps - 1); r++)
        for (int c = int'(col); c <= int'(col + count + window.taps - 2); c++)
          if (window_err(window, c, r)) return 1;
      return 0;
    endfunction

    function bit window_read_error(pdl_mc_window_t window);
      pdl_rd_req_t reads[$];
      window_reads(window, reads);
      foreach (reads[n])
        if (is_error_block(reads[n].slot, reads[n].plane, reads[n].x, reads[n].y)) return 1;
      return 0;
    endfunction

    // EXPECTED READS
    // Blocks of one list in job order (luma, Cb, Cr), none for an illegal
    // command or a list that does not predict
    function void expect_reads(pdl_mc_cmd_t cmd, int unsigned list, int unsigned pic_width,
                               int unsigned pic_height, int unsigned bit_depth,
                               ref pdl_rd_req_t reads[$]);
      if (!legal(cmd, pic_width, pic_height, bit_depth) || !cmd.list[list].pred) return;
      for (int plane = 0; plane < 3; plane++)
        window_reads(window_of(cmd, list, plane, pic_width, pic_height), reads);
    endfunction

    function int unsigned read_count(pdl_mc_cmd_t cmd, int unsigned pic_width,
                                     int unsigned pic_height, int unsigned bit_depth);
      pdl_rd_req_t reads[$];
      for (int l = 0; l < 2; l++) expect_reads(cmd, l, pic_width, pic_height, bit_depth, reads);
      return reads.size();
    endfunction
  endclass

endpackage
