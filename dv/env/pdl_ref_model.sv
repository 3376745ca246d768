// Reference model of the compressed layout: compression, packing into
// chain-logical words, page takes, address and trailer words, row commits
// and read back through the address table.
//
// Members beyond the scoreboard interface:
//   position(row, index, plane, x, y)      stream position of a CTU row, 1 when inside the picture
//   row_blocks()                           stream positions per CTU row, fillers included
//   decompress(bits, bd10, r)              inverse of compress()
//   was_written(slot, plane, x, y)         the block has been written since allocation
//   takes[$], commits[$]                   page takes and commits in the order they were made
//   plan_r(count, fixed_bits, target, rs)  R values that steer a stream to a page offset
//   stream_position(ctx, slot)             page offset where the context's next block starts
//   page_chain[], page_number[], page_bit[]  open page of each context
//   missing_reads                          words read_block needed but did not find
//   chain_overflows                        page takes past the last chain bank
//   beats_seen, word_log[$]                beats given to write_beat, and with log_words set,
//                                          every stored word with the beat that completed it
class pdl_ref_model;

  typedef enum int {
    BeatOk,
    BeatOrderErr,
    BeatSlotErr
  } beat_result_e;

  typedef struct {
    int unsigned slot;
    int unsigned ctx;
    int unsigned chain;
    int unsigned page;
  } take_t;

  typedef struct {
    int unsigned slot;
    int unsigned row;
    int unsigned beat;  // index of the commit beat in acceptance order
  } commit_t;

  typedef struct {
    int unsigned slot;
    int unsigned chain;
    int unsigned addr;
    int unsigned beat;
  } word_t;

  // BUILD
  int unsigned bank_offset_bits;
  int unsigned bank_pages;
  int unsigned num_ctx;

  // GEOMETRY
  int unsigned ctu_size;
  int unsigned width;
  int unsigned height;
  int unsigned bit_depth;
  int unsigned width_ctus;
  int unsigned height_ctus;
  int unsigned groups_per_ctu;
  int unsigned words_per_row;  // group words plus the trailer
  int unsigned table_word_count;
  int unsigned table_page_count;

  // SLOT STATE
  bit               allocated      [NumSlots];
  int unsigned      current_chain  [NumSlots];
  int unsigned      free_page      [NumSlots];
  int unsigned      taken_pages    [NumSlots];
  bit               committed      [NumSlots][MaxRows];
  logic [127:0]     store          [NumSlots][longint unsigned];
  longint unsigned  row_store_keys [NumSlots][MaxRows][$];
  logic [15:0][9:0] written        [NumSlots][longint unsigned];

  // CONTEXT STATE
  bit           row_open   [];
  int unsigned  row_slot   [];
  int unsigned  row_index  [];
  int unsigned  next_pos   [];  // next stream position of the open row
  bit           page_open  [];
  int unsigned  page_slot  [];
  int unsigned  page_chain [];
  int unsigned  page_number[];
  int unsigned  page_bit   [];  // bit position in the open page, 0 to 32,768
  logic [127:0] residue    [];
  logic [31:0]  group_addr [];
  logic [95:0]  group_r    [];
  logic [31:0]  row_end    [];

  // LOGS
  take_t       takes  [$];
  commit_t     commits[$];
  int unsigned missing_reads;
  int unsigned chain_overflows;
  int unsigned beats_seen;
  bit          log_words;
  word_t       word_log[$];

  function new(int unsigned bank_offset_bits, int unsigned bank_pages, int unsigned num_ctx);
    this.bank_offset_bits = bank_offset_bits;
    this.bank_pages = bank_pages;
    this.num_ctx = num_ctx;
    row_open = new[num_ctx];
    row_slot = new[num_ctx];
    row_index = new[num_ctx];
    next_pos = new[num_ctx];
    page_open = new[num_ctx];
    page_slot = new[num_ctx];
    page_chain = new[num_ctx];
    page_number = new[num_ctx];
    page_bit = new[num_ctx];
    residue = new[num_ctx];
    group_addr = new[num_ctx];
    group_r = new[num_ctx];
    row_end = new[num_ctx];
    for (int c = 0; c < int'(num_ctx); c++) clear_context(c);
    for (int s = 0; s < NumSlots; s++) allocated[s] = 0;
    missing_reads = 0;
    chain_overflows = 0;
    beats_seen = 0;
    log_words = 0;
    set_geometry(16, 16, 16, 0);
  endfunction

  // CONFIGURATION

  function void set_geometry(int unsigned ctu_size, int unsigned width, int unsigned height,
                             bit bd10);
    this.ctu_size = ctu_size;
    this.width = width;
    this.height = height;
    bit_depth = bd10 ? 10 : 8;
    width_ctus = (width + ctu_size - 1) / ctu_size;
    height_ctus = (height + ctu_size - 1) / ctu_size;
    groups_per_ctu = (ctu_size / 16) * (ctu_size / 16);
    words_per_row = width_ctus * groups_per_ctu + 1;
    table_word_count = height_ctus * words_per_row;
    table_page_count = (table_word_count + PageWords - 1) / PageWords;
  endfunction

  function int unsigned table_pages();
    return table_page_count;
  endfunction

  function int unsigned row_blocks();
    return GroupBlocks * groups_per_ctu * width_ctus;
  endfunction

  // SLOT LIFECYCLE

  function void allocate(int unsigned slot);
    forget_slot(slot);
    allocated[slot] = 1;
    current_chain[slot] = 0;
    free_page[slot] = table_page_count;
  endfunction

  function void release_slot(int unsigned slot);
    forget_slot(slot);
    allocated[slot] = 0;
    for (int c = 0; c < int'(num_ctx); c++) begin
      if ((row_open[c] && row_slot[c] == slot) || (page_open[c] && page_slot[c] == slot))
        clear_context(c);
    end
  endfunction

  function void forget_slot(int unsigned slot);
    store[slot].delete();
    written[slot].delete();
    for (int r = 0; r < MaxRows; r++) begin
      committed[slot][r] = 0;
      row_store_keys[slot][r].delete();
    end
    current_chain[slot] = 0;
    free_page[slot] = table_page_count;
    taken_pages[slot] = 0;
  endfunction

  function void clear_context(int unsigned ctx);
    row_open[ctx] = 0;
    row_slot[ctx] = 0;
    row_index[ctx] = 0;
    next_pos[ctx] = 0;
    page_open[ctx] = 0;
    page_slot[ctx] = 0;
    page_chain[ctx] = 0;
    page_number[ctx] = 0;
    page_bit[ctx] = 0;
    residue[ctx] = '0;
    group_addr[ctx] = '0;
    group_r[ctx] = '0;
    row_end[ctx] = '0;
  endfunction

  // STREAM ORDER

  // Position index of a CTU row: group = index / 24 (CTU column times groups
  // per CTU plus the 16x16 unit in z-order), then 16 luma, 4 Cb, 4 Cr blocks.
  function bit position(int unsigned row, int unsigned index, output int unsigned plane,
                        output int unsigned x, output int unsigned y);
    int unsigned group, col, unit, member, unit_x, unit_y, sub_x, sub_y, luma_x, luma_y;
    group = index / GroupBlocks;
    member = index % GroupBlocks;
    col = group / groups_per_ctu;
    unit = group % groups_per_ctu;
    unit_x = 0;
    unit_y = 0;
    for (int b = 0; b < 3; b++) begin
      unit_x |= ((unit >> (2 * b)) & 1) << b;
      unit_y |= ((unit >> (2 * b + 1)) & 1) << b;
    end
    luma_x = col * ctu_size + unit_x * 16;
    luma_y = row * ctu_size + unit_y * 16;
    if (member < 16) begin
      sub_x = (member & 1) | ((member >> 1) & 2);
      sub_y = ((member >> 1) & 1) | ((member >> 2) & 2);
      plane = 0;
      x = luma_x / 4 + sub_x;
      y = luma_y / 4 + sub_y;
      return x * 4 < width && y * 4 < height;
    end
    plane = member < 20 ? 1 : 2;
    x = luma_x / 8 + ((member - 16) & 1);
    y = luma_y / 8 + (((member - 16) >> 1) & 1);
    return x * 4 < width / 2 && y * 4 < height / 2;
  endfunction

  // Inverse of position() for a block inside the picture
  function void locate(int unsigned plane, int unsigned x, int unsigned y, output int unsigned row,
                       output int unsigned group, output int unsigned member);
    int unsigned luma_x, luma_y, unit_x, unit_y, unit, sub_x, sub_y;
    luma_x = plane == 0 ? x * 4 : x * 8;
    luma_y = plane == 0 ? y * 4 : y * 8;
    row = luma_y / ctu_size;
    unit_x = (luma_x % ctu_size) / 16;
    unit_y = (luma_y % ctu_size) / 16;
    unit = 0;
    for (int b = 0; b < 3; b++) begin
      unit |= ((unit_x >> b) & 1) << (2 * b);
      unit |= ((unit_y >> b) & 1) << (2 * b + 1);
    end
    group = (luma_x / ctu_size) * groups_per_ctu + unit;
    if (plane == 0) begin
      sub_x = x % 4;
      sub_y = y % 4;
      member = (sub_x & 1) | ((sub_y & 1) << 1) | ((sub_x & 2) << 1) | ((sub_y & 2) << 2);
    end else begin
      member = (plane == 1 ? 16 : 20) + (x % 2) + 2 * (y % 2);
    end
  endfunction

  function bit inside_picture(int unsigned plane, int unsigned x, int unsigned y);
    if (plane == 0) return x * 4 < width && y * 4 < height;
    if (plane <= 2) return x * 4 < width / 2 && y * 4 < height / 2;
    return 0;
  endfunction

  // COMPRESSION

  function void compress(logic [15:0][9:0] samples, bit bd10, output logic [169:0] bits,
                         output int unsigned size, output int unsigned r);
    int unsigned depth, lowest, highest, range_bits;
    int unsigned value[16];
    depth = bd10 ? 10 : 8;
    for (int j = 0; j < 16; j++) value[j] = int'(samples[j]) & ((1 << depth) - 1);
    lowest = value[0];
    highest = value[0];
    for (int j = 1; j < 16; j++) begin
      if (value[j] < lowest) lowest = value[j];
      if (value[j] > highest) highest = value[j];
    end
    range_bits = 0;
    for (int unsigned spread = highest - lowest; spread != 0; spread >>= 1) range_bits++;
    bits = 170'(lowest);
    for (int j = 0; j < 16; j++) bits |= 170'(value[j] - lowest) << (depth + j * range_bits);
    size = depth + 16 * range_bits;
    r = range_bits;
  endfunction

  function logic [15:0][9:0] masked(logic [15:0][9:0] samples);
    logic [15:0][9:0] result;
    for (int j = 0; j < 16; j++) result[j] = bit_depth == 10 ? samples[j] : {2'b0, samples[j][7:0]};
    return result;
  endfunction

  function logic [15:0][9:0] decompress(logic [169:0] bits, bit bd10, int unsigned r);
    int unsigned depth, lowest;
    logic [15:0][9:0] samples;
    depth = bd10 ? 10 : 8;
    lowest = int'(bits[9:0]) & ((1 << depth) - 1);
    for (int j = 0; j < 16; j++)
      samples[j] = 10'(lowest + (int'(bits >> (depth + j * r)) & ((1 << r) - 1)));
    return samples;
  endfunction

  // WORD STORE

  function longint unsigned word_key(int unsigned chain, int unsigned addr);
    return (longint'(chain) << 32) | longint'(addr);
  endfunction

  function void store_word(int unsigned slot, int unsigned row, int unsigned chain,
                           int unsigned addr, logic [127:0] data);
    longint unsigned key = word_key(chain, addr);
    if (!store[slot].exists(key)) row_store_keys[slot][row].push_back(key);
    store[slot][key] = data;
    if (log_words) word_log.push_back('{slot: slot, chain: chain, addr: addr, beat: beats_seen - 1});
  endfunction

  function bit has_word(int unsigned slot, int unsigned chain, int unsigned addr);
    return store[slot].exists(word_key(chain, addr));
  endfunction

  function logic [127:0] get_word(int unsigned slot, int unsigned chain, int unsigned addr);
    longint unsigned key = word_key(chain, addr);
    if (!store[slot].exists(key)) return '0;
    return store[slot][key];
  endfunction

  function void row_words(int unsigned slot, int unsigned row, ref int unsigned chains[$],
                          ref int unsigned addrs[$]);
    chains.delete();
    addrs.delete();
    foreach (row_store_keys[slot][row][k]) begin
      chains.push_back(int'(row_store_keys[slot][row][k] >> 32));
      addrs.push_back(int'(row_store_keys[slot][row][k] & 64'hFFFF_FFFF));
    end
  endfunction

  function bit row_committed(int unsigned slot, int unsigned row);
    return row < MaxRows && committed[slot][row];
  endfunction

  function int unsigned watermark(int unsigned slot);
    int unsigned rows = 0;
    while (rows < height_ctus && committed[slot][rows]) rows++;
    return rows;
  endfunction

  function int unsigned pages_taken(int unsigned slot);
    return taken_pages[slot];
  endfunction

  function int unsigned chain_len_used(int unsigned slot);
    return allocated[slot] ? current_chain[slot] + 1 : 0;
  endfunction

  // PACKING

  function logic [31:0] context_address(int unsigned ctx);
    return 32'((longint'(page_chain[ctx]) << bank_offset_bits) +
               longint'(page_number[ctx]) * PageBits + page_bit[ctx]);
  endfunction

  function void take_page(int unsigned ctx, int unsigned slot);
    take_t entry;
    if (free_page[slot] >= bank_pages) begin
      current_chain[slot]++;
      free_page[slot] = 0;
      if (current_chain[slot] >= ChainLen) chain_overflows++;
    end
    entry.slot = slot;
    entry.ctx = ctx;
    entry.chain = current_chain[slot];
    entry.page = free_page[slot];
    takes.push_back(entry);
    free_page[slot]++;
    taken_pages[slot]++;
    page_open[ctx] = 1;
    page_slot[ctx] = slot;
    page_chain[ctx] = entry.chain;
    page_number[ctx] = entry.page;
    page_bit[ctx] = 0;
    residue[ctx] = '0;
  endfunction

  // Appends bits to the open page, which must have room for them
  function void emit(int unsigned ctx, logic [169:0] data, int unsigned count);
    int unsigned fill, chunk_bits;
    logic [127:0] chunk;
    while (count > 0) begin
      fill = page_bit[ctx] % WordBits;
      chunk_bits = count < WordBits - fill ? count : WordBits - fill;
      chunk = data[127:0];
      if (chunk_bits < WordBits) chunk &= (128'(1) << chunk_bits) - 1;
      residue[ctx] |= chunk << fill;
      data >>= chunk_bits;
      count -= chunk_bits;
      page_bit[ctx] += chunk_bits;
      if (page_bit[ctx] % WordBits == 0) begin
        store_word(page_slot[ctx], row_index[ctx], page_chain[ctx],
                   page_number[ctx] * PageWords + page_bit[ctx] / WordBits - 1, residue[ctx]);
        residue[ctx] = '0;
      end
    end
  endfunction

  // Places one block at the context's stream position and returns its bit address
  function logic [31:0] place_block(int unsigned ctx, int unsigned slot, logic [169:0] bits,
                                    int unsigned size);
    logic [31:0] start;
    int unsigned head;
    if (page_open[ctx] && page_slot[ctx] == slot && page_bit[ctx] + size <= PageBits) begin
      start = context_address(ctx);
      emit(ctx, bits, size);
    end else if (page_open[ctx] && page_slot[ctx] == slot && page_bit[ctx] < PageBits) begin
      start = context_address(ctx);
      head = PageBits - page_bit[ctx];
      emit(ctx, bits, head);
      take_page(ctx, slot);
      emit(ctx, bits >> head, size - head);
    end else begin
      take_page(ctx, slot);
      start = context_address(ctx);
      emit(ctx, bits, size);
    end
    return start;
  endfunction

  // Places the block at the open row's next position and writes the group
  // word after the 24th block of a group
  function void append(int unsigned ctx, logic [169:0] bits, int unsigned size, int unsigned r);
    int unsigned slot, index, member;
    logic [31:0] start;
    slot = row_slot[ctx];
    index = next_pos[ctx];
    member = index % GroupBlocks;
    start = place_block(ctx, slot, bits, size);
    if (member == 0) begin
      group_addr[ctx] = start;
      group_r[ctx] = '0;
    end
    group_r[ctx][4*member+:4] = 4'(r);
    if (member == GroupBlocks - 1)
      store_word(slot, row_index[ctx], 0, row_index[ctx] * words_per_row + index / GroupBlocks,
                 {group_r[ctx], group_addr[ctx]});
    // A split last block ends in its new page, wherever that page is
    if (index == row_blocks() - 1) row_end[ctx] = context_address(ctx);
    next_pos[ctx] = index + 1;
  endfunction

  function void append_fillers(int unsigned ctx);
    int unsigned plane, x, y;
    while (next_pos[ctx] < row_blocks() && !position(row_index[ctx], next_pos[ctx], plane, x, y))
      append(ctx, '0, bit_depth, 0);
  endfunction

  // WRITE PORT

  function bit row_open_elsewhere(int unsigned slot, int unsigned row);
    for (int c = 0; c < int'(num_ctx); c++)
      if (row_open[c] && row_slot[c] == slot && row_index[c] == row) return 1;
    return 0;
  endfunction

  function beat_result_e write_beat(pdl_wr_beat_t beat);
    int unsigned ctx, slot, plane, x, y, row, rows_per_ctu;
    logic [169:0] bits;
    int unsigned size, r;
    ctx = int'(beat.ctx);
    slot = int'(beat.slot);
    rows_per_ctu = ctu_size / 4;
    beats_seen++;
    if (!allocated[slot]) return BeatSlotErr;
    if (ctx >= num_ctx) return BeatOrderErr;

    // Commit
    if (beat.commit) begin
      row = int'(beat.y);
      if (!row_open[ctx] || row_slot[ctx] != slot || row_index[ctx] != row ||
          next_pos[ctx] != row_blocks())
        return BeatOrderErr;
      if (page_bit[ctx] % WordBits != 0) begin
        store_word(slot, row, page_chain[ctx], page_number[ctx] * PageWords +
                   page_bit[ctx] / WordBits, residue[ctx]);
        page_bit[ctx] += WordBits - page_bit[ctx] % WordBits;
        residue[ctx] = '0;
      end
      store_word(slot, row, 0, row * words_per_row + width_ctus * groups_per_ctu,
                 {96'b0, row_end[ctx]});
      committed[slot][row] = 1;
      commits.push_back('{slot: slot, row: row, beat: beats_seen - 1});
      row_open[ctx] = 0;
      return BeatOk;
    end

    // Order check
    if (!row_open[ctx]) begin
      row = int'(beat.y) / rows_per_ctu;
      if (beat.plane != PlaneY || beat.x != 0 || int'(beat.y) % rows_per_ctu != 0 ||
          row >= height_ctus || committed[slot][row] || row_open_elsewhere(slot, row))
        return BeatOrderErr;
      row_open[ctx] = 1;
      row_slot[ctx] = slot;
      row_index[ctx] = row;
      next_pos[ctx] = 0;
    end else begin
      if (row_slot[ctx] != slot || next_pos[ctx] >= row_blocks()) return BeatOrderErr;
      void'(position(row_index[ctx], next_pos[ctx], plane, x, y));
      if (int'(beat.plane) != plane || int'(beat.x) != x || int'(beat.y) != y)
        return BeatOrderErr;
    end

    // Block and the fillers that follow it
    compress(beat.samples, bit_depth == 10, bits, size, r);
    written[slot][position_key(int'(beat.plane), int'(beat.x), int'(beat.y))] =
        masked(beat.samples);
    append(ctx, bits, size, r);
    append_fillers(ctx);
    return BeatOk;
  endfunction

  // STEERING

  // R values for the next count real blocks such that their sizes plus
  // fixed_bits sum to the smallest total congruent to target modulo 32,768.
  // Returns 0 when no such choice exists.
  function bit plan_r(int unsigned count, int unsigned fixed_bits, int unsigned target,
                      ref int unsigned rs[$]);
    longint unsigned base, total, extra;
    rs.delete();
    base = longint'(count) * bit_depth + fixed_bits;
    total = target % PageBits;
    while (total < base) total += PageBits;
    if ((total - base) % 16 != 0) return 0;
    extra = (total - base) / 16;
    if (extra > longint'(count) * bit_depth) return 0;
    for (int i = 0; i < int'(count); i++) begin
      rs.push_back(int'(extra / count) + (i < int'(extra % count) ? 1 : 0));
    end
    return 1;
  endfunction

  // Open-page bit position the context's next block would start from
  function int unsigned stream_position(int unsigned ctx, int unsigned slot);
    if (!page_open[ctx] || page_slot[ctx] != slot || page_bit[ctx] >= PageBits) return 0;
    return page_bit[ctx];
  endfunction

  // READ BACK

  function longint unsigned position_key(int unsigned plane, int unsigned x, int unsigned y);
    return (longint'(plane) << 40) | (longint'(x) << 20) | longint'(y);
  endfunction

  function logic [15:0][9:0] last_written(int unsigned slot, int unsigned plane, int unsigned x,
                                          int unsigned y);
    longint unsigned key = position_key(plane, x, y);
    if (!written[slot].exists(key)) return '0;
    return written[slot][key];
  endfunction

  function bit was_written(int unsigned slot, int unsigned plane, int unsigned x, int unsigned y);
    return written[slot].exists(position_key(plane, x, y));
  endfunction

  // Reads count bits (at most 170) at a chain-logical bit address
  function logic [169:0] read_bits(int unsigned slot, logic [31:0] addr, int unsigned count);
    logic [383:0] window;
    int unsigned chain, offset, word, first_bit;
    logic [169:0] result;
    chain = int'(addr >> bank_offset_bits);
    offset = int'(addr & ((32'(1) << bank_offset_bits) - 1));
    word = offset / WordBits;
    first_bit = offset % WordBits;
    window = '0;
    for (int w = 0; w < 3; w++) begin
      if (w * WordBits < first_bit + count) begin
        if (!has_word(slot, chain, word + w)) missing_reads++;
        window[w*WordBits+:WordBits] = get_word(slot, chain, word + w);
      end
    end
    result = 170'(window >> first_bit);
    if (count < 170) result &= (170'(1) << count) - 1;
    return result;
  endfunction

  // Locates a block with the group word and its successor. A block that does
  // not end inside the group's first page continues at bit 0 of the page
  // holding the successor's address, at its distance past the first page.
  function bit read_block(int unsigned slot, int unsigned plane, int unsigned x, int unsigned y,
                          output logic [15:0][9:0] samples);
    int unsigned row, group, member, index, offset, size, head, page_offset;
    logic [127:0] group_word, successor_word;
    logic [31:0] group_start, second_page;
    logic [169:0] bits, tail;
    int unsigned block_r[GroupBlocks];
    samples = '0;
    if (!allocated[slot] || !inside_picture(plane, x, y)) return 0;

    locate(plane, x, y, row, group, member);
    index = row * words_per_row + group;
    if (!has_word(slot, 0, index) || !has_word(slot, 0, index + 1)) missing_reads++;
    group_word = get_word(slot, 0, index);
    successor_word = get_word(slot, 0, index + 1);
    group_start = group_word[31:0];
    second_page = successor_word[31:0] & ~32'(PageBits - 1);
    for (int j = 0; j < GroupBlocks; j++) block_r[j] = int'(group_word[32+4*j+:4]);

    offset = 0;
    for (int j = 0; j < int'(member); j++) offset += bit_depth + 16 * block_r[j];
    size = bit_depth + 16 * block_r[member];
    page_offset = int'(group_start % PageBits);

    if (page_offset + offset + size <= PageBits) begin
      bits = read_bits(slot, group_start + 32'(offset), size);
    end else if (page_offset + offset < PageBits) begin
      head = PageBits - page_offset - offset;
      bits = read_bits(slot, group_start + 32'(offset), head);
      tail = read_bits(slot, second_page, size - head);
      bits |= tail << head;
    end else begin
      bits = read_bits(slot, second_page + 32'(page_offset + offset - PageBits), size);
    end
    samples = decompress(bits, bit_depth == 10, block_r[member]);
    return 1;
  endfunction

endclass
