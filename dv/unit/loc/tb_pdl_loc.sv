// Unit testbench of the block locator and decompressor.
module tb_pdl_loc;

  import pdl_pkg::*;
  import pdl_loc_tb_pkg::*;

  parameter bit LargeBuild = 0;
  localparam pdl_cfg_t Cfg = LargeBuild ? CfgLarge : CfgSmall;
  localparam int unsigned NumLanes = Cfg.NumLookupBanks;
  localparam int unsigned NumIds = 1 << MshrIdW;
  localparam int unsigned NumPictures = 3;
  localparam int unsigned MissTimeout = 20000;

  // DUT SIGNALS
  logic                                                   clk_i = 1'b0;
  logic                                                   rst_ni = 1'b1;

  pdl_geom_t                                              geom;
  logic           [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank;

  logic           [NumLanes-1:0]                          miss_valid;
  logic           [NumLanes-1:0]                          miss_ready;
  pdl_miss_t      [NumLanes-1:0]                          miss;
  logic           [NumLanes-1:0]                          table_valid;
  logic           [NumLanes-1:0]                          table_ready;
  pdl_brd_req_t   [NumLanes-1:0]                          table_req;
  logic           [NumLanes-1:0]                          table_rsp_valid;
  pdl_brd_rsp_t   [NumLanes-1:0]                          table_rsp;
  logic           [NumLanes-1:0]                          data_valid;
  logic           [NumLanes-1:0]                          data_ready;
  pdl_brd_req_t   [NumLanes-1:0]                          data_req;
  logic           [NumLanes-1:0]                          data_rsp_valid;
  pdl_brd_rsp_t   [NumLanes-1:0]                          data_rsp;
  logic           [NumLanes-1:0]                          desc_valid;
  logic           [NumLanes-1:0]                          desc_ready;
  pdl_dcmp_desc_t [NumLanes-1:0]                          desc;
  logic           [NumLanes-1:0]                          fill_valid;
  pdl_fill_t      [NumLanes-1:0]                          fill;
  logic                                                   inval_valid;
  logic           [   SlotW-1:0]                          inval_slot;
  logic                                                   inval_done;
  logic           [NumSlots-1:0]                          slot_idle;

  pdl_loc #(
      .Cfg      (Cfg),
      .miss_t   (pdl_miss_t),
      .desc_t   (pdl_dcmp_desc_t),
      .brd_req_t(pdl_brd_req_t),
      .brd_rsp_t(pdl_brd_rsp_t)
  ) u_loc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .geom_i           (geom),
      .chain_bank_i     (chain_bank),
      .miss_valid_i     (miss_valid),
      .miss_ready_o     (miss_ready),
      .miss_i           (miss),
      .table_valid_o    (table_valid),
      .table_ready_i    (table_ready),
      .table_o          (table_req),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_i      (table_rsp),
      .data_valid_o     (data_valid),
      .data_ready_i     (data_ready),
      .data_o           (data_req),
      .desc_valid_o     (desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (desc),
      .inval_valid_i    (inval_valid),
      .inval_slot_i     (inval_slot),
      .inval_done_o     (inval_done),
      .slot_idle_o      (slot_idle)
  );

  pdl_dcmp #(
      .Cfg      (Cfg),
      .desc_t   (pdl_dcmp_desc_t),
      .brd_rsp_t(pdl_brd_rsp_t),
      .fill_t   (pdl_fill_t)
  ) u_dcmp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i      (desc),
      .data_valid_i(data_rsp_valid),
      .data_i      (data_rsp),
      .fill_valid_o(fill_valid),
      .fill_o      (fill)
  );

  always #5 clk_i = ~clk_i;

  // TEST STATE
  bank_store   store;
  picture      pictures  [NumPictures];
  int unsigned pic_slot  [NumPictures];
  bit          pic_active[NumPictures];

  typedef struct {
    int unsigned due;
    logic [ReadTagW-1:0] tag;
    logic [WordBits-1:0] data;
    int unsigned bank;
    int unsigned addr;
  } pending_rsp_t;

  pending_rsp_t table_pending                         [   NumLanes] [     $];
  pending_rsp_t data_pending                          [   NumLanes] [     $];

  bit           id_busy                               [   NumLanes] [NumIds];
  samples_t     id_expect                             [   NumLanes] [NumIds];
  int unsigned  id_pic                                [   NumLanes] [NumIds];
  int unsigned  id_since                              [   NumLanes] [NumIds];
  int unsigned  pic_outstanding                       [NumPictures];

  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  fills_checked;
  int unsigned  misses_sent;
  int unsigned  table_reads;
  int unsigned  data_reads;
  int unsigned  merged_misses;
  int unsigned  split_reads;
  int unsigned  three_word_reads;
  int unsigned  two_bank_reads;
  int unsigned  invalidations;
  int unsigned  resets;

  // Knobs
  string        test_name;
  int unsigned  fills_target;
  int unsigned  max_cycles;
  int unsigned  miss_percent;
  int unsigned  ready_percent;
  int unsigned  max_delay;
  int unsigned  inval_every;
  int unsigned  reset_at;
  int unsigned  ctu_size;
  int unsigned  bit_depth;
  int unsigned  skip_percent;
  int unsigned  skip_max;
  bit           skip_at_row_end;
  bit           split_row_end;
  int unsigned  row_end_reads;

  // Hot region per picture, for locality and merges
  int unsigned  hot_x                                 [NumPictures];
  int unsigned  hot_y                                 [NumPictures];
  int unsigned  releasing;  // picture index + 1, or 0
  int unsigned  release_wait;
  int unsigned  inval_answers;
  int unsigned  inval_hold;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit table_in_flight(int unsigned bank, int unsigned addr);
    for (int l = 0; l < NumLanes; l++) begin
      foreach (table_pending[l][i]) begin
        if (table_pending[l][i].bank == bank && table_pending[l][i].addr == addr) return 1;
      end
    end
    return 0;
  endfunction

  // A miss for a block of one picture near its hot spot, or anywhere
  function automatic void pick_block(int unsigned p, output int unsigned plane,
                                     output int unsigned x, output int unsigned y);
    int unsigned w, h, roll;
    roll = $urandom_range(0, 5);
    plane = (roll < 4) ? 0 : roll - 3;
    w = (plane == 0) ? pictures[p].width / 4 : pictures[p].width / 8;
    h = (plane == 0) ? pictures[p].height / 4 : pictures[p].height / 8;
    if ($urandom_range(0, 99) < 70) begin
      x = (plane == 0) ? hot_x[p] : hot_x[p] / 2;
      y = (plane == 0) ? hot_y[p] : hot_y[p] / 2;
      x = x + $urandom_range(0, 7);
      y = y + $urandom_range(0, 7);
      if (x >= w) x = w - 1;
      if (y >= h) y = h - 1;
    end else begin
      x = $urandom_range(0, w - 1);
      y = $urandom_range(0, h - 1);
    end
  endfunction

  function automatic void new_picture(int unsigned p);
    picture pic;
    int unsigned banks[ChainLen];
    for (int c = 0; c < ChainLen; c++) begin
      banks[c] = p * ChainLen + c;
      store.erase_bank(banks[c]);
    end
    pic = new(ctu_size, width, height, bit_depth, bank_offset_bits(Cfg), bank_pages(Cfg));
    pic.skip_percent = skip_percent;
    pic.skip_max = skip_max;
    pic.skip_at_row_end = skip_at_row_end;
    pic.split_row_end = split_row_end;
    pic.build(store, banks);
    pictures[p] = pic;
    hot_x[p] = $urandom_range(0, pic.width / 4 - 1);
    hot_y[p] = $urandom_range(0, pic.height / 4 - 1);
    $display("picture %0d slot %0d: %0dx%0d CTU %0d, %0d pages, %0d bank crossings", p,
             pic_slot[p], pic.width, pic.height, pic.ctu, pic.pages_taken, pic.bank_crossings);
  endfunction

  // SETUP
  int unsigned width;
  int unsigned height;
  int unsigned shuffle       [Cfg.NumBanks];
  int unsigned reset_release;
  bit          reset_seen;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("fills=%d", fills_target)) fills_target = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("miss_percent=%d", miss_percent)) miss_percent = 80;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 75;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 8;
    if (!$value$plusargs("inval_every=%d", inval_every)) inval_every = 4000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("skip_percent=%d", skip_percent)) skip_percent = 30;
    if (!$value$plusargs("skip_max=%d", skip_max)) skip_max = bank_pages(Cfg) / 2;
    skip_at_row_end = $test$plusargs("skip_at_row_end");
    split_row_end   = $test$plusargs("split_row_end");
    // The large build also runs 8-bit sequences
    if (!$value$plusargs("bit_depth=%d", bit_depth)) bit_depth = LargeBuild ? 10 : 8;
    if (!$value$plusargs("ctu=%d", ctu_size)) ctu_size = 16 << $urandom_range(0, 2);
    if (!$value$plusargs("width=%d", width)) width = 8 * $urandom_range(12, 40);
    if (!$value$plusargs("height=%d", height)) height = 8 * $urandom_range(8, 26);

    store = new();
    for (int b = 0; b < int'(Cfg.NumBanks); b++) shuffle[b] = b;
    shuffle.shuffle();

    // Geometry as the register block derives it
    geom = '0;
    geom.ctu_size = (ctu_size == 16) ? Ctu16 : (ctu_size == 32) ? Ctu32 : Ctu64;
    geom.bd10 = (bit_depth == 10);
    geom.width = PelW'(width);
    geom.height = PelW'(height);

    for (int p = 0; p < NumPictures; p++) begin
      bit unique_slot;
      do begin
        pic_slot[p] = $urandom_range(0, NumSlots - 1);
        unique_slot = 1;
        for (int q = 0; q < p; q++) if (pic_slot[q] == pic_slot[p]) unique_slot = 0;
      end while (!unique_slot);
      new_picture(p);
      pic_active[p] = 1;
    end

    geom.width_ctus = 8'(pictures[0].width_ctus);
    geom.height_ctus = RowW'(pictures[0].height_ctus);
    geom.groups_per_ctu = 5'(pictures[0].groups_per_ctu);
    geom.row_words = 10'(pictures[0].row_words);
    geom.table_words = TableWordW'(pictures[0].table_words);
    geom.table_pages = 8'(pictures[0].table_pages);

    // Chain p*8+c is mapped to a random physical bank
    chain_bank = '0;
    for (int p = 0; p < NumPictures; p++) begin
      for (int c = 0; c < ChainLen; c++) begin
        chain_bank[pic_slot[p]][c] = BankW'(shuffle[p*ChainLen+c]);
      end
    end

    $display("test %s, %s build, CTU %0d, %0dx%0d", test_name, LargeBuild ? "large" : "small",
             ctu_size, width, height);
  end

  // Logical chains are laid out in store banks p*8+c; the DUT sees physical banks
  function automatic int unsigned store_bank(int unsigned physical);
    for (int p = 0; p < NumPictures; p++) begin
      for (int c = 0; c < ChainLen; c++) begin
        if (int'(chain_bank[pic_slot[p]][c]) == int'(physical)) return p * ChainLen + c;
      end
    end
    return 1000;
  endfunction

  // BANK SCHEDULER STAND-IN AND MISS SOURCE
  initial begin
    miss_valid      = '0;
    miss            = '0;
    table_ready     = '0;
    table_rsp_valid = '0;
    table_rsp       = '0;
    data_ready      = '0;
    data_rsp_valid  = '0;
    data_rsp        = '0;
    inval_valid     = 1'b0;
    inval_slot      = '0;
    releasing       = 0;
    reset_release   = 5;
    #1 rst_ni = 1'b0;
  end

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > max_cycles)
      $fatal(1, "watchdog: %0d cycles, %0d of %0d fills", cycle, fills_checked, fills_target);

    // Nothing may be accepted in reset or the clock after it
    if ((!rst_ni || reset_seen) && |miss_ready) fail("miss ready during reset");

    if (rst_ni) begin
      // Handshakes of this clock
      for (int l = 0; l < NumLanes; l++) begin
        if (miss_valid[l] && miss_ready[l]) begin
          misses_sent++;
          miss_valid[l] <= 1'b0;
        end

        if (table_valid[l] && table_ready[l]) begin
          pending_rsp_t rsp;
          int unsigned  bank;
          bank = store_bank(table_req[l].bank);
          if (table_in_flight(bank, table_req[l].addr))
            fail($sformatf(
                 "second table read of bank %0d word %0d in flight",
                 table_req[l].bank,
                 table_req[l].addr
                 ));
          if (bank % ChainLen != 0 || !store.has(bank, table_req[l].addr))
            fail($sformatf(
                 "table read of bank %0d word %0d, not a table word",
                 table_req[l].bank,
                 table_req[l].addr
                 ));
          rsp.due  = cycle + 2 + $urandom_range(0, max_delay);
          rsp.tag  = table_req[l].tag;
          rsp.data = store.read(bank, table_req[l].addr);
          rsp.bank = bank;
          rsp.addr = table_req[l].addr;
          table_pending[l].push_back(rsp);
          table_reads++;
        end

        if (data_valid[l] && data_ready[l]) begin
          pending_rsp_t rsp;
          int unsigned  bank;
          bank = store_bank(data_req[l].bank);
          if (!store.has(bank, data_req[l].addr))
            fail($sformatf(
                 "data read of bank %0d word %0d, never written", data_req[l].bank, data_req[l].addr
                 ));
          rsp.due  = cycle + 2 + $urandom_range(0, max_delay);
          rsp.tag  = data_req[l].tag;
          rsp.data = store.read(bank, data_req[l].addr);
          rsp.bank = bank;
          rsp.addr = data_req[l].addr;
          data_pending[l].push_back(rsp);
          data_reads++;
        end

        // Fills
        if (fill_valid[l]) begin
          int unsigned id;
          id = fill[l].id;
          if (!id_busy[l][id]) begin
            fail($sformatf("lane %0d fill for id %0d with no miss", l, id));
          end else begin
            if (fill[l].samples !== id_expect[l][id])
              fail($sformatf(
                   "lane %0d id %0d: samples %h, expected %h",
                   l,
                   id,
                   fill[l].samples,
                   id_expect[l][id]
                   ));
            id_busy[l][id] = 0;
            pic_outstanding[id_pic[l][id]]--;
            fills_checked++;
          end
        end
      end

      // Missing fills
      for (int l = 0; l < NumLanes; l++) begin
        for (int i = 0; i < NumIds; i++) begin
          if (id_busy[l][i] && cycle - id_since[l][i] > MissTimeout)
            $fatal(1, "watchdog: lane %0d id %0d waited %0d cycles", l, i, MissTimeout);
        end
      end

      // Responses, one per lane per clock, in any order once due
      for (int l = 0; l < NumLanes; l++) begin
        int due[$];
        table_rsp_valid[l] <= 1'b0;
        data_rsp_valid[l]  <= 1'b0;
        due = table_pending[l].find_index with (item.due <= cycle);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          table_rsp_valid[l] <= 1'b1;
          table_rsp[l].tag   <= table_pending[l][pick].tag;
          table_rsp[l].data  <= table_pending[l][pick].data;
          table_pending[l].delete(pick);
        end
        due = data_pending[l].find_index with (item.due <= cycle);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          data_rsp_valid[l] <= 1'b1;
          data_rsp[l].tag   <= data_pending[l][pick].tag;
          data_rsp[l].data  <= data_pending[l][pick].data;
          data_pending[l].delete(pick);
        end
        table_ready[l] <= ($urandom_range(0, 99) < ready_percent);
        data_ready[l]  <= ($urandom_range(0, 99) < ready_percent);
      end

      // Release of one picture: no new misses, wait for idle, invalidate, rewrite
      // inval_valid is a level held until inval_done is seen, as the register block drives it,
      // and sometimes a few clocks longer. Exactly one answer is expected.
      if (inval_done && !inval_valid) fail("invalidation answered without a request");
      if (releasing == 0 && inval_every != 0 && fills_checked >= (invalidations + 1) * inval_every
          && fills_checked < fills_target) begin
        releasing = $urandom_range(1, NumPictures);
        pic_active[releasing-1] = 0;
        release_wait = 0;
        inval_answers = 0;
      end else if (releasing != 0 && release_wait == 0) begin
        int unsigned p;
        p = releasing - 1;
        if (pic_outstanding[p] == 0 && slot_idle[pic_slot[p]]) begin
          inval_valid <= 1'b1;
          inval_slot  <= SlotW'(pic_slot[p]);
          release_wait = cycle;
          inval_hold   = $urandom_range(0, 3);
        end
      end else if (releasing != 0) begin
        int unsigned p;
        p = releasing - 1;
        if (inval_done) inval_answers++;
        if (inval_answers > 1) fail("invalidation answered twice");
        if (inval_answers == 0 && cycle - release_wait > 3) fail("invalidation not answered");
        if (inval_answers != 0 && inval_hold != 0) begin
          inval_hold--;
        end else if (inval_answers != 0) begin
          inval_valid <= 1'b0;
          new_picture(p);
          pic_active[p] = 1;
          releasing = 0;
          invalidations++;
        end
      end

      // New misses
      for (int l = 0; l < NumLanes; l++) begin
        if (!(miss_valid[l] && !miss_ready[l]) && $urandom_range(0, 99) < miss_percent) begin
          drive_miss(l);
        end
      end

      // Reset in mid-traffic: drop everything in flight on both sides
      if (reset_at != 0 && cycle == reset_at) begin
        rst_ni <= 1'b0;
        reset_release = cycle + 5;
        resets++;
      end
      reset_seen = 0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        table_pending[l].delete();
        data_pending[l].delete();
        for (int i = 0; i < NumIds; i++) begin
          if (id_busy[l][i]) pic_outstanding[id_pic[l][i]]--;
          id_busy[l][i] = 0;
        end
        miss_valid[l]      <= 1'b0;
        table_rsp_valid[l] <= 1'b0;
        data_rsp_valid[l]  <= 1'b0;
      end
      if (releasing != 0) begin
        pic_active[releasing-1] = 1;
        releasing = 0;
      end
      inval_valid <= 1'b0;

      // Misses are offered in the first clock after reset and must wait
      if (cycle >= reset_release) begin
        rst_ni <= 1'b1;
        reset_seen = 1;
        for (int l = 0; l < NumLanes; l++) drive_miss(l);
      end
    end

    // End of test
    if (rst_ni && fills_checked >= fills_target && misses_in_flight() == 0) begin
      finish_test();
    end
  end

  function automatic void drive_miss(int unsigned l);
    int unsigned p, plane, x, y, id;
    bit found;
    block_info_t info;
    longint unsigned key;
    if (fills_checked + misses_in_flight() >= fills_target) return;
    found = 0;
    for (int i = 0; i < NumIds; i++) begin
      if (!id_busy[l][i] && !found) begin
        id = i;
        found = 1;
      end
    end
    p = $urandom_range(0, NumPictures - 1);
    if (!found || !pic_active[p]) return;
    pick_block(p, plane, x, y);
    key = pictures[p].block_key(plane, x, y);
    // Last blocks of rows, a tenth of the time
    if ($urandom_range(0, 9) == 0 && pictures[p].row_last_blocks.size() > 0) begin
      key = pictures[p].row_last_blocks[$urandom_range(0, pictures[p].row_last_blocks.size()-1)];
      plane = int'(key >> 40);
      x = int'((key >> 20) & 'hfffff);
      y = int'(key & 'hfffff);
      row_end_reads++;
    end
    info = pictures[p].blocks[key];
    if (table_in_flight(p * ChainLen, info.index)) merged_misses++;
    if (info.split) split_reads++;
    if (info.three_words) three_word_reads++;
    if (info.two_banks) two_bank_reads++;
    id_busy[l][id]   = 1;
    id_expect[l][id] = info.samples;
    id_pic[l][id]    = p;
    id_since[l][id]  = cycle;
    pic_outstanding[p]++;
    miss_valid[l] <= 1'b1;
    miss[l].slot  <= SlotW'(pic_slot[p]);
    miss[l].plane <= pdl_plane_e'(plane);
    miss[l].x     <= BlkXW'(x);
    miss[l].y     <= BlkYW'(y);
    miss[l].id    <= MshrIdW'(id);
    if ($urandom_range(0, 99) < 3) begin
      hot_x[p] = $urandom_range(0, pictures[p].width / 4 - 1);
      hot_y[p] = $urandom_range(0, pictures[p].height / 4 - 1);
    end
  endfunction

  function automatic int unsigned misses_in_flight();
    int unsigned count = 0;
    for (int l = 0; l < NumLanes; l++) for (int i = 0; i < NumIds; i++) count += id_busy[l][i];
    return count;
  endfunction

  // The stimulus must have reached every corner it exists for
  task automatic finish_test();
    $display("fills %0d, misses %0d, table reads %0d, data reads %0d", fills_checked, misses_sent,
             table_reads, data_reads);
    $display("merged misses %0d, split %0d, three-word %0d, two-bank %0d, row ends %0d",
             merged_misses, split_reads, three_word_reads, two_bank_reads, row_end_reads);
    $display("invalidations %0d, resets %0d", invalidations, resets);
    if (merged_misses == 0) fail("no miss met a table read in flight");
    if (split_reads == 0) fail("no block split across pages was read");
    // With 8-bit samples every block starts on a multiple of 8 bits and is at most 136 bits,
    // so it never needs a third word
    if (bit_depth == 10 && three_word_reads == 0) fail("no three-word block was read");
    if (two_bank_reads == 0) fail("no block of a group straddling two banks was read");
    if (inval_every != 0 && invalidations == 0) fail("no invalidation");
    if (reset_at != 0 && resets == 0) fail("no reset");
    if (errors == 0) $display("PASS tb_pdl_loc %s", test_name);
    else $display("FAIL tb_pdl_loc %s: %0d errors", test_name, errors);
    $finish;
  endtask

endmodule
