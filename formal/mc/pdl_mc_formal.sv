// Formal harness for the motion-compensation engine at two read ports and a small picture.
module pdl_mc_formal
  import pdl_pkg::ApbAddrW;
  import pdl_pkg::ApbDataW;
  import pdl_pkg::pdl_rd_req_t;
  import pdl_pkg::pdl_rd_rsp_t;
  import pdl_mc_pkg::*;
#(
    parameter int unsigned PicMaxF = 64,  // largest picture side, luma samples
    parameter int unsigned PortFifoDepthF = 4,
    parameter int unsigned OrderDepthF = 2,
    parameter int unsigned ProgressF = 128,  // oldest command finished within, in clocks
    localparam int unsigned NumPortsF = 2,
    localparam int unsigned RspBits = $bits(pdl_rd_rsp_t) - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic                                     cmd_valid_i,
    input pdl_mc_cmd_t                              cmd_i,
    input logic        [NumPortsF-1:0]              req_ready_i,
    input logic        [NumPortsF-1:0]              rsp_valid_i,
    input logic        [NumPortsF-1:0]              rsp_err_i,
    input logic        [NumPortsF-1:0][RspBits-1:0] rsp_samples_i,
    input logic                                     out_ready_i,
    input logic                                     apb_start_i,
    input logic                                     apb_write_i,
    input logic        [ ApbAddrW-1:0]              apb_addr_i,
    input logic        [ ApbDataW-1:0]              apb_data_i,

    // Environment state, so that a testbench can keep to the assumptions
    output logic                 cmd_ready_o,
    output logic [NumPortsF-1:0] req_valid_o,
    output logic [NumPortsF-1:0] req_due_o,
    output logic [NumPortsF-1:0] rsp_open_o,
    output logic [NumPortsF-1:0] rsp_due_o,
    output logic                 out_valid_o,
    output logic                 out_due_o,
    output logic                 apb_access_o
);

  localparam pdl_mc_cfg_t CfgFormal = '{
      NumPorts: NumPortsF,
      SampleW: 8,
      MaxWidth: PicMaxF,
      MaxHeight: PicMaxF,
      PortFifoDepth: PortFifoDepthF,
      OutFifoDepth: 8,
      OrderDepth: OrderDepthF,
      JobDepth: 3
  };

  // Environment bounds, in clocks
  localparam int unsigned ReqWait = 2;
  localparam int unsigned RspWait = 3;
  localparam int unsigned OutWait = 2;

  localparam int unsigned WaitW = 3;
  localparam int unsigned AgeW = $clog2(ProgressF + 1) + 1;  // ages saturate above the bound
  localparam int unsigned FlightW = 6;  // requests in flight per port, up to 32
  localparam int unsigned OccW = 8;
  localparam int unsigned ShadowW = $clog2(OrderDepthF + 1);

  // DESIGN
  logic                          cmd_ready;
  logic          [NumPortsF-1:0] rd_req_valid;
  pdl_rd_req_t   [NumPortsF-1:0] rd_req;
  logic          [NumPortsF-1:0] rd_rsp_ready;
  pdl_rd_rsp_t   [NumPortsF-1:0] rd_rsp;
  logic                          out_valid;
  pdl_mc_beat8_t                 out;
  logic                          apb_access_q;
  logic                          apb_write_q;
  logic          [ ApbAddrW-1:0] apb_addr_q;
  logic          [ ApbDataW-1:0] apb_data_q;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic          [ ApbAddrW-1:0] paddr;
  logic          [ ApbDataW-1:0] pwdata;

  always_comb begin
    for (int p = 0; p < NumPortsF; p++) begin
      rd_rsp[p].err     = rsp_err_i[p];
      rd_rsp[p].samples = rsp_samples_i[p];
    end
  end

  // APB transfers are made here from one free start, so every transfer keeps
  // to the setup and access phases
  assign psel    = apb_start_i || apb_access_q;
  assign penable = apb_access_q;
  assign pwrite  = apb_access_q ? apb_write_q : apb_write_i;
  assign paddr   = apb_access_q ? apb_addr_q : apb_addr_i;
  assign pwdata  = apb_access_q ? apb_data_q : apb_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_access_q <= 1'b0;
      apb_write_q  <= 1'b0;
      apb_addr_q   <= '0;
      apb_data_q   <= '0;
    end else begin
      apb_access_q <= apb_start_i && !apb_access_q;
      if (!apb_access_q) begin
        apb_write_q <= apb_write_i;
        apb_addr_q  <= apb_addr_i;
        apb_data_q  <= apb_data_i;
      end
    end
  end

  assign apb_access_o = apb_access_q;

  /* verilator lint_off PINCONNECTEMPTY */
  pdl_mc #(
      .Cfg     (CfgFormal),
      .cmd_t   (pdl_mc_cmd_t),
      .beat_t  (pdl_mc_beat8_t),
      .rd_req_t(pdl_rd_req_t),
      .rd_rsp_t(pdl_rd_rsp_t)
  ) u_mc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(req_ready_i),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready_i),
      .out_o         (out),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (4'hF),
      .pprot_i       (3'd0),
      .pready_o      (),
      .prdata_o      (),
      .pslverr_o     (),
      .irq_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cmd_ready_o = cmd_ready;
  assign req_valid_o = rd_req_valid;
  assign out_valid_o = out_valid;

  // PORT MODEL
  // Each port counts its accepted and unanswered requests and answers them
  // in order. The oldest is answered at the latest RspWait clocks after it
  // became the oldest, and a request is taken at the latest ReqWait clocks
  // after it is first offered.
  logic [NumPortsF-1:0][FlightW-1:0] flight_q;
  logic [NumPortsF-1:0][   AgeW-1:0] rsp_age_q;
  logic [NumPortsF-1:0][  WaitW-1:0] req_wait_q;
  logic [NumPortsF-1:0]              req_taken;
  logic [NumPortsF-1:0]              rsp_taken;

  always_comb begin
    for (int p = 0; p < NumPortsF; p++) begin
      req_taken[p]  = rd_req_valid[p] && req_ready_i[p];
      rsp_taken[p]  = rsp_valid_i[p] && rd_rsp_ready[p];
      rsp_open_o[p] = (flight_q[p] != '0);
      rsp_due_o[p]  = rsp_open_o[p] && (rsp_age_q[p] >= AgeW'(RspWait));
      req_due_o[p]  = rd_req_valid[p] && (req_wait_q[p] >= WaitW'(ReqWait));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q   <= '0;
      rsp_age_q  <= '0;
      req_wait_q <= '0;
    end else begin
      for (int p = 0; p < NumPortsF; p++) begin
        flight_q[p] <= flight_q[p] + FlightW'(req_taken[p]) - FlightW'(rsp_valid_i[p]);
        if (rsp_valid_i[p] || (flight_q[p] == '0)) begin
          rsp_age_q[p] <= '0;
        end else if (!rsp_age_q[p][AgeW-1]) begin
          rsp_age_q[p] <= rsp_age_q[p] + 1'b1;
        end
        if (rd_req_valid[p] && !req_ready_i[p]) begin
          req_wait_q[p] <= req_wait_q[p] + 1'b1;
        end else begin
          req_wait_q[p] <= '0;
        end
      end
    end
  end

  // OUTPUT WAIT
  logic [WaitW-1:0] out_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wait_q <= '0;
    end else if (out_valid && !out_ready_i) begin
      out_wait_q <= out_wait_q + 1'b1;
    end else begin
      out_wait_q <= '0;
    end
  end

  assign out_due_o = out_valid && (out_wait_q >= WaitW'(OutWait));

  // LEGALITY
  // The rules of the interface specification, with the picture size of the
  // registers in the clock of acceptance.
  typedef struct packed {
    logic [McIdW-1:0]   id;
    logic               legal;
    logic [McSizeW-1:0] w;
    logic [McSizeW-1:0] h;
  } shadow_t;

  function automatic logic size_ok(logic [McSizeW-1:0] size);
    return (size[1:0] == 2'b00) && (size != '0) && (size <= McSizeW'(64));
  endfunction

  function automatic logic weights_ok(pdl_mc_list_t list);
    logic ok;
    ok = 1'b1;
    for (int plane = 0; plane < 3; plane++) begin
      ok = ok && (int'(list.wt[plane].weight) >= -128);
    end
    return ok;
  endfunction

  logic [13:0] cmd_area;
  logic        cmd_size_ok;
  logic        cmd_place_ok;
  logic        cmd_lists_ok;
  logic        cmd_legal;

  assign cmd_area = 14'(cmd_i.w) * 14'(cmd_i.h);
  assign cmd_size_ok = size_ok(cmd_i.w) && size_ok(cmd_i.h) && (cmd_area >= 14'd32);
  assign cmd_place_ok = (cmd_i.x[1:0] == 2'b00) && (cmd_i.y[1:0] == 2'b00)
      && (14'(cmd_i.x) + 14'(cmd_i.w) <= 14'(u_mc.pic_width))
      && (14'(cmd_i.y) + 14'(cmd_i.h) <= 14'(u_mc.pic_height));
  assign cmd_lists_ok = (cmd_i.list[0].pred || cmd_i.list[1].pred)
      && (!(cmd_i.list[0].pred && cmd_i.list[1].pred) || (cmd_area >= 14'd64))
      && (!cmd_i.explicit || !cmd_i.list[0].pred || weights_ok(
      cmd_i.list[0]
  )) && (!cmd_i.explicit || !cmd_i.list[1].pred || weights_ok(
      cmd_i.list[1]
  ));
  assign cmd_legal = cmd_size_ok && cmd_place_ok && cmd_lists_ok;

  // SHADOW ORDER
  // The accepted and unfinished commands in acceptance order, the position
  // of the next beat of the oldest one, and its age since it became the
  // oldest.
  shadow_t [OrderDepthF-1:0] shadow_q;
  shadow_t [OrderDepthF-1:0] shadow_next;
  logic    [    ShadowW-1:0] count_q;
  logic    [       AgeW-1:0] head_age_q;
  logic                      accept;
  logic                      taken;
  logic                      finish;

  assign accept = cmd_valid_i && cmd_ready;
  assign taken  = out_valid && out_ready_i;
  assign finish = taken && out.last;

  always_comb begin
    logic [ShadowW-1:0] level;
    shadow_next = shadow_q;
    level = count_q;
    if (finish && (level != '0)) begin
      for (int i = 0; i < OrderDepthF - 1; i++) begin
        shadow_next[i] = shadow_next[i+1];
      end
      level = level - 1'b1;
    end
    if (accept && (level < ShadowW'(OrderDepthF))) begin
      shadow_next[level] = '{id: cmd_i.id, legal: cmd_legal, w: cmd_i.w, h: cmd_i.h};
    end
  end

  // Next beat of the oldest command
  pdl_pkg::pdl_plane_e                plane_q;
  logic                [  McRowW-1:0] row_q;
  logic                [  McColW-1:0] col_q;
  logic                [ McSizeW-1:0] plane_w;
  logic                [ McSizeW-1:0] plane_h;
  logic                [ McSizeW-1:0] left;
  logic                [McCountW-1:0] want_count;
  logic                               want_last;
  logic                               row_end;
  logic                               beat_ok;

  assign plane_w = (plane_q == pdl_pkg::PlaneY) ? shadow_q[0].w : (shadow_q[0].w >> 1);
  assign plane_h = (plane_q == pdl_pkg::PlaneY) ? shadow_q[0].h : (shadow_q[0].h >> 1);
  assign left = plane_w - McSizeW'(col_q);
  assign row_end = (left <= McSizeW'(McLanes));
  assign want_count = row_end ? McCountW'(left) : McCountW'(McLanes);
  assign want_last = (plane_q == pdl_pkg::PlaneCr) && row_end
      && (McSizeW'(row_q) == plane_h - 1'b1);
  assign beat_ok = (out.id == shadow_q[0].id) && (shadow_q[0].legal
      ? ((out.plane == plane_q) && (out.row == row_q) && (out.col == col_q)
         && (out.count == want_count) && (out.last == want_last))
      : ((out.plane == pdl_pkg::PlaneY) && (out.row == '0) && (out.col == '0)
         && (out.count == '0) && out.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q   <= '0;
      count_q    <= '0;
      head_age_q <= '0;
      plane_q    <= pdl_pkg::PlaneY;
      row_q      <= '0;
      col_q      <= '0;
    end else begin
      shadow_q <= shadow_next;
      count_q  <= count_q + ShadowW'(accept) - ShadowW'(finish);
      if (finish || (count_q == '0)) begin
        head_age_q <= '0;
      end else if (!head_age_q[AgeW-1]) begin
        head_age_q <= head_age_q + 1'b1;
      end
      if (finish) begin
        plane_q <= pdl_pkg::PlaneY;
        row_q   <= '0;
        col_q   <= '0;
      end else if (taken) begin
        col_q <= row_end ? '0 : col_q + McColW'(McLanes);
        if (row_end && (McSizeW'(row_q) == plane_h - 1'b1)) begin
          row_q   <= '0;
          plane_q <= pdl_pkg::pdl_plane_e'(plane_q + 1'b1);
        end else if (row_end) begin
          row_q <= row_q + 1'b1;
        end
      end
    end
  end

  // ANSWER QUEUE VIEW
  // Entries of a port's answer queue that hold an answer: the RAM, a read
  // under way and the two prefetch registers. Blocks held per pipe count the
  // answers taken less the blocks the band has taken.
  logic [NumPortsF-1:0][OccW-1:0] occupied;
  logic [NumPortsF-1:0][OccW-1:0] queued;
  logic [  McPipes-1:0][OccW-1:0] band_take;
  logic [  McPipes-1:0][OccW-1:0] held_q;

  assign occupied[0] = OccW'(u_mc.g_pipe[0].u_fetch.g_port[0].u_port.stored_q)
      + OccW'(u_mc.g_pipe[0].u_fetch.g_port[0].u_port.reading_q)
      + OccW'(u_mc.g_pipe[0].u_fetch.g_port[0].u_port.prefetch_count_q);
  assign occupied[1] = OccW'(u_mc.g_pipe[1].u_fetch.g_port[0].u_port.stored_q)
      + OccW'(u_mc.g_pipe[1].u_fetch.g_port[0].u_port.reading_q)
      + OccW'(u_mc.g_pipe[1].u_fetch.g_port[0].u_port.prefetch_count_q);
  assign queued[0] = OccW'(u_mc.g_pipe[0].u_fetch.g_port[0].u_port.req_count);
  assign queued[1] = OccW'(u_mc.g_pipe[1].u_fetch.g_port[0].u_port.req_count);
  assign band_take[0] = OccW'(u_mc.g_pipe[0].blk_take);
  assign band_take[1] = OccW'(u_mc.g_pipe[1].blk_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int pipe = 0; pipe < McPipes; pipe++) begin
        held_q[pipe] <= held_q[pipe] + OccW'(rsp_taken[pipe]) - band_take[pipe];
      end
    end
  end

  // BI PAIRS AT THE WEIGHTING UNIT
  logic         [McPipes-1:0] pred_valid;
  logic         [McPipes-1:0] pred_ready;
  pdl_mc_pred_t [McPipes-1:0] pred;
  logic         [McPipes-1:0] bi_taken;
  logic                       pair_match;

  assign pred_valid = u_mc.pred_valid;
  assign pred_ready = u_mc.pred_ready;
  assign pred       = u_mc.pred;

  always_comb begin
    for (int pipe = 0; pipe < McPipes; pipe++) begin
      bi_taken[pipe] = pred_valid[pipe] && pred_ready[pipe] && pred[pipe].info.bi;
    end
    pair_match = (pred[0].info.plane == pred[1].info.plane) && (pred[0].row == pred[1].row)
        && (pred[0].col == pred[1].col) && (pred[0].count == pred[1].count)
        && (pred[0].last == pred[1].last) && (pred[0].info.pu_last == pred[1].info.pu_last)
        && (pred[0].info.w == pred[1].info.w) && (pred[0].info.h == pred[1].info.h);
  end

  // SHARED PROPERTY TERMS
  logic env_req_taken;
  logic env_rsp_open;
  logic env_rsp_time;
  logic env_out_taken;
  logic prop_last_once;
  logic prop_order;
  logic prop_order_id;
  logic prop_port_room;
  logic prop_rsp_taken;
  logic prop_consumed;
  logic prop_drained;
  logic prop_bi_paired;
  logic prop_lockstep;
  logic prop_progress;

  always_comb begin
    env_req_taken  = ((req_due_o & ~req_ready_i) == '0);
    env_rsp_open   = ((rsp_valid_i & ~rsp_open_o) == '0);
    env_rsp_time   = ((rsp_due_o & ~rsp_valid_i) == '0);
    env_out_taken  = !out_due_o || out_ready_i;

    prop_last_once = !taken || (count_q != '0);
    prop_order     = !taken || beat_ok;
    prop_order_id  = !taken || (out.id == shadow_q[0].id);
    prop_port_room = 1'b1;
    prop_rsp_taken = ((rsp_valid_i & ~rd_rsp_ready) == '0);
    prop_consumed  = 1'b1;
    prop_drained   = 1'b1;
    for (int p = 0; p < NumPortsF; p++) begin
      prop_port_room = prop_port_room
          && (OccW'(flight_q[p]) + occupied[p] <= OccW'(PortFifoDepthF));
      prop_consumed = prop_consumed && (held_q[p] == occupied[p]);
      prop_drained = prop_drained && (occupied[p] == '0) && (queued[p] == '0)
          && (flight_q[p] == '0);
    end
    prop_drained   = (count_q != '0) || prop_drained;
    prop_bi_paired = (bi_taken[0] == bi_taken[1]);
    prop_lockstep  = !bi_taken[0] || pair_match;
    prop_progress  = (head_age_q < AgeW'(ProgressF));
  end

  // ORDER HELPERS
  // The shadow entries are, oldest first, the order queue from its read
  // pointer, then the commands in stages 3, 2 and 1 of the command unit, each
  // with its id and its legality.
  localparam int unsigned OrderPtrW = (OrderDepthF > 1) ? $clog2(OrderDepthF) : 1;

  logic order_helper;

  always_comb begin
    logic [ShadowW-1:0] index;
    logic [  ShadowW:0] sum;
    sum = '0;
    order_helper = (32'(count_q) == 32'(u_mc.u_cmd.unfinished_q))
        && (32'(u_mc.u_cmd.unfinished_q) == 32'(u_mc.u_cmd.valid1_q) + 32'(u_mc.u_cmd.valid2_q)
            + 32'(u_mc.u_cmd.valid3_q) + 32'(u_mc.u_cmd.u_order.count_q))
        && (32'(u_mc.u_cmd.u_order.count_q) <= OrderDepthF)
        && (32'(u_mc.u_cmd.u_order.wr_ptr_q) == (32'(u_mc.u_cmd.u_order.rd_ptr_q)
            + 32'(u_mc.u_cmd.u_order.count_q)) % OrderDepthF);
    for (int k = 0; k < OrderDepthF; k++) begin
      if (32'(k) < 32'(u_mc.u_cmd.u_order.count_q)) begin
        sum = (ShadowW + 1)'(u_mc.u_cmd.u_order.rd_ptr_q) + (ShadowW + 1)'(k);
        if (sum >= (ShadowW + 1)'(OrderDepthF)) begin
          sum = sum - (ShadowW + 1)'(OrderDepthF);
        end
        order_helper = order_helper
            && (u_mc.u_cmd.u_order.mem_q[OrderPtrW'(sum)].order.id == shadow_q[k].id)
            && ((u_mc.u_cmd.u_order.mem_q[OrderPtrW'(sum)].order.src == McFromNone)
                == !shadow_q[k].legal);
      end
    end
    index = ShadowW'(u_mc.u_cmd.u_order.count_q);
    if (u_mc.u_cmd.valid3_q) begin
      order_helper = order_helper && (32'(index) < OrderDepthF)
          && (u_mc.u_cmd.id3_q == shadow_q[index].id)
          && (u_mc.u_cmd.legal3_q == shadow_q[index].legal);
      index = index + 1'b1;
    end
    if (u_mc.u_cmd.valid2_q) begin
      order_helper = order_helper && (32'(index) < OrderDepthF)
          && (u_mc.u_cmd.cmd2_q.id == shadow_q[index].id)
          && (u_mc.u_cmd.legal2_q == shadow_q[index].legal);
      index = index + 1'b1;
    end
    if (u_mc.u_cmd.valid1_q) begin
      order_helper = order_helper && (32'(index) < OrderDepthF)
          && (u_mc.u_cmd.cmd1_q.id == shadow_q[index].id)
          && (u_mc.u_cmd.legal1 == shadow_q[index].legal);
    end
  end

  h_order :
  assert property (@(posedge clk_i) !rst_ni || order_helper);

  // PORT HELPERS
  // Facts about each answer queue that k-induction cannot learn from the
  // properties alone: the model's count against the port's in-flight count,
  // the credit sum, the prefetch bound, and no request in flight in the first
  // clock after reset.
  logic [NumPortsF-1:0] port_helper;

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_port_view
    localparam int unsigned Depth = PortFifoDepthF;

    logic [31:0] credits;

    assign credits = 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.free_q)
        + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.req_count)
        + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.in_flight_q)
        + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.stored_q)
        + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.reading_q)
        + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.prefetch_count_q);
    assign port_helper[pipe] = (32'(flight_q[pipe])
        == 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.in_flight_q))
        && (credits == 32'(Depth))
        && (32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.prefetch_count_q)
            + 32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.reading_q) <= 2)
        && (32'(u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.req_count) <= 2)
        && (u_mc.g_pipe[pipe].u_fetch.g_port[0].u_port.live_q || (flight_q[pipe] == '0));
  end

  h_port :
  assert property (@(posedge clk_i) !rst_ni || (port_helper == '1));

`ifdef FORMAL
  // RESET IN THE FIRST CLOCK ONLY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);
  m_rsp_open :
  assume property (@(posedge clk_i) !rst_ni || env_rsp_open);

  // The time bounds on the ports and the output are needed by progress only
`ifdef MC_TIMED
  m_req_taken :
  assume property (@(posedge clk_i) !rst_ni || env_req_taken);
  m_rsp_time :
  assume property (@(posedge clk_i) !rst_ni || env_rsp_time);
  m_out_taken :
  assume property (@(posedge clk_i) !rst_ni || env_out_taken);
`endif

  // PROPERTIES
  p_last_once :
  assert property (@(posedge clk_i) !rst_ni || prop_last_once);
  p_order_id :
  assert property (@(posedge clk_i) !rst_ni || prop_order_id);
  p_order :
  assert property (@(posedge clk_i) !rst_ni || prop_order);
  p_port_room :
  assert property (@(posedge clk_i) !rst_ni || prop_port_room);
  p_rsp_taken :
  assert property (@(posedge clk_i) !rst_ni || prop_rsp_taken);
  p_consumed :
  assert property (@(posedge clk_i) !rst_ni || prop_consumed);
  p_drained :
  assert property (@(posedge clk_i) !rst_ni || prop_drained);
  p_bi_paired :
  assert property (@(posedge clk_i) !rst_ni || prop_bi_paired);
  p_lockstep :
  assert property (@(posedge clk_i) !rst_ni || prop_lockstep);
`ifdef MC_TIMED
  p_progress :
  assert property (@(posedge clk_i) !rst_ni || prop_progress);
`endif

  // COVER
  // How far the bounded run reaches: an illegal command answered, two
  // commands unfinished, a port at its credit limit, blocks taken by both
  // bands in one clock, and segments of a bi command at both filters.
  c_illegal :
  cover property (@(posedge clk_i) rst_ni && finish && !shadow_q[0].legal);
  c_two_unfinished :
  cover property (@(posedge clk_i) rst_ni && taken && (count_q == ShadowW'(OrderDepthF)));
  c_port_full :
  cover property (@(posedge clk_i) rst_ni && (32'(flight_q[0]) == PortFifoDepthF));
  c_both_bands :
  cover property (@(posedge clk_i) rst_ni && (band_take[0] != '0) && (band_take[1] != '0));
  c_bi_segments :
  cover property (@(posedge clk_i) rst_ni && u_mc.g_pipe[0].seg_valid && u_mc.g_pipe[0].seg.info.bi
      && u_mc.g_pipe[1].seg_valid && u_mc.g_pipe[1].seg.info.bi);
`else
  // CONCURRENT FORMS FOR SIMULATION
  // Assumptions are checked as assertions here, so a testbench that breaks
  // the environment rules fails.
  m_rsp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_rsp_open);
  m_req_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_req_taken);
  m_rsp_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_rsp_time);
  m_out_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_due_o |-> out_ready_i);

  a_last_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken |-> count_q != '0);
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken |-> beat_ok);
  a_illegal_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> (out.status == McIllegal) == !shadow_q[0].legal);
  a_finish_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish && !accept |=> count_q == $past(
      count_q
  ) - 1'b1);
  a_port_room_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      OccW'(flight_q[0]) + occupied[0] <= OccW'(PortFifoDepthF));
  a_port_room_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      OccW'(flight_q[1]) + occupied[1] <= OccW'(PortFifoDepthF));
  a_rsp_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i != '0 |-> (rsp_valid_i & ~rd_rsp_ready) == '0);
  a_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[0] == occupied[0] && held_q[1] == occupied[1]);
  a_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == '0 |-> prop_drained);
  a_bi_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bi_taken[0] == bi_taken[1]);
  a_bi_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bi_taken[0] |-> pair_match);
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q != '0 |-> head_age_q < AgeW'(ProgressF));
`endif

endmodule
