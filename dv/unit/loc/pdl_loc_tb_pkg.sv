// Picture layout and bank contents for the locator unit testbench.
package pdl_loc_tb_pkg;

  import pdl_pkg::*;

  typedef logic [BlockSamples-1:0][SampleW-1:0] samples_t;

  // SPARSE BANK STORAGE
  class bank_store;
    logic [WordBits-1:0] words[longint unsigned];

    function longint unsigned key(int unsigned bank, int unsigned addr);
      return (longint'(bank) << 32) | longint'(addr);
    endfunction

    function bit has(int unsigned bank, int unsigned addr);
      return words.exists(key(bank, addr));
    endfunction

    function logic [WordBits-1:0] read(int unsigned bank, int unsigned addr);
      if (!words.exists(key(bank, addr))) return 'x;
      return words[key(bank, addr)];
    endfunction

    function void write_bit(int unsigned bank, int unsigned addr, int unsigned bit_index,
                            logic value);
      longint unsigned k = key(bank, addr);
      if (!words.exists(k)) words[k] = '0;
      words[k][bit_index] = value;
    endfunction

    function void write_word(int unsigned bank, int unsigned addr, logic [WordBits-1:0] value);
      words[key(bank, addr)] = value;
    endfunction

    function void erase_bank(int unsigned bank);
      longint unsigned k;
      longint unsigned doomed[$];
      if (words.first(k)) begin
        do begin if ((k >> 32) == longint'(bank)) doomed.push_back(k);
            end while (words.next(k));
      end
      foreach (doomed[i]) words.delete(doomed[i]);
    endfunction
  endclass

  // Where one block landed, for the corner-case counts
  typedef struct {
    samples_t    samples;
    int unsigned size;
    int unsigned index;        // table word of its group
    bit          split;        // runs from one page into the next
    bit          three_words;
    bit          two_banks;    // ends in another bank than its group's start
  } block_info_t;

  // ONE PICTURE, COMPRESSED AND LAID OUT
  class picture;
    // Geometry, shared by every slot
    int unsigned     ctu;
    int unsigned     width;
    int unsigned     height;
    int unsigned     bit_depth;
    int unsigned     width_ctus;
    int unsigned     height_ctus;
    int unsigned     groups_per_ctu;
    int unsigned     row_words;
    int unsigned     table_words;
    int unsigned     table_pages;

    // Banks
    int unsigned     offset_bits;
    int unsigned     bank_pages;
    int unsigned     slot;
    int unsigned     chain_bank                                                     [ChainLen];
    bank_store       store;

    // Page takes
    int unsigned     next_chain;
    int unsigned     next_page;
    int unsigned     skip_percent;  // another context takes pages before this one
    int unsigned     skip_max;
    bit              skip_at_row_end;  // also skip when a row's last block is split
    bit              split_row_end;  // place rows so that their last block is split
    longint unsigned row_last_blocks                                                [       $];

    // Open page of the writing context
    int unsigned     page_chain;
    int unsigned     page_number;
    int unsigned     page_bit;

    block_info_t     blocks[longint unsigned];
    int unsigned     pages_taken;
    int unsigned     bank_crossings;

    function new(int unsigned ctu, int unsigned width, int unsigned height, int unsigned bit_depth,
                 int unsigned offset_bits, int unsigned bank_pages);
      this.ctu = ctu;
      this.width = width;
      this.height = height;
      this.bit_depth = bit_depth;
      this.offset_bits = offset_bits;
      this.bank_pages = bank_pages;
      width_ctus = (width + ctu - 1) / ctu;
      height_ctus = (height + ctu - 1) / ctu;
      groups_per_ctu = (ctu / 16) * (ctu / 16);
      row_words = width_ctus * groups_per_ctu + 1;
      table_words = height_ctus * row_words;
      table_pages = (table_words + PageWords - 1) / PageWords;
      skip_percent = 0;
      skip_max = 1;
      skip_at_row_end = 0;
      split_row_end = 0;
    endfunction

    function longint unsigned block_key(int unsigned plane, int unsigned x, int unsigned y);
      return (longint'(plane) << 40) | (longint'(x) << 20) | longint'(y);
    endfunction

    function bit inside_picture(int unsigned plane, int unsigned x, int unsigned y);
      if (plane == 0) return x * 4 < width && y * 4 < height;
      return x * 4 < width / 2 && y * 4 < height / 2;
    endfunction

    // Block n (0 to 23) of unit u of CTU (row, col), in stream order
    function void position(int unsigned row, int unsigned col, int unsigned unit, int unsigned n,
                           output int unsigned plane, output int unsigned x, output int unsigned y);
      int unsigned ux, uy;
      ux = (unit & 1) | ((unit >> 1) & 2);
      uy = ((unit >> 1) & 1) | ((unit >> 2) & 2);
      if (n < 16) begin
        plane = 0;
        x = col * (ctu / 4) + ux * 4 + ((n & 1) | ((n >> 1) & 2));
        y = row * (ctu / 4) + uy * 4 + (((n >> 1) & 1) | ((n >> 2) & 2));
      end else begin
        plane = (n < 20) ? 1 : 2;
        x = col * (ctu / 8) + ux * 2 + (n & 1);
        y = row * (ctu / 8) + uy * 2 + ((n >> 1) & 1);
      end
    endfunction

    // Block content: flat, full range, or a random spread
    function samples_t random_samples();
      samples_t s;
      int unsigned top, base, spread, kind;
      top  = (1 << bit_depth) - 1;
      kind = $urandom_range(0, 9);
      base = $urandom_range(0, top);
      for (int k = 0; k < BlockSamples; k++) begin
        case (kind)
          0: s[k] = SampleW'(base);
          1, 2: s[k] = SampleW'($urandom_range(0, top));
          3: s[k] = SampleW'((k % 2 == 0) ? 0 : top);
          default: begin
            spread = (1 << $urandom_range(0, bit_depth)) - 1;
            s[k]   = SampleW'((base & ~spread) + $urandom_range(0, spread));
            if (s[k] > SampleW'(top)) s[k] = SampleW'(top);
          end
        endcase
      end
      return s;
    endfunction

    function void compress(samples_t s, output logic [MaxBlockBits-1:0] bits,
                           output int unsigned size, output int unsigned r);
      int unsigned lo, hi;
      lo = s[0];
      hi = s[0];
      for (int k = 1; k < BlockSamples; k++) begin
        if (s[k] < lo) lo = s[k];
        if (s[k] > hi) hi = s[k];
      end
      r = 0;
      while ((hi - lo) >> r != 0) r++;
      size = bit_depth + BlockSamples * r;
      bits = '0;
      for (int b = 0; b < bit_depth; b++) bits[b] = lo[b];
      for (int k = 0; k < BlockSamples; k++) begin
        for (int b = 0; b < r; b++) bits[bit_depth+k*r+b] = 1'((s[k] - lo) >> b);
      end
    endfunction

    function logic [31:0] address();
      return (32'(page_chain) << offset_bits) + 32'(page_number) * PageBits + 32'(page_bit);
    endfunction

    function void take_page(bit allow_skip);
      if (allow_skip && $urandom_range(0, 99) < skip_percent) begin
        next_page += $urandom_range(1, skip_max);
      end
      if (next_page >= bank_pages) begin
        next_chain++;
        next_page = 0;
        bank_crossings++;
      end
      if (next_chain >= ChainLen) $fatal(1, "picture needs more than %0d banks", ChainLen);
      page_chain = next_chain;
      page_number = next_page;
      page_bit = 0;
      next_page++;
      pages_taken++;
    endfunction

    function void emit_bit(logic value);
      store.write_bit(chain_bank[page_chain], page_number * PageWords + page_bit / WordBits,
                      page_bit % WordBits, value);
      page_bit++;
    endfunction

    // Places one block by the page-take rule and returns its start address
    function logic [31:0] place(logic [MaxBlockBits-1:0] bits, int unsigned size, bit row_last,
                                ref block_info_t info);
      logic [31:0] start;
      int unsigned first_bit;
      info.split = 0;
      if (page_bit + size > PageBits) begin
        if (page_bit < PageBits) begin
          info.split = 1;
          start = address();
          first_bit = page_bit % WordBits;
          for (int b = 0; b < size; b++) begin
            if (page_bit == PageBits) take_page(!row_last || skip_at_row_end);
            emit_bit(bits[b]);
          end
          info.three_words = (first_bit + size > 2 * WordBits);
          return start;
        end
        take_page(1);
      end
      start = address();
      info.three_words = ((page_bit % WordBits) + size > 2 * WordBits);
      for (int b = 0; b < size; b++) emit_bit(bits[b]);
      return start;
    endfunction

    // Lays out every row; rows start on a fresh word of a new page, at an
    // offset that another row of the same slot could have left
    function void build(bank_store store, int unsigned chain_bank[ChainLen]);
      logic [MaxBlockBits-1:0] bits;
      int unsigned size, r, plane, x, y, index;
      logic [31:0] start, group_start, row_end;
      logic [GroupBlocks-1:0][RW-1:0] group_r;
      block_info_t info;
      samples_t s;
      this.store = store;
      this.chain_bank = chain_bank;
      blocks.delete();
      row_last_blocks.delete();
      // Other rows of the picture are taken to have filled most of the first bank, so that
      // every picture crosses into its second bank early
      next_chain = 0;
      next_page  = bank_pages - $urandom_range(2, 8);
      if (next_page < table_pages) next_page = table_pages;
      pages_taken = 0;
      bank_crossings = 0;
      for (int row = 0; row < int'(height_ctus); row++) begin
        samples_t row_samples[$];
        int unsigned total, count;

        // Content of the whole row first, so that its length is known
        total = 0;
        count = 0;
        for (int col = 0; col < int'(width_ctus); col++) begin
          for (int unit = 0; unit < int'(groups_per_ctu); unit++) begin
            for (int n = 0; n < int'(GroupBlocks); n++) begin
              position(row, col, unit, n, plane, x, y);
              s = inside_picture(plane, x, y) ? random_samples() : '0;
              compress(s, bits, size, r);
              row_samples.push_back(s);
              total += size;
            end
          end
        end

        take_page(1);
        page_bit = WordBits * (($urandom_range(0, 1) == 1) ? $urandom_range(0, PageWords - 1) :
                               PageWords - $urandom_range(1, 24));
        // Start the row where its last block straddles the page end, when it can
        if (split_row_end && size > WordBits && total < PageBits) begin
          page_bit = ((PageBits - total) / WordBits + 1) * WordBits;
        end

        for (int col = 0; col < int'(width_ctus); col++) begin
          for (int unit = 0; unit < int'(groups_per_ctu); unit++) begin
            for (int n = 0; n < int'(GroupBlocks); n++) begin
              position(row, col, unit, n, plane, x, y);
              s = row_samples[count];
              count++;
              compress(s, bits, size, r);
              info.samples = s;
              info.size = size;
              info.index = row * row_words + col * groups_per_ctu + unit;
              start = place(
                  bits,
                  size,
                  col == int'(width_ctus) - 1 && unit == int'(groups_per_ctu) - 1 &&
                            n == GroupBlocks - 1,
                  info
              );
              if (n == 0) group_start = start;
              info.two_banks = (page_chain != int'(group_start >> offset_bits));
              if (inside_picture(plane, x, y)) begin
                blocks[block_key(plane, x, y)] = info;
                if (count == row_samples.size()) row_last_blocks.push_back(block_key(plane, x, y));
              end
              group_r[n] = RW'(r);
            end
            index = row * row_words + col * groups_per_ctu + unit;
            store.write_word(chain_bank[0], index, {group_r, group_start});
          end
        end
        // Trailer holds the bit just past the last block as placed, then the residue is padded
        row_end = address();
        while (page_bit % WordBits != 0) emit_bit(1'b0);
        index = row * row_words + width_ctus * groups_per_ctu;
        store.write_word(chain_bank[0], index, {96'b0, row_end});
      end
    endfunction
  endclass

endpackage
