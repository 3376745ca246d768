// Bi-predicted motion-compensation reads of one picture, dealt to the read
// ports in decode order. Vectors are in quarter luma samples.
class pdl_rd_trace;
  int unsigned width;
  int unsigned height;
  int unsigned num_ports;
  int unsigned ref_slots[2];
  bit          smooth;
  int unsigned band_first = 0;  // first CTU row of the walk
  int unsigned band_rows = 0;  // CTU rows walked, 0 for the whole picture

  localparam int NodeSpacing = 64;
  localparam int GlobalRange = 32 * 4;
  localparam int LocalRange = 16 * 4;
  localparam int JitterRange = 4;
  localparam int VectorLimit = 64 * 4;

  // MOTION FIELD
  int global_x[2];
  int global_y[2];
  int node_x  [2][];
  int node_y  [2][];
  int nodes_across;
  int nodes_down;

  // RESULT
  pdl_rd_req_t requests[][$];
  int unsigned blocks_16 = 0;
  int unsigned blocks_8 = 0;
  longint unsigned total = 0;
  int          vector_min = 0;
  int          vector_max = 0;
  int          last_line = 0;  // lowest reference luma line read

  function new(int unsigned width, int unsigned height, int unsigned num_ports,
               int unsigned first_slot, int unsigned second_slot, bit smooth);
    this.width = width;
    this.height = height;
    this.num_ports = num_ports;
    ref_slots[0] = first_slot;
    ref_slots[1] = second_slot;
    this.smooth = smooth;
    requests = new[num_ports];
  endfunction

  static function int floor_div(int value, int divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  static function int uniform(int range);
    return $urandom_range(2 * range, 0) - range;
  endfunction

  static function int clip(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function void draw_field();
    nodes_across = int'(width) / NodeSpacing + 2;
    nodes_down = int'(height) / NodeSpacing + 2;
    for (int list = 0; list < 2; list++) begin
      global_x[list] = uniform(GlobalRange);
      global_y[list] = uniform(GlobalRange);
      node_x[list] = new[nodes_across * nodes_down];
      node_y[list] = new[nodes_across * nodes_down];
      foreach (node_x[list][n]) begin
        node_x[list][n] = uniform(LocalRange);
        node_y[list][n] = uniform(LocalRange);
      end
    end
  endfunction

  // Bilinear field at a luma position, rounded to quarter samples
  function int local_field(int list, bit vertical, int x, int y);
    int column = x / NodeSpacing, line = y / NodeSpacing;
    int fx = x % NodeSpacing, fy = y % NodeSpacing;
    int a, b, c, d, sum;
    int index = line * nodes_across + column;
    if (vertical) begin
      a = node_y[list][index];
      b = node_y[list][index+1];
      c = node_y[list][index+nodes_across];
      d = node_y[list][index+nodes_across+1];
    end else begin
      a = node_x[list][index];
      b = node_x[list][index+1];
      c = node_x[list][index+nodes_across];
      d = node_x[list][index+nodes_across+1];
    end
    sum = a * (NodeSpacing - fx) * (NodeSpacing - fy) + b * fx * (NodeSpacing - fy) +
        c * (NodeSpacing - fx) * fy + d * fx * fy;
    return floor_div(sum + NodeSpacing * NodeSpacing / 2, NodeSpacing * NodeSpacing);
  endfunction

  function void vector(int list, int region_x, int region_y, output int mv_x, output int mv_y);
    if (smooth) begin
      mv_x = global_x[list] + local_field(list, 0, region_x + 8, region_y + 8) +
          uniform(JitterRange);
      mv_y = global_y[list] + local_field(list, 1, region_x + 8, region_y + 8) +
          uniform(JitterRange);
    end else begin
      mv_x = uniform(VectorLimit);
      mv_y = uniform(VectorLimit);
    end
    mv_x = clip(mv_x, -VectorLimit, VectorLimit);
    mv_y = clip(mv_y, -VectorLimit, VectorLimit);
    if (mv_x < vector_min) vector_min = mv_x;
    if (mv_y < vector_min) vector_min = mv_y;
    if (mv_x > vector_max) vector_max = mv_x;
    if (mv_y > vector_max) vector_max = mv_y;
  endfunction

  // Every 4x4 block that a clipped window of one plane touches, in raster order
  function void window(int unsigned port, int unsigned slot, int unsigned plane, int first_x,
                       int first_y, int size, int plane_width, int plane_height);
    int last_x = clip(first_x + size - 1, 0, plane_width - 1);
    int last_y = clip(first_y + size - 1, 0, plane_height - 1);
    pdl_rd_req_t request;
    first_x = clip(first_x, 0, plane_width - 1);
    first_y = clip(first_y, 0, plane_height - 1);
    if (plane == 0 && last_y > last_line) last_line = last_y;
    if (plane != 0 && 2 * last_y + 1 > last_line) last_line = 2 * last_y + 1;
    for (int y = first_y / 4; y <= last_y / 4; y++) begin
      for (int x = first_x / 4; x <= last_x / 4; x++) begin
        request.slot = SlotW'(slot);
        request.plane = pdl_plane_e'(plane);
        request.x = BlkXW'(x);
        request.y = BlkYW'(y);
        requests[port].push_back(request);
        total++;
      end
    end
  endfunction

  // Lowest reference luma line that a window of the walk can reach. A luma window ends 4
  // lines below its block and a chroma window 3 luma lines below, moved by the vector.
  function int line_limit();
    int reach = smooth ? GlobalRange + LocalRange + JitterRange : VectorLimit;
    int band_end = band_rows == 0 ? int'(height) : int'(band_first + band_rows) * 64;
    if (reach > VectorLimit) reach = VectorLimit;
    return clip(band_end + 3 + (reach + 3) / 4, 0, int'(height) - 1);
  endfunction

  function void prediction_block(int unsigned port, int x, int y, int size, int region_x,
                                 int region_y);
    int mv_x, mv_y;
    for (int list = 0; list < 2; list++) begin
      vector(list, region_x, region_y, mv_x, mv_y);
      window(port, ref_slots[list], 0, x + floor_div(mv_x, 4) - 3, y + floor_div(mv_y, 4) - 3,
             size + 7, width, height);
      for (int plane = 1; plane <= 2; plane++)
        window(port, ref_slots[list], plane, x / 2 + floor_div(mv_x, 8) - 1,
               y / 2 + floor_div(mv_y, 8) - 1, size / 2 + 3, width / 2, height / 2);
    end
  endfunction

  function void build();
    int unsigned port = 0;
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
            prediction_block(port, region_x, region_y, 16, region_x, region_y);
            port = (port + 1) % num_ports;
            blocks_16++;
            continue;
          end
          for (int q = 0; q < 4; q++) begin
            x = region_x + 8 * (q & 1);
            y = region_y + 8 * (q >> 1);
            if (x + 8 > int'(width) || y + 8 > int'(height)) continue;
            prediction_block(port, x, y, 8, region_x, region_y);
            port = (port + 1) % num_ports;
            blocks_8++;
          end
        end
      end
    end
  endfunction
endclass
