// Decompressor rate test: one-word blocks back to back on every lane.
module tb_pdl_dcmp_rate;

  import pdl_pkg::*;
  import pdl_loc_tb_pkg::*;

  parameter bit LargeBuild = 0;
  localparam pdl_cfg_t Cfg = LargeBuild ? CfgLarge : CfgSmall;
  localparam int unsigned NumLanes = Cfg.NumLookupBanks;
  localparam int unsigned NumBlocks = 2000;
  localparam int unsigned MaxCycles = 20000;

  logic                          clk_i = 1'b0;
  logic                          rst_ni = 1'b1;

  logic           [NumLanes-1:0] desc_valid;
  logic           [NumLanes-1:0] desc_ready;
  pdl_dcmp_desc_t [NumLanes-1:0] desc;
  logic           [NumLanes-1:0] data_valid;
  pdl_brd_rsp_t   [NumLanes-1:0] data;
  logic           [NumLanes-1:0] fill_valid;
  pdl_fill_t      [NumLanes-1:0] fill;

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
      .data_valid_i(data_valid),
      .data_i      (data),
      .fill_valid_o(fill_valid),
      .fill_o      (fill)
  );

  always #5 clk_i = ~clk_i;

  // STIMULUS
  typedef struct {
    pdl_dcmp_desc_t      desc;
    logic [WordBits-1:0] word;
    samples_t            samples;
  } block_t;

  block_t                     blocks    [NumLanes] [$];
  samples_t                   expect_q  [NumLanes] [$];
  int unsigned                sent      [NumLanes];
  int unsigned                fills     [NumLanes];
  int unsigned                first_fill[NumLanes];
  int unsigned                last_fill [NumLanes];
  logic        [ReadTagW-1:0] tag       [NumLanes];
  logic        [WordBits-1:0] word_q    [NumLanes] [$];
  int unsigned                cycle;
  int unsigned                errors;
  picture                     coder;

  initial begin
    logic [MaxBlockBits-1:0] bits;
    int unsigned size, r, first;
    block_t b;
    coder = new(16, 16, 16, LargeBuild ? 10 : 8, bank_offset_bits(Cfg), bank_pages(Cfg));
    for (int l = 0; l < NumLanes; l++) begin
      for (int n = 0; n < NumBlocks; n++) begin
        b.samples = coder.random_samples();
        coder.compress(b.samples, bits, size, r);
        // Keep every block inside one word
        while (size > WordBits) begin
          b.samples = coder.random_samples();
          coder.compress(b.samples, bits, size, r);
        end
        first  = $urandom_range(0, WordBits - size);
        b.word = {$urandom, $urandom, $urandom, $urandom};
        for (int k = 0; k < int'(size); k++) b.word[first+k] = bits[k];
        b.desc.id = MshrIdW'(n);
        b.desc.bd10 = LargeBuild;
        b.desc.r = RW'(r);
        b.desc.first_bit = 7'(first);
        b.desc.words = 2'd1;
        blocks[l].push_back(b);
      end
    end
    #1 rst_ni = 1'b0;
    #40 rst_ni = 1'b1;
  end

  // Descriptors every clock, each word in the clock after its descriptor
  always @(posedge clk_i) begin
    cycle++;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    for (int l = 0; l < NumLanes; l++) begin
      data_valid[l] <= 1'b0;
      if (rst_ni && desc_valid[l] && desc_ready[l]) begin
        word_q[l].push_back(blocks[l][0].word);
        expect_q[l].push_back(blocks[l][0].samples);
        void'(blocks[l].pop_front());
        sent[l]++;
      end
      if (word_q[l].size() > 0) begin
        data_valid[l] <= 1'b1;
        data[l].tag   <= tag[l];
        data[l].data  <= word_q[l].pop_front();
        tag[l]++;
      end
      desc_valid[l] <= rst_ni && blocks[l].size() > 0;
      if (blocks[l].size() > 0) desc[l] <= blocks[l][0].desc;
      if (fill_valid[l]) begin
        samples_t want;
        want = expect_q[l].pop_front();
        if (fill[l].samples !== want) begin
          errors++;
          $display("ERROR lane %0d fill %0d: %h, expected %h", l, fills[l], fill[l].samples, want);
        end
        if (fills[l] == 0) first_fill[l] = cycle;
        last_fill[l] = cycle;
        fills[l]++;
      end
    end
    if (!rst_ni) begin
      desc_valid <= '0;
      data_valid <= '0;
      for (int l = 0; l < NumLanes; l++) tag[l] = '0;
    end
    if (fills.sum() == NumLanes * NumBlocks) begin
      for (int l = 0; l < NumLanes; l++) begin
        $display("lane %0d: %0d fills in %0d clocks", l, fills[l],
                 last_fill[l] - first_fill[l] + 1);
        if (last_fill[l] - first_fill[l] + 1 != NumBlocks) begin
          errors++;
          $display("ERROR lane %0d: fills were not back to back", l);
        end
      end
      if (errors == 0) $display("PASS tb_pdl_dcmp_rate");
      else $display("FAIL tb_pdl_dcmp_rate: %0d errors", errors);
      $finish;
    end
  end

endmodule
