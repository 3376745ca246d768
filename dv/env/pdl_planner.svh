// Chooses block ranges for one context writing the rows of one picture in
// order, so that chosen page or bank boundaries fall inside the last block of
// a row. With one context and one picture the stream is linear in the
// chain-logical address: rows start on a word, and a block that crosses a page
// end goes on at the start of the next page. Rows must hold no filler.
class pdl_planner;
  pdl_geometry     geometry;
  longint unsigned boundaries[$];
  int unsigned     straddle_rows[$];  // row whose last block crosses each boundary
  longint unsigned end_position;

  function new(pdl_geometry geometry);
    this.geometry = geometry;
  endfunction

  function longint unsigned pad(longint unsigned bits);
    return (bits + WordBits - 1) / WordBits * WordBits;
  endfunction

  // Gives the row range bits for about wanted bits in all, the last block
  // full range when asked, and returns the exact size of the row
  function longint unsigned fill_row(pdl_picture picture, int unsigned row,
                                     longint unsigned wanted, bit last_full);
    int unsigned positions[$];
    int unsigned depth, count, others, r;
    longint unsigned base, extra, used;
    depth = geometry.depth;
    geometry.row_positions(row, positions);
    count = positions.size();
    base = longint'(geometry.stream_length()) * depth;
    extra = wanted > base ? (wanted - base) / 16 : 0;
    if (last_full) extra = extra > depth ? extra - depth : 0;
    others = last_full ? count - 1 : count;
    used = 0;
    foreach (positions[i]) begin
      if (last_full && i == count - 1) r = depth;
      else r = int'(extra / others) + (i < int'(extra % others) ? 1 : 0);
      if (r > depth) r = depth;
      used += r;
      picture.planned_r[pdl_picture::key(positions[i] >> 20, (positions[i] >> 10) & 10'h3FF,
                                         positions[i] & 10'h3FF)] = r;
    end
    return base + 16 * used;
  endfunction

  // Plans every row from the first data bit; returns 0 if a boundary missed
  // the last block of its row
  function bit plan(pdl_picture picture, longint unsigned start);
    longint unsigned position, remaining, low, high, middle, wanted, size, row_min, row_max;
    int unsigned target, depth, count;
    bit ok;
    depth = geometry.depth;
    count = geometry.stream_length();
    row_min = longint'(count) * depth;
    row_max = row_min * 17;
    low = longint'(count - 1) * depth + 1;
    high = longint'(count - 1) * depth * 17;
    middle = (low + high) / 2;
    position = start;
    target = 0;
    ok = 1;
    straddle_rows.delete();
    for (int unsigned row = 0; row < geometry.height_ctus; row++) begin
      if (target >= boundaries.size()) begin
        size = fill_row(picture, row, row_min + 16 * $urandom_range(count * depth, 0), 0);
      end else begin
        remaining = boundaries[target] - position;
        if (remaining <= high) begin
          wanted = remaining > low ? (remaining - low) / 16 * 16 + low - 1 + 17 * depth : 0;
          size = fill_row(picture, row, wanted, 1);
          if (size - 17 * depth >= remaining || size <= remaining) ok = 0;
          straddle_rows.push_back(row);
          target++;
        end else begin
          wanted = remaining - middle;
          if (wanted < row_min) wanted = row_min;
          if (wanted > row_max) wanted = row_max;
          size = fill_row(picture, row, wanted, 0);
        end
      end
      position += pad(size);
    end
    end_position = position;
    return ok && target == boundaries.size();
  endfunction
endclass
