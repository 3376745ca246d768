// Window rows of one motion-compensation pipe, cut from fetched block rows into filter segments.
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

  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;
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

  typedef logic signed [BaseW-1:0] base_t;
  typedef logic [IdxW-1:0] idx_t;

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

  function automatic logic [RowIdxW-1:0] next_row_buffer(logic [RowIdxW-1:0] index);
    return (index == RowIdxW'(NumRows - 1)) ? '0 : index + 1'b1;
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
  pdl_mc_blk_t [  NumRows-1:0][RowBlocks-1:0] rows;
  logic        [  NumRows-1:0]                held_q;
  logic        [  NumRows-1:0][BlkCountW-1:0] filled_q;
  logic        [  RowIdxW-1:0]                tail_q;
  logic        [  RowIdxW-1:0]                head_q;
  logic                                       free_head;

  // FILL
  logic                                       fill_active_q;
  logic                                       started_q;
  logic        [BlkCountW-1:0]                fill_width_q;
  logic        [BlkCountW-1:0]                rows_left_q;
  logic                                       can_fill;
  logic        [BlkCountW-1:0]                remaining;
  logic        [BlkCountW-1:0]                take;
  logic                                       row_done;
  logic                                       fill_done;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      started_q     <= 1'b0;
      fill_width_q  <= '0;
      rows_left_q   <= '0;
      tail_q        <= '0;
    end else begin
      if (row_done) begin
        started_q   <= 1'b0;
        tail_q      <= next_row_buffer(tail_q);
        rows_left_q <= rows_left_q - 1'b1;
      end else if (take != '0) begin
        started_q <= 1'b1;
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

  // Each row is its own array, to keep every flop array under 4,096 bits
  for (genvar row = 0; row < NumRows; row++) begin : g_row
    pdl_mc_blk_t [RowBlocks-1:0] blocks_q;

    always_ff @(posedge clk_i) begin
      for (int j = 0; j < RowBlocks; j++) begin
        logic [BlkCountW-1:0] offset;
        offset = BlkCountW'(j) - filled_q[row];
        if ((tail_q == RowIdxW'(row)) && (offset < take)) begin
          blocks_q[j] <= blk_i[PortW'(offset)];
        end
      end
    end

    assign rows[row] = blocks_q;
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
  idx_t                        last_sample;
  logic                        blocks_here;
  logic                        room;
  logic                        emit;
  logic                        seg_end;
  logic                        job_end;
  logic                        row_moves;
  logic                        e1_valid_q;
  logic        [OutCountW-1:0] out_count;

  function automatic idx_t clamp_sample(base_t column, idx_t top);
    if (column < 0) begin
      return '0;
    end else if (column > base_t'($signed({1'b0, top}))) begin
      return top;
    end
    return idx_t'(column);
  endfunction

  assign pos = start_q ? PosW'(emit_job.oy) : pos_q;
  assign plane_row = start_q ? emit_job.first_y : plane_row_q;
  assign chroma = (emit_job.info.plane != pdl_pkg::PlaneY);
  assign base = emit_job.shift + base_t'({seg_q, 3'b000});
  assign last_column = base + (chroma ? base_t'(ChromaLast) : base_t'(LumaLast));
  assign last_sample = clamp_sample(last_column, emit_job.top);
  assign blocks_here = held_q[head_q] && (filled_q[head_q] > BlkCountW'(last_sample >> 2));
  assign room = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(e1_valid_q) < (OutCountW + 1)'(OutDepth);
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

  // LINE AND SAMPLE POSITIONS
  logic         [ LineSamples-1:0][McSampleW-1:0] line_q;
  logic         [   RowBlocks-1:0]                line_err_q;
  idx_t         [McSegSamples-1:0]                idx_q;
  pdl_mc_info_t                                   info_q;
  logic                                           first_q;
  logic                                           last_q;
  logic         [   McWinRowW-1:0]                e1_row_q;
  logic         [      McSegW-1:0]                e1_seg_q;
  logic                                           chroma_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= emit;
    end
  end

  // The stage loads whenever a job is queued, not only on emit, to keep
  // the emit decision off the enables of the wide line register.
  always_ff @(posedge clk_i) begin
    if (!emit_job_empty) begin
      for (int j = 0; j < LineSamples; j++) begin
        line_q[j] <= rows[head_q][j/4].samples[4*plane_row[1:0]+2'(j%4)];
      end
      for (int j = 0; j < RowBlocks; j++) begin
        line_err_q[j] <= rows[head_q][j].err;
      end
      for (int i = 0; i < McSegSamples; i++) begin
        idx_q[i] <= clamp_sample(base + base_t'(i), emit_job.top);
      end
      info_q   <= emit_job.info;
      first_q  <= (row_q == '0) && (seg_q == '0);
      last_q   <= job_end;
      e1_row_q <= row_q;
      e1_seg_q <= seg_q;
      chroma_q <= chroma;
    end
  end

  // SAMPLE SELECTION
  pdl_mc_seg_t segment;

  always_comb begin
    segment = '0;
    segment.info = info_q;
    segment.first = first_q;
    segment.last = last_q;
    segment.row = e1_row_q;
    segment.seg = e1_seg_q;
    for (int i = 0; i < McSegSamples; i++) begin
      if (!chroma_q || (i <= ChromaLast)) begin
        segment.samples[i] = line_q[idx_q[i]];
        segment.err = segment.err || line_err_q[BlkCountW'(idx_q[i]>>2)];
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
      .push_i (e1_valid_q),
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_q |-> !out_full);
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
