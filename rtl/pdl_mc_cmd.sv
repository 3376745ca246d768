// Command check, job split, pipe choice and order queue of the motion-compensation engine.
module pdl_mc_cmd
  import pdl_pkg::pdl_plane_e;
  import pdl_pkg::PlaneY;
  import pdl_pkg::PlaneCb;
  import pdl_pkg::PlaneCr;
  import pdl_pkg::BlkXW;
  import pdl_pkg::BlkYW;
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge,
    parameter type cmd_t = pdl_mc_cmd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic        enable_i,
    input logic        bd10_i,
    input logic [12:0] pic_width_i,
    input logic [12:0] pic_height_i,
    input logic        hold_i,

    // Commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    // Jobs, per pipe
    output logic        [McPipes-1:0] job_valid_o,
    input  logic        [McPipes-1:0] job_ready_i,
    output pdl_mc_job_t [McPipes-1:0] job_o,

    // Order queue
    output logic          order_valid_o,
    input  logic          order_ready_i,
    output pdl_mc_order_t order_o,

    // Status and events
    output logic busy_o,
    output logic accepted_o,
    output logic illegal_o
);

  localparam int unsigned PicW = 13;
  localparam int unsigned NumPlanes = 3;
  localparam int unsigned NumLists = 2;
  localparam int unsigned JobSets = Cfg.JobDepth / NumPlanes;  // commands per job queue
  localparam int unsigned CountW = $clog2(Cfg.OrderDepth + 1);
  localparam int unsigned AreaW = 2 * (McSizeW - 2);  // PU area in 4x4 blocks
  localparam int unsigned WorkW = 10;  // segments of one command and pipe, at most 848
  localparam int unsigned PipeWorkW = WorkW + $clog2(Cfg.OrderDepth + 1);
  localparam int unsigned SubW = 2;

  // Window rows and columns past the PU, T - 1
  localparam int unsigned LumaExtra = 7;
  localparam int unsigned ChromaExtra = 3;

  if (Cfg.JobDepth < NumPlanes || Cfg.JobDepth % NumPlanes != 0) begin : g_job_depth_check
    $error("JobDepth must be a positive multiple of three");
  end

  if (Cfg.OrderDepth < 2) begin : g_order_depth_check
    $error("OrderDepth must be at least two");
  end

  // One list's window in one plane kind, ends inclusive
  typedef struct packed {
    logic signed [McWinW-1:0] x0;
    logic signed [McWinW-1:0] y0;
    logic signed [McWinW-1:0] x1;
    logic signed [McWinW-1:0] y1;
    logic [McFracW-1:0]       frac_x;
    logic [McFracW-1:0]       frac_y;
  } window_t;

  typedef window_t [1:0] list_windows_t;  // chroma, luma
  typedef pdl_mc_job_t [NumPlanes-1:0] job_set_t;  // Cr, Cb, luma

  typedef struct packed {
    pdl_mc_order_t    order;
    logic             bi;
    logic [WorkW-1:0] work;
  } order_entry_t;

  // STAGE CONTROL
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;
  logic ready1;
  logic ready2;
  logic ready3;
  logic accept;
  logic push;
  logic order_pop;
  logic [CountW-1:0] unfinished_q;

  assign accept = cmd_valid_i && cmd_ready_o;
  assign ready3 = !valid3_q || push;
  assign ready2 = !valid2_q || ready3;
  assign ready1 = !valid1_q || ready2;
  assign cmd_ready_o = enable_i && !hold_i && (unfinished_q < CountW'(Cfg.OrderDepth)) && ready1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q     <= 1'b0;
      valid2_q     <= 1'b0;
      valid3_q     <= 1'b0;
      unfinished_q <= '0;
    end else begin
      if (ready1) begin
        valid1_q <= accept;
      end
      if (ready2) begin
        valid2_q <= valid1_q;
      end
      if (ready3) begin
        valid3_q <= valid2_q;
      end
      unfinished_q <= unfinished_q + CountW'(accept) - CountW'(order_pop);
    end
  end

  assign busy_o     = (unfinished_q != '0);
  assign accepted_o = accept;

  // STAGE 1: CHECK AND WINDOW ORIGINS
  cmd_t cmd1_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd1_q <= cmd_i;
    end
  end

  logic                         size_ok;
  logic                         place_ok;
  logic          [   AreaW-1:0] area;
  logic          [NumLists-1:0] predicts;
  logic          [NumLists-1:0] weights_ok;
  logic                         legal1;
  logic                         bi1;
  list_windows_t [NumLists-1:0] windows1;

  function automatic logic size_legal(logic [McSizeW-1:0] size);
    return (size[1:0] == 2'b00) && (size != '0) && (size <= McSizeW'(64));
  endfunction

  // A weight below -128 has its sign bit set and the next bit clear
  function automatic logic weight_legal(logic signed [McWeightW-1:0] weight);
    return !(weight[McWeightW-1] && !weight[McWeightW-2]);
  endfunction

  assign size_ok = size_legal(cmd1_q.w) && size_legal(cmd1_q.h);
  assign area = AreaW'(cmd1_q.w[McSizeW-1:2]) * AreaW'(cmd1_q.h[McSizeW-1:2]);
  assign place_ok = (cmd1_q.x[1:0] == 2'b00) && (cmd1_q.y[1:0] == 2'b00) &&
      (PicW'(cmd1_q.x) + PicW'(cmd1_q.w) <= pic_width_i) &&
      (PicW'(cmd1_q.y) + PicW'(cmd1_q.h) <= pic_height_i);

  for (genvar list = 0; list < NumLists; list++) begin : g_list_check
    logic signed [McWinW-1:0] luma_x;
    logic signed [McWinW-1:0] luma_y;
    logic signed [McWinW-1:0] chroma_x;
    logic signed [McWinW-1:0] chroma_y;
    logic signed [McWinW-1:0] mv_x;
    logic signed [McWinW-1:0] mv_y;
    logic [NumPlanes-1:0] plane_weight_ok;

    assign predicts[list] = cmd1_q.list[list].pred;

    for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_weight
      assign plane_weight_ok[plane] = weight_legal(cmd1_q.list[list].wt[plane].weight);
    end

    assign weights_ok[list] = !cmd1_q.explicit || !cmd1_q.list[list].pred || (&plane_weight_ok);

    assign mv_x = McWinW'(cmd1_q.list[list].mv.x);
    assign mv_y = McWinW'(cmd1_q.list[list].mv.y);
    assign luma_x = $signed(McWinW'(cmd1_q.x)) + (mv_x >>> 2);
    assign luma_y = $signed(McWinW'(cmd1_q.y)) + (mv_y >>> 2);
    assign chroma_x = $signed(McWinW'(cmd1_q.x[McPosW-1:1])) + (mv_x >>> 3);
    assign chroma_y = $signed(McWinW'(cmd1_q.y[McPosW-1:1])) + (mv_y >>> 3);

    // Luma window
    assign windows1[list][0].x0 = luma_x - McWinW'(3);
    assign windows1[list][0].y0 = luma_y - McWinW'(3);
    assign windows1[list][0].x1 = luma_x + McWinW'(cmd1_q.w) + McWinW'(LumaExtra - 4);
    assign windows1[list][0].y1 = luma_y + McWinW'(cmd1_q.h) + McWinW'(LumaExtra - 4);
    assign windows1[list][0].frac_x = {1'b0, mv_x[1:0]};
    assign windows1[list][0].frac_y = {1'b0, mv_y[1:0]};

    // Chroma window
    assign windows1[list][1].x0 = chroma_x - McWinW'(1);
    assign windows1[list][1].y0 = chroma_y - McWinW'(1);
    assign windows1[list][1].x1 = chroma_x + McWinW'(cmd1_q.w[McSizeW-1:1]) +
        McWinW'(ChromaExtra - 2);
    assign windows1[list][1].y1 = chroma_y + McWinW'(cmd1_q.h[McSizeW-1:1]) +
        McWinW'(ChromaExtra - 2);
    assign windows1[list][1].frac_x = mv_x[2:0];
    assign windows1[list][1].frac_y = mv_y[2:0];
  end

  // HEVC allows no bi-prediction of 8x4 and 4x8, hence the larger area for two lists
  assign bi1 = &predicts;
  assign legal1 = size_ok && (area >= AreaW'(2)) && place_ok && (|predicts) &&
      (!bi1 || (area >= AreaW'(4))) && (&weights_ok);

  // STAGE 2: CLAMPED BLOCK RANGES AND JOBS
  cmd_t                         cmd2_q;
  logic                         legal2_q;
  list_windows_t [NumLists-1:0] windows2_q;

  always_ff @(posedge clk_i) begin
    if (valid1_q && ready2) begin
      cmd2_q     <= cmd1_q;
      legal2_q   <= legal1;
      windows2_q <= windows1;
    end
  end

  function automatic logic [McLastW-1:0] clamp(logic signed [McWinW-1:0] value,
                                               logic [McLastW-1:0] last);
    if (value < 0) begin
      return '0;
    end else if (value > $signed(McWinW'(last))) begin
      return last;
    end
    return McLastW'(value);
  endfunction

  logic [McLastW-1:0] luma_last_x;
  logic [McLastW-1:0] luma_last_y;
  logic [McLastW-1:0] chroma_last_x;
  logic [McLastW-1:0] chroma_last_y;
  logic [McLog2WdW-1:0] luma_log2wd;
  logic [McLog2WdW-1:0] chroma_log2wd;
  logic [McLog2WdW-1:0] depth_shift;
  logic bi2;
  logic [WorkW-1:0] work2;
  logic [3:0] luma_segments;
  logic [2:0] chroma_segments;
  logic [McSizeW-1:0] luma_rows;
  logic [McSizeW-2:0] chroma_rows;
  job_set_t [NumLists-1:0] jobs2;

  assign luma_last_x = McLastW'(pic_width_i - PicW'(1));
  assign luma_last_y = McLastW'(pic_height_i - PicW'(1));
  assign chroma_last_x = McLastW'(pic_width_i[PicW-1:1] - (PicW - 1)'(1));
  assign chroma_last_y = McLastW'(pic_height_i[PicW-1:1] - (PicW - 1)'(1));

  // log2WD is the denominator plus 14 - BD
  assign depth_shift = bd10_i ? McLog2WdW'(4) : McLog2WdW'(6);
  assign luma_log2wd = McLog2WdW'(cmd2_q.luma_denom) + depth_shift;
  assign chroma_log2wd = McLog2WdW'(cmd2_q.chroma_denom) + depth_shift;

  // Work of one pipe in window segments, for the uni-prediction pipe choice
  assign luma_segments = 4'((cmd2_q.w + McSizeW'(7)) >> 3);
  assign chroma_segments = 3'((cmd2_q.w + McSizeW'(15)) >> 4);
  assign luma_rows = cmd2_q.h + McSizeW'(LumaExtra);
  assign chroma_rows = cmd2_q.h[McSizeW-1:1] + (McSizeW - 1)'(ChromaExtra);
  assign work2 = legal2_q ? WorkW'(luma_rows) * WorkW'(luma_segments) +
      WorkW'({chroma_rows, 1'b0}) * WorkW'(chroma_segments) : '0;

  assign bi2 = cmd2_q.list[0].pred && cmd2_q.list[1].pred;

  // The position is used up by the first stage
  logic unused_position;
  assign unused_position = ^{cmd2_q.x, cmd2_q.y};

  for (genvar list = 0; list < NumLists; list++) begin : g_list_jobs
    for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_plane
      localparam int unsigned Kind = (plane == 0) ? 0 : 1;
      window_t                   window;
      logic        [McLastW-1:0] last_x;
      logic        [McLastW-1:0] last_y;
      logic        [McLastW-1:0] first_col;
      logic        [McLastW-1:0] last_col;
      logic        [McLastW-1:0] first_row;
      logic        [McLastW-1:0] last_row;
      pdl_mc_job_t               job;

      assign window = windows2_q[list][Kind];
      assign last_x = (plane == 0) ? luma_last_x : chroma_last_x;
      assign last_y = (plane == 0) ? luma_last_y : chroma_last_y;
      assign first_col = clamp(window.x0, last_x);
      assign last_col = clamp(window.x1, last_x);
      assign first_row = clamp(window.y0, last_y);
      assign last_row = clamp(window.y1, last_y);

      always_comb begin
        job               = '0;
        job.info.plane    = pdl_plane_e'(plane);
        job.info.bi       = bi2;
        job.info.pu_last  = (plane == NumPlanes - 1);
        job.info.frac_x   = window.frac_x;
        job.info.frac_y   = window.frac_y;
        job.info.w        = (plane == 0) ? cmd2_q.w : McSizeW'(cmd2_q.w[McSizeW-1:1]);
        job.info.h        = (plane == 0) ? cmd2_q.h : McSizeW'(cmd2_q.h[McSizeW-1:1]);
        job.info.explicit = cmd2_q.explicit;
        job.info.log2wd   = (plane == 0) ? luma_log2wd : chroma_log2wd;
        job.info.weight   = cmd2_q.list[list].wt[plane].weight;
        job.info.offset   = cmd2_q.list[list].wt[plane].offset;
        job.slot          = cmd2_q.list[list].slot;
        job.ox            = window.x0;
        job.oy            = window.y0;
        job.last_x        = last_x;
        job.last_y        = last_y;
        job.bx0           = BlkXW'(first_col >> 2);
        job.bx1           = BlkXW'(last_col >> 2);
        job.by0           = BlkYW'(first_row >> 2);
        job.by1           = BlkYW'(last_row >> 2);
      end

      assign jobs2[list][plane] = job;
    end
  end

  // STAGE 3: PIPE CHOICE AND PUSH
  logic                    legal3_q;
  logic                    bi3_q;
  logic                    uni_list3_q;  // the predicting list of a uni command
  logic     [   McIdW-1:0] id3_q;
  logic     [   WorkW-1:0] work3_q;
  job_set_t [NumLists-1:0] jobs3_q;

  always_ff @(posedge clk_i) begin
    if (valid2_q && ready3) begin
      legal3_q    <= legal2_q;
      bi3_q       <= bi2;
      uni_list3_q <= !cmd2_q.list[0].pred;
      id3_q       <= cmd2_q.id;
      work3_q     <= work2;
      jobs3_q     <= jobs2;
    end
  end

  logic        [McPipes-1:0]                set_full;
  logic        [McPipes-1:0]                set_push;
  job_set_t    [McPipes-1:0]                set_data;
  logic        [McPipes-1:0][PipeWorkW-1:0] work_q;
  logic                                     uni_pipe;
  logic                                     less_work_pipe;
  pdl_mc_src_e                              src3;

  // A uni command goes to the pipe with less work queued, or to the only pipe with room
  assign less_work_pipe = (work_q[1] < work_q[0]);
  assign uni_pipe = (set_full[0] != set_full[1]) ? set_full[0] : less_work_pipe;

  always_comb begin
    set_push = '0;
    push     = 1'b0;
    src3     = McFromNone;
    if (valid3_q) begin
      if (!legal3_q) begin
        push = 1'b1;
      end else if (bi3_q) begin
        push     = !set_full[0] && !set_full[1];
        set_push = {McPipes{push}};
        src3     = McFromPipe0;
      end else begin
        push               = !set_full[uni_pipe];
        set_push[uni_pipe] = push;
        src3               = uni_pipe ? McFromPipe1 : McFromPipe0;
      end
    end
  end

  assign set_data[0] = jobs3_q[bi3_q?1'b0 : uni_list3_q];
  assign set_data[1] = jobs3_q[bi3_q?1'b1 : uni_list3_q];
  assign illegal_o   = push && !legal3_q;

  // JOB QUEUES
  // Each entry holds the three jobs of one command and pipe, handed out one at a time.
  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_queue
    logic                set_pop;
    logic                set_empty;
    job_set_t            head;
    logic     [SubW-1:0] sub_q;
    logic                job_pop;

    // Occupancy is not needed, only full and empty
    /* verilator lint_off PINCONNECTEMPTY */
    pdl_fifo #(
        .Depth (JobSets),
        .data_t(job_set_t)
    ) u_jobs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (set_push[pipe]),
        .data_i (set_data[pipe]),
        .full_o (set_full[pipe]),
        .pop_i  (set_pop),
        .data_o (head),
        .empty_o(set_empty),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign job_valid_o[pipe] = !set_empty;
    assign job_o[pipe]       = head[sub_q];
    assign job_pop           = job_valid_o[pipe] && job_ready_i[pipe];
    assign set_pop           = job_pop && (sub_q == SubW'(NumPlanes - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sub_q <= '0;
      end else if (job_pop) begin
        sub_q <= set_pop ? '0 : sub_q + 1'b1;
      end
    end
  end

  // ORDER QUEUE
  order_entry_t              order_in;
  order_entry_t              order_head;
  logic                      order_full;
  logic                      order_empty;
  logic         [CountW-1:0] order_count;  // read by the assertions only

  assign order_in.order.id  = id3_q;
  assign order_in.order.src = src3;
  assign order_in.bi        = legal3_q && bi3_q;
  assign order_in.work      = work3_q;

  pdl_fifo #(
      .Depth (Cfg.OrderDepth),
      .data_t(order_entry_t)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (order_in),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign order_valid_o = !order_empty;
  assign order_o       = order_head.order;
  assign order_pop     = order_valid_o && order_ready_i;

  // QUEUED WORK PER PIPE
  // A command's work is returned when its last beat leaves, so the count also covers the
  // beats waiting in the output queues.
  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_work
    logic add;
    logic sub;

    assign add = set_push[pipe];
    assign sub = order_pop && ((order_head.order.src == pdl_mc_src_e'(pipe)) ||
        ((pipe == 1) && order_head.bi));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        work_q[pipe] <= '0;
      end else begin
        work_q[pipe] <= work_q[pipe] + (add ? PipeWorkW'(work3_q) : '0) -
            (sub ? PipeWorkW'(order_head.work) : '0);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));
  a_order_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_valid_o && !order_ready_i |=> order_valid_o && $stable(
      order_o
  ));
  a_unfinished_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unfinished_q <= CountW'(Cfg.OrderDepth));
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !order_full);
  a_unfinished_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unfinished_q == CountW'(valid1_q) + CountW'(valid2_q) + CountW'(valid3_q) + order_count);
  a_busy_while_in_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid1_q || valid2_q || valid3_q) |-> busy_o);
  a_no_accept_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold_i || !enable_i) |-> !cmd_ready_o);
  a_bi_pushed_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && legal3_q && bi3_q |-> &set_push);
  a_uni_pushed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && legal3_q && !bi3_q |-> $onehot(
      set_push
  ));
  a_illegal_pushes_no_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !legal3_q |-> set_push == '0);
  a_geometry_stable_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o && $past(
      busy_o
  ) |-> $stable(
      pic_width_i
  ) && $stable(
      pic_height_i
  ) && $stable(
      bd10_i
  ));

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_job_checks
    a_job_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[pipe] && !job_ready_i[pipe] |=> job_valid_o[pipe] && $stable(
        job_o[pipe]
    ));
    a_job_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[pipe] |-> job_o[pipe].bx0 <= job_o[pipe].bx1 &&
        job_o[pipe].by0 <= job_o[pipe].by1 &&
        job_o[pipe].bx1 <= BlkXW'(job_o[pipe].last_x >> 2) &&
        job_o[pipe].by1 <= BlkYW'(job_o[pipe].last_y >> 2));
    a_work_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        work_q[pipe] <= PipeWorkW'(848 * Cfg.OrderDepth));
  end
`endif

endmodule
