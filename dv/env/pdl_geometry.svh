class pdl_geometry;
  int unsigned ctu;
  int unsigned width;
  int unsigned height;
  bit          bd10;
  int unsigned depth;
  int unsigned width_ctus;
  int unsigned height_ctus;
  int unsigned groups_per_ctu;
  int unsigned row_words;
  int unsigned table_words;
  int unsigned table_pages;

  function new(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
    this.ctu = ctu;
    this.width = width;
    this.height = height;
    this.bd10 = bd10;
    depth = bd10 ? 10 : 8;
    width_ctus = (width + ctu - 1) / ctu;
    height_ctus = (height + ctu - 1) / ctu;
    groups_per_ctu = (ctu / 16) ** 2;
    row_words = width_ctus * groups_per_ctu + 1;
    table_words = height_ctus * row_words;
    table_pages = (table_words + PageWords - 1) / PageWords;
  endfunction

  function logic [1:0] ctu_code();
    return ctu == 16 ? Ctu16 : ctu == 32 ? Ctu32 : Ctu64;
  endfunction

  function int unsigned stream_length();
    return width_ctus * groups_per_ctu * GroupBlocks;
  endfunction

  // Block at stream position index of CTU row row; returns 1 inside the picture
  function bit position(int unsigned row, int unsigned index, output int unsigned plane,
                        output int unsigned x, output int unsigned y);
    int unsigned group, member, column, unit, unit_x, unit_y, left, top;
    group = index / GroupBlocks;
    member = index % GroupBlocks;
    column = group / groups_per_ctu;
    unit = group % groups_per_ctu;
    unit_x = (unit & 1) | ((unit >> 1) & 2) | ((unit >> 2) & 4);
    unit_y = ((unit >> 1) & 1) | ((unit >> 2) & 2) | ((unit >> 3) & 4);
    left = column * ctu + unit_x * 16;
    top = row * ctu + unit_y * 16;
    if (member < 16) begin
      plane = PlaneY;
      x = left / 4 + ((member & 1) | ((member >> 1) & 2));
      y = top / 4 + (((member >> 1) & 1) | ((member >> 2) & 2));
      return x * 4 < width && y * 4 < height;
    end
    plane = member < 20 ? PlaneCb : PlaneCr;
    x = left / 8 + ((member - 16) & 1);
    y = top / 8 + (((member - 16) >> 1) & 1);
    return x * 8 < width && y * 8 < height;
  endfunction

  // Real positions of a row in stream order, packed as plane, x, y
  function void row_positions(int unsigned row, ref int unsigned positions[$]);
    int unsigned plane, x, y;
    positions.delete();
    for (int unsigned index = 0; index < stream_length(); index++) begin
      if (position(row, index, plane, x, y)) positions.push_back((plane << 20) | (x << 10) | y);
    end
  endfunction
endclass
