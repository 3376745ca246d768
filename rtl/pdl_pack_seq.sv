// Write-order checks, filler insertion and page-take decisions of the packer.
module pdl_pack_seq
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type cblk_t = pdl_cblk_t,
    parameter type step_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Table fields of the geometry are used by the datapath only.
    /* verilator lint_off UNUSEDSIGNAL */
    input pdl_geom_t                geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NumSlots-1:0] slot_alloc_i,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  cblk_t in_blk_i,

    output logic [SlotW-1:0] row_query_slot_o,
    output logic [ RowW-1:0] row_query_row_o,
    input  logic             row_query_committed_i,

    input logic             report_valid_i,  // row commit reported to the register block
    input logic [SlotW-1:0] report_slot_i,
    input logic [ RowW-1:0] report_row_i,

    output logic  step_valid_o,
    input  logic  step_ready_i,
    output step_t step_o,

    output logic     err_valid_o,
    output pdl_err_t err_o,

    output logic [NumSlots-1:0] slot_busy_o
);

  localparam int unsigned NumCtx = Cfg.NumCtx;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned PosW = $clog2(PageBits) + 1;  // 0 to 32,768
  localparam int unsigned OffW = $clog2(WordBits);
  localparam int unsigned WordIdxW = $clog2(PageWords);
  localparam int unsigned ColW = 8;
  localparam int unsigned UnitW = 4;
  localparam int unsigned BlkIdxW = 5;
  localparam int unsigned CoordW = 14;  // block coordinate before truncation
  localparam int unsigned ClosedDepth = 2;  // accepted commits of a context not yet reported

  typedef struct packed {
    pdl_plane_e       plane;
    logic [BlkXW-1:0] x;
    logic [BlkYW-1:0] y;
    logic             outside;
  } pos_t;

  // Plane and block coordinates of a grid position in stream order
  function automatic pos_t grid_position(input pdl_ctu_e ctu_size, input logic [PelW-1:0] width,
                                         input logic [PelW-1:0] height, input logic [ColW-1:0] col,
                                         input logic [UnitW-1:0] unit,
                                         input logic [BlkIdxW-1:0] blk, input logic [RowW-1:0] row);
    pos_t              pos;
    logic [       1:0] unit_x;
    logic [       1:0] unit_y;
    logic [CoordW-1:0] x;
    logic [CoordW-1:0] y;
    logic [CoordW+1:0] x_pel;
    logic [CoordW+1:0] y_pel;
    unit_x = {unit[2], unit[0]};
    unit_y = {unit[3], unit[1]};
    if (!blk[4]) begin
      pos.plane = PlaneY;
      x = (CoordW'(col) << (2 + ctu_size)) | CoordW'({unit_x, blk[2], blk[0]});
      y = (CoordW'(row) << (2 + ctu_size)) | CoordW'({unit_y, blk[3], blk[1]});
      x_pel = {x, 2'b00};
      y_pel = {y, 2'b00};
    end else begin
      pos.plane = blk[2] ? PlaneCr : PlaneCb;
      x = (CoordW'(col) << (1 + ctu_size)) | CoordW'({unit_x, blk[0]});
      y = (CoordW'(row) << (1 + ctu_size)) | CoordW'({unit_y, blk[1]});
      x_pel = {x[CoordW-2:0], 3'b000};
      y_pel = {y[CoordW-2:0], 3'b000};
    end
    pos.x = x[BlkXW-1:0];
    pos.y = y[BlkYW-1:0];
    pos.outside = (x_pel >= (CoordW + 2)'(width)) || (y_pel >= (CoordW + 2)'(height));
    return pos;
  endfunction

  // INPUT STAGE
  logic              in_row_shape;
  logic  [ RowW-1:0] in_row;
  logic  [BlkYW-1:0] in_row_mask;

  logic              beat_valid_q;
  cblk_t             beat_q;
  logic              beat_row_shape_q;
  logic              beat_row_committed_q;
  logic  [ RowW-1:0] beat_row_q;
  logic              beat_take;
  logic              in_reported;
  logic              beat_reported;

  assign in_row_mask = (BlkYW'(4) << geom_i.ctu_size) - 1'b1;
  assign in_row = RowW'(in_blk_i.y >> (2 + geom_i.ctu_size));
  assign in_row_shape = (in_blk_i.plane == PlaneY) && (in_blk_i.x == '0) &&
      ((in_blk_i.y & in_row_mask) == '0) && ((BlkYW + 1)'(in_row) ==
      (BlkYW + 1)'(in_blk_i.y >> (2 + geom_i.ctu_size))) && (in_row < geom_i.height_ctus);

  assign row_query_slot_o = in_blk_i.slot;
  assign row_query_row_o = in_row;
  assign in_ready_o = !beat_valid_q || beat_take;

  // A report in the query clock is not in the answer yet, and one while the beat waits
  // here comes after it, so both are folded into the beat's committed flag.
  assign in_reported = report_valid_i && (report_slot_i == in_blk_i.slot) &&
      (report_row_i == in_row);
  assign beat_reported = report_valid_i && (report_slot_i == beat_q.slot) &&
      (report_row_i == beat_row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      beat_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      beat_row_committed_q <= row_query_committed_i || in_reported;
    end else if (beat_reported) begin
      beat_row_committed_q <= 1'b1;
    end
  end

  // Bits above the block size are cleared here so that the residue merge can OR them in.
  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      beat_q <= in_blk_i;
      beat_q.bits <= in_blk_i.bits & ~({MaxBlockBits{1'b1}} << in_blk_i.size);
      beat_row_shape_q <= in_row_shape;
      beat_row_q <= in_row;
    end
  end

  // CONTEXT STATE
  logic [ NumCtx-1:0]                             row_open_q;
  logic [ NumCtx-1:0][      SlotW-1:0]            slot_q;
  logic [ NumCtx-1:0][       RowW-1:0]            row_q;
  logic [ NumCtx-1:0][       ColW-1:0]            col_q;
  logic [ NumCtx-1:0][      UnitW-1:0]            unit_q;
  logic [ NumCtx-1:0][    BlkIdxW-1:0]            blk_q;
  pos_t [ NumCtx-1:0]                             expect_q;
  logic [ NumCtx-1:0]                             row_end_q;
  logic [ NumCtx-1:0]                             page_open_q;
  logic [ NumCtx-1:0][      SlotW-1:0]            page_slot_q;
  logic [ NumCtx-1:0][       PosW-1:0]            bit_pos_q;
  logic [ NumCtx-1:0][ClosedDepth-1:0]            closed_valid_q;
  logic [ NumCtx-1:0][ClosedDepth-1:0][SlotW-1:0] closed_slot_q;
  logic [ NumCtx-1:0][ClosedDepth-1:0][ RowW-1:0] closed_row_q;

  logic                                           filler_q;
  logic [CtxIdxW-1:0]                             filler_ctx_q;

  // SOURCE SELECT
  logic                                           filler_live;
  logic                                           filler_go;
  logic                                           beat_go;
  logic [CtxIdxW-1:0]                             ctx;
  logic                                           ctx_ok;
  logic                                           slot_ok;
  logic                                           order_ok;
  logic                                           row_taken;
  logic                                           accept;
  logic                                           slot_err;
  logic                                           order_err;
  logic                                           block_step;
  logic                                           row_start;

  assign filler_live = filler_q && row_open_q[filler_ctx_q] && slot_alloc_i[slot_q[filler_ctx_q]];
  assign filler_go = filler_live && step_ready_i;
  assign beat_go = beat_valid_q && !filler_q && step_ready_i;
  assign beat_take = beat_go;
  assign ctx_ok = (32'(beat_q.ctx) < NumCtx);
  assign ctx = filler_q ? filler_ctx_q : CtxIdxW'(beat_q.ctx);
  assign slot_ok = slot_alloc_i[beat_q.slot];

  // Row open in a context, or closed by a commit that is not reported yet
  always_comb begin
    row_taken = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (row_open_q[c] && (slot_q[c] == beat_q.slot) && (row_q[c] == beat_row_q)) begin
        row_taken = 1'b1;
      end
      for (int k = 0; k < ClosedDepth; k++) begin
        if (closed_valid_q[c][k] && (closed_slot_q[c][k] == beat_q.slot) &&
            (closed_row_q[c][k] == beat_row_q)) begin
          row_taken = 1'b1;
        end
      end
    end
  end

  // ORDER CHECK
  always_comb begin
    if (beat_q.commit) begin
      order_ok = row_open_q[ctx] && (slot_q[ctx] == beat_q.slot) &&
          (BlkYW'(row_q[ctx]) == beat_q.y) && row_end_q[ctx];
    end else if (row_open_q[ctx]) begin
      order_ok = (slot_q[ctx] == beat_q.slot) && !row_end_q[ctx] &&
          (expect_q[ctx].plane == beat_q.plane) && (expect_q[ctx].x == beat_q.x) &&
          (expect_q[ctx].y == beat_q.y);
    end else begin
      order_ok = beat_row_shape_q && !beat_row_committed_q && !row_taken;
    end
  end

  assign accept = beat_go && slot_ok && ctx_ok && order_ok;
  assign slot_err = beat_go && !slot_ok;
  assign order_err = beat_go && slot_ok && !(ctx_ok && order_ok);
  assign block_step = filler_go || (accept && !beat_q.commit);
  assign row_start = accept && !beat_q.commit && !row_open_q[ctx];

  // NEXT POSITION
  logic [   ColW-1:0] cur_col;
  logic [  UnitW-1:0] cur_unit;
  logic [BlkIdxW-1:0] cur_blk;
  logic [   RowW-1:0] cur_row;
  logic [  SlotW-1:0] cur_slot;
  logic [   ColW-1:0] next_col;
  logic [  UnitW-1:0] next_unit;
  logic [BlkIdxW-1:0] next_blk;
  logic               next_row_end;
  pos_t               next_pos;
  logic               blk_last;
  logic               unit_last;

  assign cur_col = row_start ? '0 : col_q[ctx];
  assign cur_unit = row_start ? '0 : unit_q[ctx];
  assign cur_blk = row_start ? '0 : blk_q[ctx];
  assign cur_row = row_start ? beat_row_q : row_q[ctx];
  assign cur_slot = filler_q ? slot_q[ctx] : beat_q.slot;

  assign blk_last = (cur_blk == BlkIdxW'(GroupBlocks - 1));
  assign unit_last = (cur_unit == UnitW'(geom_i.groups_per_ctu - 1'b1));
  assign next_blk = blk_last ? '0 : cur_blk + 1'b1;
  assign next_unit = !blk_last ? cur_unit : (unit_last ? '0 : cur_unit + 1'b1);
  assign next_col = (blk_last && unit_last) ? cur_col + 1'b1 : cur_col;
  assign next_row_end = (next_col == geom_i.width_ctus);
  assign next_pos = grid_position(
      geom_i.ctu_size, geom_i.width, geom_i.height, next_col, next_unit, next_blk, cur_row
  );

  // PAGE POSITION
  logic [BlkSizeW-1:0] size;
  logic [    PosW-1:0] pos;
  logic                same_page;
  logic                over;
  logic                take;
  logic                split;
  logic                start_new;
  logic [    PosW-1:0] end_pos;
  logic [    OffW-1:0] word_off;
  logic [         1:0] words_done;
  logic [WordIdxW-1:0] word_idx;
  logic [    PosW-1:0] next_bit_pos;
  logic [    PosW-1:0] commit_bit_pos;

  assign size = filler_q ? (geom_i.bd10 ? BlkSizeW'(10) : BlkSizeW'(8)) : beat_q.size;
  assign pos = bit_pos_q[ctx];
  assign same_page = page_open_q[ctx] && (page_slot_q[ctx] == cur_slot);
  assign over = (pos + PosW'(size)) > PosW'(PageBits);
  assign take = !same_page || over;
  assign split = same_page && over && (pos != PosW'(PageBits));
  assign start_new = take && !split;
  assign word_off = start_new ? '0 : pos[OffW-1:0];
  assign word_idx = start_new ? '0 : pos[OffW+:WordIdxW];
  assign end_pos = start_new ? PosW'(size) : pos + PosW'(size);
  assign words_done = 2'(((OffW + 2)'(word_off) + (OffW + 2)'(size)) >> OffW);
  assign next_bit_pos = split ? end_pos - PosW'(PageBits) : end_pos;
  assign commit_bit_pos = (pos[OffW-1:0] == '0) ? pos : {pos[PosW-1:OffW] + 1'b1, {OffW{1'b0}}};

  // STEP TO THE DATAPATH
  always_comb begin
    step_o = '0;
    step_o.commit = !filler_q && beat_q.commit;
    step_o.ctx = CtxW'(ctx);
    step_o.slot = cur_slot;
    step_o.row_start = row_start;
    step_o.row = cur_row;
    step_o.blk = cur_blk;
    step_o.r = filler_q ? '0 : beat_q.r;
    step_o.size = size;
    step_o.bits = filler_q ? '0 : beat_q.bits;
    step_o.take = take;
    step_o.split = split;
    step_o.start_off = pos[PosW-2:0];
    step_o.end_off = next_bit_pos[PosW-2:0];
    step_o.word_off = word_off;
    step_o.words = words_done;
    step_o.word_new[0] = start_new;
    step_o.word_new[1] = start_new || (split && (word_idx == '1));
    step_o.word_idx[0] = word_idx;
    step_o.word_idx[1] = word_idx + 1'b1;
    if (step_o.commit) begin
      step_o.take = 1'b0;
      step_o.split = 1'b0;
      step_o.words = '0;
      step_o.word_new = '0;
      step_o.pad = (pos[OffW-1:0] != '0);
      step_o.word_off = pos[OffW-1:0];
      step_o.word_idx[0] = pos[OffW+:WordIdxW];
      step_o.word_idx[1] = '0;
    end
  end

  assign step_valid_o = accept || filler_go;

  // CLOSED ROW RECORD
  // A context holds at most two unreported commits: one waiting for its writes to
  // issue and one stalled behind it, with fewer than a row of steps in between.
  logic [$clog2(ClosedDepth)-1:0] closed_free;

  assign closed_free = closed_valid_q[ctx][0] ? 1'b1 : 1'b0;

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_open_q     <= '0;
      slot_q         <= '0;
      row_q          <= '0;
      col_q          <= '0;
      unit_q         <= '0;
      blk_q          <= '0;
      expect_q       <= '0;
      row_end_q      <= '0;
      page_open_q    <= '0;
      page_slot_q    <= '0;
      bit_pos_q      <= '0;
      closed_valid_q <= '0;
      closed_slot_q  <= '0;
      closed_row_q   <= '0;
      filler_q       <= 1'b0;
      filler_ctx_q   <= '0;
    end else begin
      // Contexts bound to a slot that left ALLOCATED are cleared.
      for (int c = 0; c < NumCtx; c++) begin
        if (!slot_alloc_i[slot_q[c]]) begin
          row_open_q[c] <= 1'b0;
        end
        if (!slot_alloc_i[page_slot_q[c]]) begin
          page_open_q[c] <= 1'b0;
          bit_pos_q[c]   <= '0;
        end
        for (int k = 0; k < ClosedDepth; k++) begin
          if (!slot_alloc_i[closed_slot_q[c][k]] || (report_valid_i &&
              (report_slot_i == closed_slot_q[c][k]) && (report_row_i == closed_row_q[c][k]))) begin
            closed_valid_q[c][k] <= 1'b0;
          end
        end
      end

      if (filler_q && (!filler_live || filler_go)) begin
        filler_q <= 1'b0;
      end

      if (block_step) begin
        row_open_q[ctx]  <= 1'b1;
        slot_q[ctx]      <= cur_slot;
        row_q[ctx]       <= cur_row;
        col_q[ctx]       <= next_col;
        unit_q[ctx]      <= next_unit;
        blk_q[ctx]       <= next_blk;
        expect_q[ctx]    <= next_pos;
        row_end_q[ctx]   <= next_row_end;
        page_open_q[ctx] <= 1'b1;
        page_slot_q[ctx] <= cur_slot;
        bit_pos_q[ctx]   <= next_bit_pos;
        filler_q         <= !next_row_end && next_pos.outside;
        filler_ctx_q     <= ctx;
      end

      if (accept && beat_q.commit) begin
        row_open_q[ctx] <= 1'b0;
        bit_pos_q[ctx] <= commit_bit_pos;
        closed_valid_q[ctx][closed_free] <= 1'b1;
        closed_slot_q[ctx][closed_free] <= beat_q.slot;
        closed_row_q[ctx][closed_free] <= row_q[ctx];
      end
    end
  end

  // ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= slot_err || order_err;
      if (slot_err || order_err) begin
        err_o.code   <= slot_err ? IrqWrSlotErr : IrqWrOrderErr;
        err_o.slot   <= beat_q.slot;
        err_o.source <= beat_q.ctx;
        err_o.plane  <= beat_q.plane;
        err_o.x      <= beat_q.x;
        err_o.y      <= beat_q.y;
      end
    end
  end

  // SLOT OCCUPANCY
  always_comb begin
    slot_busy_o = '0;
    if (beat_valid_q) begin
      slot_busy_o[beat_q.slot] = 1'b1;
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (row_open_q[c]) begin
        slot_busy_o[slot_q[c]] = 1'b1;
      end
      if (page_open_q[c]) begin
        slot_busy_o[page_slot_q[c]] = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(filler_go && beat_go));
  a_step_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_o |-> step_ready_i);
  a_fresh_page_starts_at_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_step && start_new && page_open_q[ctx] && (page_slot_q[ctx] == cur_slot)
      |-> pos[OffW-1:0] == '0);
  a_row_start_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_start && page_open_q[ctx] |-> pos[OffW-1:0] == '0);
  a_bit_pos_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_step |-> next_bit_pos <= PosW'(PageBits));
  a_closed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && beat_q.commit |-> !closed_valid_q[ctx][closed_free]);
  a_filler_only_open_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filler_go |-> row_open_q[filler_ctx_q] && !row_end_q[filler_ctx_q]);
`endif

endmodule
