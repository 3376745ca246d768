package pdl_pack_tb_pkg;
  import pdl_pkg::*;
  import pdl_ref_pkg::*;

  typedef enum int {
    ContentMixed,
    ContentFlat,
    ContentFull
  } content_e;

  // Row cursors of the write contexts and block content
  class pack_stimulus;
    pdl_ref_model model;
    content_e     content;
    bit           row_open  [8];
    int unsigned  row_slot  [8];
    int unsigned  row_index [8];
    int unsigned  next_index[8];  // next stream position to consider

    function new(pdl_ref_model model);
      this.model = model;
      content = ContentMixed;
      foreach (row_open[c]) row_open[c] = 0;
    endfunction

    function logic [15:0][9:0] samples_with_r(int unsigned r);
      logic [15:0][9:0] samples;
      int unsigned depth, base;
      depth = model.bit_depth;
      base = $urandom_range((1 << depth) - (1 << r));
      for (int j = 0; j < 16; j++)
        samples[j] = 10'(base + (r == 0 ? 0 : $urandom_range((1 << r) - 1)));
      if (r > 0) begin
        samples[$urandom_range(7)] = 10'(base);
        samples[8+$urandom_range(7)] = 10'(base + (1 << (r - 1)) + $urandom_range((1 << (r - 1)) - 1));
      end
      // Bits above the depth are ignored by the block
      if (depth == 8) for (int j = 0; j < 16; j++) samples[j][9:8] = 2'($urandom_range(3));
      return samples;
    endfunction

    function int unsigned random_r();
      case (content)
        ContentFlat: return 0;
        ContentFull: return model.bit_depth;
        default: return $urandom_range(model.bit_depth);
      endcase
    endfunction

    function void open_row(int unsigned ctx, int unsigned slot, int unsigned row);
      row_open[ctx] = 1;
      row_slot[ctx] = slot;
      row_index[ctx] = row;
      next_index[ctx] = 0;
    endfunction

    // Stream position of the next real block of the open row, or row_blocks()
    function int unsigned next_real(int unsigned ctx);
      int unsigned plane, x, y, index;
      index = next_index[ctx];
      while (index < model.row_blocks() && !model.position(row_index[ctx], index, plane, x, y))
        index++;
      return index;
    endfunction

    function bit row_done(int unsigned ctx);
      return next_real(ctx) >= model.row_blocks();
    endfunction

    function pdl_wr_beat_t block(int unsigned ctx, int unsigned r);
      pdl_wr_beat_t beat;
      int unsigned plane, x, y, index;
      index = next_real(ctx);
      void'(model.position(row_index[ctx], index, plane, x, y));
      beat = '0;
      beat.ctx = 3'(ctx);
      beat.slot = 4'(row_slot[ctx]);
      beat.plane = pdl_plane_e'(plane);
      beat.x = 10'(x);
      beat.y = 10'(y);
      beat.samples = samples_with_r(r);
      next_index[ctx] = index + 1;
      return beat;
    endfunction

    function pdl_wr_beat_t commit(int unsigned ctx);
      pdl_wr_beat_t beat;
      beat = '0;
      beat.commit = 1;
      beat.ctx = 3'(ctx);
      beat.slot = 4'(row_slot[ctx]);
      beat.y = 10'(row_index[ctx]);
      row_open[ctx] = 0;
      return beat;
    endfunction

    // Real blocks and filler bits from the cursor up to the stream position
    // target, which must not come before the cursor
    function void count_to(int unsigned ctx, int unsigned target, output int unsigned reals,
                           output int unsigned filler_bits);
      int unsigned plane, x, y;
      reals = 0;
      filler_bits = 0;
      for (int unsigned index = next_index[ctx]; index < target; index++) begin
        if (model.position(row_index[ctx], index, plane, x, y)) reals++;
        else filler_bits += model.bit_depth;
      end
    endfunction
  endclass

endpackage
