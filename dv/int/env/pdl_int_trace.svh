// The frame store's motion trace as engine commands: one command per PU of the walk, with
// the trace's vectors. The block reads that the trace would make are kept, so that the
// engine's reads can be compared with them.
class pdl_int_trace extends pdl_rd_trace;
  pdl_mc_cmd_gen gen;
  pdl_mc_cmd_t   commands[$];
  int unsigned   uni_percent = 0;
  int unsigned   explicit_percent = 0;
  longint unsigned luma_samples = 0;

  function new(int unsigned width, int unsigned height, int unsigned first_slot,
               int unsigned second_slot, bit smooth, pdl_mc_cmd_gen gen);
    super.new(width, height, 1, first_slot, second_slot, smooth);
    this.gen = gen;
  endfunction

  function void command(int x, int y, int size, int region_x, int region_y);
    pdl_mc_cmd_t cmd = gen.base(x, y, size, size);
    int mv_x, mv_y;
    int dropped = -1;
    if ($urandom_range(99, 0) < uni_percent) dropped = $urandom_range(1, 0);
    for (int list = 0; list < 2; list++) begin
      vector(list, region_x, region_y, mv_x, mv_y);
      cmd.list[list].slot = SlotW'(ref_slots[list]);
      if (list == dropped) continue;
      gen.set_mv(cmd, list, mv_x, mv_y);
      window(0, ref_slots[list], 0, x + floor_div(mv_x, 4) - 3, y + floor_div(mv_y, 4) - 3,
             size + 7, width, height);
      for (int plane = 1; plane <= 2; plane++)
        window(0, ref_slots[list], plane, x / 2 + floor_div(mv_x, 8) - 1,
               y / 2 + floor_div(mv_y, 8) - 1, size / 2 + 3, width / 2, height / 2);
    end
    if (dropped >= 0) cmd.list[dropped].pred = 0;
    if ($urandom_range(99, 0) < explicit_percent) gen.random_weights(cmd);
    commands.push_back(cmd);
    luma_samples += size * size;
  endfunction

  // The walk of the frame store's trace
  function void build();
    int region_x, region_y, x, y;
    int band_end = band_rows == 0 ? int'(height) : int'(band_first + band_rows) * 64;
    draw_field();
    for (int ctu_y = int'(band_first) * 64; ctu_y < int'(height) && ctu_y < band_end; ctu_y += 64) begin
      for (int ctu_x = 0; ctu_x < int'(width); ctu_x += 64) begin
        for (int k = 0; k < 16; k++) begin
          region_x = ctu_x + 16 * ((k & 1) | ((k >> 1) & 2));
          region_y = ctu_y + 16 * (((k >> 1) & 1) | ((k >> 2) & 2));
          if (region_x >= int'(width) || region_y >= int'(height)) continue;
          if (region_x + 16 <= int'(width) && region_y + 16 <= int'(height) &&
              $urandom_range(1, 0) == 1) begin
            command(region_x, region_y, 16, region_x, region_y);
            blocks_16++;
            continue;
          end
          for (int q = 0; q < 4; q++) begin
            x = region_x + 8 * (q & 1);
            y = region_y + 8 * (q >> 1);
            if (x + 8 > int'(width) || y + 8 > int'(height)) continue;
            command(x, y, 8, region_x, region_y);
            blocks_8++;
          end
        end
      end
    end
  endfunction
endclass
