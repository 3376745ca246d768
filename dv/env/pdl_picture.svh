class pdl_picture;
  typedef enum int {
    ContentImage,
    ContentRandom,
    ContentFlat,
    ContentFull,
    ContentMixed,
    ContentPlanned
  } content_e;

  string       name;
  int unsigned width;
  int unsigned height;
  int unsigned depth;
  content_e    content;
  bit          upper_junk;  // random bits above the bit depth, which the block must ignore

  shortint unsigned samples_of[3][];
  int unsigned      plane_width[3];
  int unsigned      plane_height[3];

  int unsigned planned_r[longint unsigned];  // block range by position, planned content

  function new(string name, int unsigned width, int unsigned height, int unsigned depth,
               content_e content);
    this.name = name;
    this.width = width;
    this.height = height;
    this.depth = depth;
    this.content = content;
    upper_junk = 0;
    plane_width[0] = width;
    plane_height[0] = height;
    for (int p = 1; p < 3; p++) begin
      plane_width[p] = width / 2;
      plane_height[p] = height / 2;
    end
  endfunction

  static function longint unsigned key(int unsigned plane, int unsigned x, int unsigned y);
    return (longint'(plane) << 40) | (longint'(x) << 20) | longint'(y);
  endfunction

  // Crops the top left of a raw 4:2:0 picture of size source_width x
  // source_height, one byte per sample for 8 bits, two little-endian bytes for 10
  function bit load(string path, int unsigned source_width, int unsigned source_height);
    int fd, status, bytes, low, high;
    longint unsigned plane_base, line_base;
    int unsigned source_plane_width, source_plane_height;
    bytes = depth > 8 ? 2 : 1;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      pdl_log::error($sformatf("picture %s: cannot open %s", name, path));
      return 0;
    end
    if (width > source_width || height > source_height) begin
      pdl_log::error($sformatf("picture %s: %0dx%0d larger than %s", name, width, height, path));
      $fclose(fd);
      return 0;
    end
    plane_base = 0;
    for (int p = 0; p < 3; p++) begin
      source_plane_width = p == 0 ? source_width : source_width / 2;
      source_plane_height = p == 0 ? source_height : source_height / 2;
      samples_of[p] = new[plane_width[p] * plane_height[p]];
      for (int unsigned line = 0; line < plane_height[p]; line++) begin
        line_base = plane_base + longint'(line) * source_plane_width * bytes;
        status = $fseek(fd, line_base, 0);
        for (int unsigned column = 0; column < plane_width[p]; column++) begin
          low = $fgetc(fd);
          high = bytes == 2 ? $fgetc(fd) : 0;
          if (low < 0 || high < 0) begin
            pdl_log::error($sformatf("picture %s: %s is too short", name, path));
            $fclose(fd);
            return 0;
          end
          samples_of[p][line*plane_width[p]+column] = shortint'((high << 8) | low);
        end
      end
      plane_base += longint'(source_plane_width) * source_plane_height * bytes;
    end
    $fclose(fd);
    return 1;
  endfunction

  // Samples whose maximum minus minimum has exactly r significant bits
  function logic [15:0][9:0] block_with_range(int unsigned r);
    logic [15:0][9:0] result;
    int unsigned top, span, lowest, low_index, high_index;
    top = (1 << depth) - 1;
    if (r == 0) begin
      lowest = $urandom_range(top, 0);
      for (int j = 0; j < 16; j++) result[j] = 10'(lowest);
      return result;
    end
    span = r >= depth ? top : $urandom_range((1 << r) - 1, 1 << (r - 1));
    lowest = $urandom_range(top - span, 0);
    for (int j = 0; j < 16; j++) result[j] = 10'(lowest + $urandom_range(span, 0));
    low_index = $urandom_range(15, 0);
    high_index = (low_index + $urandom_range(15, 1)) % 16;
    result[low_index] = 10'(lowest);
    result[high_index] = 10'(lowest + span);
    return result;
  endfunction

  function logic [15:0][9:0] block(int unsigned plane, int unsigned x, int unsigned y);
    logic [15:0][9:0] result;
    int unsigned choice;
    case (content)
      ContentImage: begin
        for (int j = 0; j < 16; j++)
          result[j] = 10'(samples_of[plane][(y*4+j/4)*plane_width[plane]+x*4+j%4]);
      end
      ContentRandom: result = block_with_range($urandom_range(depth, 0));
      ContentFlat: result = block_with_range(0);
      ContentFull: result = block_with_range(depth);
      ContentMixed: begin
        choice = $urandom_range(3, 0);
        result = block_with_range(choice == 0 ? 0 : choice == 1 ? depth :
                                  $urandom_range(depth, 0));
      end
      default: begin
        if (planned_r.exists(key(plane, x, y))) result = block_with_range(planned_r[key(plane, x, y)]);
        else result = block_with_range(0);
      end
    endcase
    if (depth == 8 && upper_junk) begin
      for (int j = 0; j < 16; j++) result[j][9:8] = 2'($urandom);
    end
    return result;
  endfunction
endclass
