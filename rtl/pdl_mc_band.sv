// Window rows of one motion-compensation pipe, cut from banked block rows into filter segments.
module pdl_mc_band
  import pdl_mc_pkg::*;
#(
    parameter  pdl_mc_cfg_t Cfg   = McCfgLarge,
    localparam int unsigned Ports = Cfg.NumPorts / 2,
    localparam int unsigned TakeW = $clog2(Ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from fetch, in walk order. The slot is only needed by fetch.
    input  logic        job_valid_i,
    output logic        job_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  pdl_mc_job_t job_i,
    // verilator lint_on UNUSEDSIGNAL

    // Block stream
    input  logic        [TakeW-1:0] blk_avail_i,
    input  pdl_mc_blk_t [Ports-1:0] blk_i,
    output logic        [TakeW-1:0] blk_take_o,

    // Segments to the filter
    output logic        seg_valid_o,
    input  logic        seg_ready_i,
    output pdl_mc_seg_t seg_o,

    output logic wait_o
);

  localparam int unsigned RowBlocks = 19;  // 71 luma window columns at any alignment
  localparam int unsigned LineSamples = 4 * RowBlocks;
  localparam int unsigned BlkCountW = $clog2(RowBlocks + 1);
  localparam int unsigned IdxW = $clog2(LineSamples);
  localparam int unsigned NumRows = 3;  // block row buffers
  localparam int unsigned RowIdxW = $clog2(NumRows);
  localparam int unsigned EmitJobDepth = NumRows + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BaseW = 10;
  localparam int unsigned PosW = McWinW + 1;
  localparam int signed OffsetLimit = 127;  // past any window column
  localparam int unsigned LumaLast = 14;  // last sample of a luma segment
  localparam int unsigned ChromaLast = 10;

  // BANKS
  localparam int unsigned BlockSide = 4;
  localparam int unsigned SpanBlocks = 5;  // blocks under a luma segment at any alignment
  localparam int unsigned Banks = (Ports > SpanBlocks) ? Ports : SpanBlocks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Groups = (RowBlocks + Banks - 1) / Banks;  // blocks of a row per bank
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Words = NumRows * Groups;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned PhaseW = $clog2(BlockSide);
  localparam int unsigned SpanW = $clog2(LumaLast + 1);
  localparam int unsigned LeadW = $clog2(McSegSamples + 1);
  localparam int unsigned CutSamples = SpanBlocks * BlockSide;

  typedef logic signed [BaseW-1:0] base_t;
  typedef logic [IdxW-1:0] idx_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BlockSide-1:0][McSampleW-1:0] quad_t;  // one sample row of a block

  // Per-job values of the segment walk
  typedef struct packed {
    pdl_mc_info_t             info;
    logic signed [McWinW-1:0] oy;
    logic [McLastW-1:0]       last_y;
    logic [McLastW-1:0]       first_y;   // clamped plane row of window row 0
    base_t                    shift;     // window column 0 in the line, saturated
    idx_t                     top;       // last line sample a segment may use
    logic [McSegW-1:0]        seg_last;
    logic [McWinRowW-1:0]     row_last;
  } emit_job_t;

  // A segment between the walk and the output queue
  typedef struct packed {
    pdl_mc_info_t         info;
    logic                 first;
    logic                 last;
    logic [McWinRowW-1:0] row;
    logic [McSegW-1:0]    seg;
    logic                 chroma;
    logic [PhaseW-1:0]    sample_row;  // within the blocks read
    logic [BankW-1:0]     first_bank;
    logic [Banks-1:0]     need;        // banks holding a block of the segment
    logic [PhaseW-1:0]    phase;       // first sample within the first block
    logic [LeadW-1:0]     lead;        // samples left of the plane, saturated
    logic [SpanW-1:0]     span;        // last sample less first sample
  } cut_t;

  function automatic logic [RowIdxW-1:0] next_row_buffer(logic [RowIdxW-1:0] index);
    return (index == RowIdxW'(NumRows - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic idx_t clamp_sample(base_t column, idx_t top);
    if (column < 0) begin
      return '0;
    end else if (column > base_t'($signed({1'b0, top}))) begin
      return top;
    end
    return idx_t'(column);
  endfunction

  // Bank and group of a block column, by comparison with the group starts
  function automatic logic [GroupW+BankW-1:0] split_column(logic [BlkCountW-1:0] column);
    logic [GroupW-1:0] group;
    logic [ BankW-1:0] bank;
    group = '0;
    bank  = BankW'(column);
    for (int g = 1; g < Groups; g++) begin
      if (column >= BlkCountW'(g * Banks)) begin
        group = GroupW'(g);
        bank  = BankW'(column - BlkCountW'(g * Banks));
      end
    end
    return {group, bank};
  endfunction

  // Steps from bank first to bank, going up and wrapping
  function automatic logic [BankW-1:0] bank_distance(logic [BankW-1:0] first,
                                                     logic [BankW-1:0] bank);
    logic [BankW:0] sum;
    sum = (BankW + 1)'(bank);
    if (bank < first) begin
      sum = sum + (BankW + 1)'(Banks);
    end
    return BankW'(sum - (BankW + 1)'(first));
  endfunction

  function automatic addr_t word_address(logic [RowIdxW-1:0] row, logic [GroupW-1:0] group);
    return addr_t'(row) * addr_t'(Groups) + addr_t'(group);
  endfunction

  // JOB SETUP
  // A window column c sits at line sample clamp(shift + c, 0, top), where
  // shift is the origin's offset from the first fetched block and top the
  // smaller of the plane's last column and the window's last column.
  emit_job_t                 setup;
  logic                      setup_chroma;
  logic        [McSizeW-1:0] setup_margin;
  logic signed [   McWinW:0] setup_shift;
  logic        [  McLastW:0] setup_hi;
  idx_t                      setup_hi_sat;
  base_t                     setup_right;

  always_comb begin
    setup_chroma = (job_i.info.plane != pdl_pkg::PlaneY);
    setup_margin = setup_chroma ? McSizeW'(2) : McSizeW'(6);
    setup_shift = (McWinW + 1)'(job_i.ox) - (McWinW + 1)'({job_i.bx0, 2'b00});
    setup_hi = (McLastW + 1)'(job_i.last_x) - (McLastW + 1)'({job_i.bx0, 2'b00});
    setup_hi_sat = (setup_hi > (McLastW + 1)'(OffsetLimit)) ? idx_t'(OffsetLimit) : idx_t'(setup_hi);

    setup.info = job_i.info;
    setup.oy = job_i.oy;
    setup.last_y = job_i.last_y;
    if (job_i.oy < 0) begin
      setup.first_y = '0;
    end else if (job_i.oy > McWinW'($signed({1'b0, job_i.last_y}))) begin
      setup.first_y = job_i.last_y;
    end else begin
      setup.first_y = McLastW'(job_i.oy);
    end
    if (setup_shift < -(McWinW + 1)'(OffsetLimit)) begin
      setup.shift = -base_t'(OffsetLimit);
    end else if (setup_shift > (McWinW + 1)'(OffsetLimit)) begin
      setup.shift = base_t'(OffsetLimit);
    end else begin
      setup.shift = base_t'(setup_shift);
    end
    setup_right = setup.shift + base_t'(job_i.info.w) + base_t'(setup_margin);
    if (setup_right < 0) begin
      setup.top = '0;
    end else if (setup_right > base_t'($signed({1'b0, setup_hi_sat}))) begin
      setup.top = setup_hi_sat;
    end else begin
      setup.top = idx_t'(setup_right);
    end
    setup.seg_last = McSegW'((job_i.info.w - 1'b1) >> 3);
    setup.row_last = McWinRowW'(job_i.info.h + setup_margin);
  end

  // EMIT JOB QUEUE
  logic      emit_job_push;
  logic      emit_job_pop;
  logic      emit_job_full;
  logic      emit_job_empty;
  emit_job_t emit_job;

  /* verilator lint_off PINCONNECTEMPTY */
  pdl_fifo #(
      .Depth (EmitJobDepth),
      .data_t(emit_job_t)
  ) u_emit_job (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (emit_job_push),
      .data_i (setup),
      .full_o (emit_job_full),
      .pop_i  (emit_job_pop),
      .data_o (emit_job),
      .empty_o(emit_job_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BLOCK ROW BUFFERS
  // Rows are filled at the tail in stream order and freed at the head once
  // the last window row that clamps into them has been sent, so a segment
  // can be read from a row that is still being filled.
  logic [  NumRows-1:0]                held_q;
  logic [  NumRows-1:0][BlkCountW-1:0] filled_q;
  logic [  RowIdxW-1:0]                tail_q;
  logic [  RowIdxW-1:0]                head_q;
  logic                                free_head;

  // FILL
  logic                                fill_active_q;
  logic                                started_q;
  logic [BlkCountW-1:0]                fill_width_q;
  logic [BlkCountW-1:0]                rows_left_q;
  logic [    BankW-1:0]                fill_bank_q;  // bank of the next block of the tail row
  logic [   GroupW-1:0]                fill_group_q;
  logic                                can_fill;
  logic [BlkCountW-1:0]                remaining;
  logic [BlkCountW-1:0]                take;
  logic                                row_done;
  logic                                fill_done;
  logic [      BankW:0]                fill_bank_sum;

  assign can_fill  = fill_active_q && (started_q || !held_q[tail_q]);
  assign remaining = fill_width_q - filled_q[tail_q];

  always_comb begin
    take = '0;
    if (can_fill) begin
      take = (BlkCountW'(blk_avail_i) < remaining) ? BlkCountW'(blk_avail_i) : remaining;
    end
  end

  assign blk_take_o = TakeW'(take);
  assign row_done = can_fill && (take == remaining);
  assign fill_done = row_done && (rows_left_q == '0);
  assign job_ready_o = (!fill_active_q || fill_done) && !emit_job_full;
  assign emit_job_push = job_valid_i && job_ready_o;
  assign fill_bank_sum = (BankW + 1)'(fill_bank_q) + (BankW + 1)'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      started_q     <= 1'b0;
      fill_width_q  <= '0;
      rows_left_q   <= '0;
      tail_q        <= '0;
      fill_bank_q   <= '0;
      fill_group_q  <= '0;
    end else begin
      if (row_done) begin
        started_q   <= 1'b0;
        tail_q      <= next_row_buffer(tail_q);
        rows_left_q <= rows_left_q - 1'b1;
      end else if (take != '0) begin
        started_q <= 1'b1;
      end
      if (row_done) begin
        fill_bank_q  <= '0;
        fill_group_q <= '0;
      end else if (fill_bank_sum >= (BankW + 1)'(Banks)) begin
        fill_bank_q  <= BankW'(fill_bank_sum - (BankW + 1)'(Banks));
        fill_group_q <= fill_group_q + 1'b1;
      end else begin
        fill_bank_q <= BankW'(fill_bank_sum);
      end
      if (emit_job_push) begin
        fill_active_q <= 1'b1;
        fill_width_q  <= BlkCountW'(job_i.bx1 - job_i.bx0) + 1'b1;
        rows_left_q   <= BlkCountW'(job_i.by1 - job_i.by0);
      end else if (fill_done) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      filled_q <= '0;
    end else begin
      if (take != '0) begin
        held_q[tail_q]   <= 1'b1;
        filled_q[tail_q] <= filled_q[tail_q] + take;
      end
      if (free_head) begin
        held_q[head_q]   <= 1'b0;
        filled_q[head_q] <= '0;
      end
    end
  end

  // BANK WRITES
  // Block column j of a row is word j / Banks of bank j mod Banks. The blocks
  // of one clock are consecutive and at most Banks, so each lands in its own
  // bank.
  logic        [Banks-1:0] bank_write;
  addr_t       [Banks-1:0] write_addr;
  pdl_mc_blk_t [Banks-1:0] write_blk;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      logic [ BankW-1:0] offset;
      logic [GroupW-1:0] group;
      offset = bank_distance(fill_bank_q, BankW'(k));
      group = fill_group_q + GroupW'(BankW'(k) < fill_bank_q);
      bank_write[k] = (BlkCountW'(offset) < take);
      write_addr[k] = word_address(tail_q, group);
      write_blk[k] = blk_i[0];
      for (int i = 1; i < Ports; i++) begin
        if (offset == BankW'(i)) begin
          write_blk[k] = blk_i[i];
        end
      end
    end
  end

  // SEGMENT WALK
  // At the first segment of a job the row position comes from the job
  // queue, because the queue head only turns to the job in that clock.
  logic                        start_q;
  logic        [McWinRowW-1:0] row_q;
  logic        [   McSegW-1:0] seg_q;
  logic signed [     PosW-1:0] pos_q;
  logic        [  McLastW-1:0] plane_row_q;
  logic signed [     PosW-1:0] pos;
  logic        [  McLastW-1:0] plane_row;
  logic                        chroma;
  base_t                       base;
  base_t                       last_column;
  idx_t                        first_sample;
  idx_t                        last_sample;
  logic                        blocks_here;
  logic                        room;
  logic                        emit;
  logic                        seg_end;
  logic                        job_end;
  logic                        row_moves;
  logic                        read_valid_q;
  logic                        cut_valid_q;
  logic        [OutCountW-1:0] out_count;

  assign pos = start_q ? PosW'(emit_job.oy) : pos_q;
  assign plane_row = start_q ? emit_job.first_y : plane_row_q;
  assign chroma = (emit_job.info.plane != pdl_pkg::PlaneY);
  assign base = emit_job.shift + base_t'({seg_q, 3'b000});
  assign last_column = base + (chroma ? base_t'(ChromaLast) : base_t'(LumaLast));
  assign first_sample = clamp_sample(base, emit_job.top);
  assign last_sample = clamp_sample(last_column, emit_job.top);
  assign blocks_here = held_q[head_q] && (filled_q[head_q] > BlkCountW'(last_sample >> 2));
  assign room = (OutCountW + 2)'(out_count) + (OutCountW + 2)'(read_valid_q) +
      (OutCountW + 2)'(cut_valid_q) < (OutCountW + 2)'(OutDepth);
  assign emit = !emit_job_empty && blocks_here && room;
  assign wait_o = !emit_job_empty && !blocks_here;
  assign seg_end = (seg_q == emit_job.seg_last);
  assign job_end = seg_end && (row_q == emit_job.row_last);
  assign row_moves = (pos >= 0) && (pos < PosW'($signed({1'b0, emit_job.last_y})));
  assign free_head = emit && seg_end && (job_end || (row_moves && (plane_row[1:0] == 2'b11)));
  assign emit_job_pop = emit && job_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q     <= 1'b1;
      row_q       <= '0;
      seg_q       <= '0;
      pos_q       <= '0;
      plane_row_q <= '0;
      head_q      <= '0;
    end else if (emit) begin
      start_q     <= job_end;
      pos_q       <= pos;
      plane_row_q <= plane_row;
      if (!seg_end) begin
        seg_q <= seg_q + 1'b1;
      end else begin
        seg_q <= '0;
        row_q <= job_end ? '0 : row_q + 1'b1;
        if (!job_end) begin
          pos_q <= pos + 1'b1;
          if (row_moves) begin
            plane_row_q <= plane_row + 1'b1;
          end
        end
      end
      if (free_head) begin
        head_q <= next_row_buffer(head_q);
      end
    end
  end

  // READ SETUP
  // Only the banks under the segment are read, each at the group that holds
  // its block. The left edge padding and the span to the last sample give
  // the edge replication after the read.
  logic  [BlkCountW-1:0] first_block;
  logic  [BlkCountW-1:0] block_count;
  logic  [   GroupW-1:0] first_group;
  logic  [    BankW-1:0] first_bank;
  cut_t                  cut;
  addr_t [    Banks-1:0] read_addr;

  assign first_block = BlkCountW'(first_sample >> 2);
  assign block_count = BlkCountW'(last_sample >> 2) - first_block;
  assign {first_group, first_bank} = split_column(first_block);

  always_comb begin
    cut.info = emit_job.info;
    cut.first = (row_q == '0) && (seg_q == '0);
    cut.last = job_end;
    cut.row = row_q;
    cut.seg = seg_q;
    cut.chroma = chroma;
    cut.first_bank = first_bank;
    cut.sample_row = plane_row[PhaseW-1:0];
    cut.phase = first_sample[PhaseW-1:0];
    cut.span = SpanW'(last_sample - first_sample);
    if (base >= 0) begin
      cut.lead = '0;
    end else if (base < -base_t'(McSegSamples)) begin
      cut.lead = LeadW'(McSegSamples);
    end else begin
      cut.lead = LeadW'(-base);
    end
    for (int k = 0; k < Banks; k++) begin
      logic [GroupW-1:0] group;
      group = first_group + GroupW'(BankW'(k) < first_bank);
      cut.need[k] = (BlkCountW'(bank_distance(first_bank, BankW'(k))) <= block_count);
      read_addr[k] = word_address(head_q, group);
    end
  end

  // READ STAGE
  // The stage loads whenever a job is queued, not only on emit, to keep the
  // emit decision off the enables of its registers.
  cut_t              read_q;
  addr_t [Banks-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      cut_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= emit;
      cut_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!emit_job_empty) begin
      read_q      <= cut;
      read_addr_q <= read_addr;
    end
  end

  // BANK RAMS
  // A row freed by the last segment read from it can be written again in
  // the clock of that read. This relies on the wrapper returning the old
  // contents for a read of the word being written.
  logic  [Banks-1:0][BlockSide-1:0] read_enable;
  quad_t [Banks-1:0][BlockSide-1:0] quad_read;
  logic  [Banks-1:0]                err_read;

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    logic bank_read;

    assign bank_read = read_valid_q && read_q.need[k];

    for (genvar s = 0; s < BlockSide; s++) begin : g_sample_row
      assign read_enable[k][s] = bank_read && (read_q.sample_row == PhaseW'(s));

      // On a register file, although each row is far below the flop limit,
      // because the 20 rows of a band would otherwise be most of its flops
      pdl_ram_1r1w #(
          .Words(Words),
          .Width($bits(quad_t)),
          .Macro(1'b1)
      ) u_samples (
          .clk_i  (clk_i),
          .we_i   (bank_write[k]),
          .waddr_i(write_addr[k]),
          .wdata_i(write_blk[k].samples[s*BlockSide+:BlockSide]),
          .re_i   (read_enable[k][s]),
          .raddr_i(read_addr_q[k]),
          .rdata_o(quad_read[k][s])
      );
    end

    pdl_ram_1r1w #(
        .Words(Words),
        .Width(1)
    ) u_err (
        .clk_i  (clk_i),
        .we_i   (bank_write[k]),
        .waddr_i(write_addr[k]),
        .wdata_i(write_blk[k].err),
        .re_i   (bank_read),
        .raddr_i(read_addr_q[k]),
        .rdata_o(err_read[k])
    );
  end

  // CUT STAGE
  cut_t cut_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      cut_q <= read_q;
    end
  end

  // SAMPLE SELECTION
  // The blocks are put in column order and shifted by the first sample's
  // place in its block. Past the edge of the plane or of the window, the
  // edge sample is repeated.
  logic        [  CutSamples-1:0][McSampleW-1:0] line;
  logic        [McSegSamples-1:0][McSampleW-1:0] shifted;
  pdl_mc_seg_t                                   segment;

  always_comb begin
    for (int p = 0; p < SpanBlocks; p++) begin
      logic [BankW:0] bank;
      bank = (BankW + 1)'(cut_q.first_bank) + (BankW + 1)'(p);
      if (bank >= (BankW + 1)'(Banks)) begin
        bank = bank - (BankW + 1)'(Banks);
      end
      for (int q = 0; q < BlockSide; q++) begin
        line[p*BlockSide+q] = quad_read[BankW'(bank)][cut_q.sample_row][q];
      end
    end
    for (int j = 0; j < McSegSamples; j++) begin
      shifted[j] = line[(PhaseW+3)'(cut_q.phase)+(PhaseW+3)'(j)];
    end
  end

  always_comb begin
    segment = '0;
    segment.info = cut_q.info;
    segment.first = cut_q.first;
    segment.last = cut_q.last;
    segment.row = cut_q.row;
    segment.seg = cut_q.seg;
    segment.err = |(cut_q.need & err_read);
    for (int i = 0; i < McSegSamples; i++) begin
      logic [SpanW-1:0] source;
      if (LeadW'(i) < cut_q.lead) begin
        source = '0;
      end else if (LeadW'(i) - cut_q.lead > LeadW'(cut_q.span)) begin
        source = cut_q.span;
      end else begin
        source = SpanW'(LeadW'(i) - cut_q.lead);
      end
      if (!cut_q.chroma || (i <= ChromaLast)) begin
        segment.samples[i] = shifted[source];
      end
    end
  end

  // OUTPUT QUEUE
  logic out_full;
  logic out_empty;

  pdl_fifo #(
      .Depth (OutDepth),
      .data_t(pdl_mc_seg_t)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cut_valid_q),
      .data_i (segment),
      .full_o (out_full),
      .pop_i  (seg_valid_o && seg_ready_i),
      .data_o (seg_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign seg_valid_o = !out_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_take_o <= blk_avail_i);
  a_seg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(
      seg_o
  ));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_valid_q |-> !out_full);
  a_row_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit_job_push |-> job_i.bx0 <= job_i.bx1 && 32'(job_i.bx1 - job_i.bx0) < RowBlocks);
  a_row_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit_job_push |-> job_i.by0 <= job_i.by1 && 32'(job_i.by1 - job_i.by0) < RowBlocks);
  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      can_fill |-> filled_q[tail_q] < fill_width_q);
  a_free_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_head |-> !(started_q && tail_q == head_q) && !(take != '0 && tail_q == head_q));
  a_emit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> held_q[head_q]);

  // Bank layout
  a_fill_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      can_fill |-> 32'(fill_group_q) * Banks + 32'(fill_bank_q) == 32'(filled_q[tail_q]));
  a_fill_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_bank_q) < Banks);
  a_write_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(bank_write) == 32'(take));
  a_segment_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> 32'(block_count) < SpanBlocks && first_sample <= last_sample &&
      32'(last_sample - first_sample) <= LumaLast);
  a_cut_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_valid_q |-> cut_q.need[cut_q.first_bank]);

  for (genvar k = 0; k < Banks; k++) begin : g_bank_check
    logic        [BankW-1:0] write_offset;
    int unsigned             write_column;
    int unsigned             read_column;
    logic                    last_write_q;
    addr_t                   last_addr_q;

    assign write_offset = bank_distance(fill_bank_q, BankW'(k));
    assign write_column = 32'(fill_group_q) * Banks + 32'(write_offset) + 32'(fill_bank_q);
    assign read_column  = 32'(first_block) + 32'(bank_distance(first_bank, BankW'(k)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_write_q <= 1'b0;
        last_addr_q  <= '0;
      end else begin
        last_write_q <= bank_write[k];
        last_addr_q  <= write_addr[k];
      end
    end

    a_one_sample_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(read_enable[k]));
    a_write_column :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_write[k] |-> write_column < RowBlocks && write_column % Banks == k &&
        int'(write_addr[k]) < Words);
    a_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        emit && cut.need[k] |-> read_column < 32'(filled_q[head_q]));
    // No write may land on a word between the walk and its read
    a_read_not_refilled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid_q && read_q.need[k] |-> !(last_write_q && last_addr_q == read_addr_q[k]));
  end

  // Segment order within a job, followed at the output
  logic                 order_in_job_q;
  logic [McWinRowW-1:0] order_row_q;
  logic [   McSegW-1:0] order_seg_q;
  logic [   McSegW-1:0] order_seg_last;
  logic [McWinRowW-1:0] order_row_last;

  assign order_seg_last = McSegW'((seg_o.info.w - 1'b1) >> 3);
  assign order_row_last = McWinRowW'(seg_o.info.h) +
      ((seg_o.info.plane == pdl_pkg::PlaneY) ? McWinRowW'(6) : McWinRowW'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_in_job_q <= 1'b0;
      order_row_q    <= '0;
      order_seg_q    <= '0;
    end else if (seg_valid_o && seg_ready_i) begin
      order_in_job_q <= !seg_o.last;
      if (seg_o.seg == order_seg_last) begin
        order_row_q <= seg_o.row + 1'b1;
        order_seg_q <= '0;
      end else begin
        order_row_q <= seg_o.row;
        order_seg_q <= seg_o.seg + 1'b1;
      end
    end
  end

  a_seg_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o |-> seg_o.first == !order_in_job_q);
  a_seg_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && order_in_job_q |-> seg_o.row == order_row_q && seg_o.seg == order_seg_q);
  a_seg_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && !order_in_job_q |-> seg_o.row == '0 && seg_o.seg == '0);
  a_seg_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o |-> seg_o.last == (seg_o.seg == order_seg_last && seg_o.row == order_row_last));
`endif

endmodule
