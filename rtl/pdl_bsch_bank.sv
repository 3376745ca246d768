// Read and write queues of one bank, with its issue choice and access register.
module pdl_bsch_bank
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter int unsigned NumRdLanes = 2 * Cfg.NumLookupBanks,
    parameter int unsigned StampW = 10,
    parameter int unsigned DrainMark = 6,
    parameter int unsigned LowMark = 2,
    parameter int unsigned AgeLimit = 64,
    localparam int unsigned LaneW = $clog2(NumRdLanes),
    localparam int unsigned WrIdxW = $clog2(Cfg.WrQueueDepth),
    localparam int unsigned WrCountW = $clog2(Cfg.WrQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  bank_on_i,
    input logic [Cfg.NumCtx-1:0] commit_pending_i,
    input logic [    StampW-1:0] stamp_i,

    // Read ingress, one lane per clock
    input  logic [NumRdLanes-1:0]                rd_lane_valid_i,
    input  logic [NumRdLanes-1:0][WordAddrW-1:0] rd_lane_addr_i,
    input  logic [NumRdLanes-1:0][ ReadTagW-1:0] rd_lane_tag_i,
    output logic [NumRdLanes-1:0]                rd_lane_grant_o,

    // Write ingress, data is placed in the shared RAM at wr_tail_o
    input  logic                 wr_push_i,
    input  logic [WordAddrW-1:0] wr_addr_i,
    input  logic [     CtxW-1:0] wr_ctx_i,
    input  logic [   StampW-1:0] wr_stamp_i,
    output logic                 wr_full_o,
    output logic [   WrIdxW-1:0] wr_tail_o,

    // Issue requests and grants
    output logic              rd_want_o,
    output logic [ LaneW-1:0] rd_lane_o,
    input  logic              rd_grant_i,
    output logic              wr_want_o,
    output logic              wr_urgent_o,
    output logic [WrIdxW-1:0] wr_head_o,
    input  logic              wr_grant_i,

    // Access on the bank port this clock
    output logic                 acc_en_o,
    output logic                 acc_we_o,
    output logic [WordAddrW-1:0] acc_addr_o,
    output logic [    LaneW-1:0] acc_lane_o,
    output logic [ ReadTagW-1:0] acc_tag_o,
    output logic [     CtxW-1:0] acc_ctx_o,
    output logic                 busy_o
);

  typedef struct packed {
    logic [LaneW-1:0]     lane;
    logic [ReadTagW-1:0]  tag;
    logic [WordAddrW-1:0] addr;
  } rd_entry_t;

  localparam int unsigned Depth = Cfg.WrQueueDepth;
  localparam int unsigned RdCountW = $clog2(Cfg.RdQueueDepth + 1);

  // READ INGRESS
  logic      [NumRdLanes-1:0] rd_lane_req;
  logic                       rd_full;
  logic                       rd_empty;
  logic                       rd_push;
  rd_entry_t                  rd_push_entry;
  rd_entry_t                  rd_head;
  logic      [  RdCountW-1:0] rd_count;

  assign rd_lane_req = rd_lane_valid_i & {NumRdLanes{!rd_full}};

  pdl_bsch_arb #(
      .Num(NumRdLanes)
  ) u_rd_in_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_lane_req),
      .grant_o(rd_lane_grant_o)
  );

  always_comb begin
    rd_push       = |rd_lane_grant_o;
    rd_push_entry = '0;
    for (int l = 0; l < NumRdLanes; l++) begin
      if (rd_lane_grant_o[l]) begin
        rd_push_entry.lane = LaneW'(l);
        rd_push_entry.tag  = rd_lane_tag_i[l];
        rd_push_entry.addr = rd_lane_addr_i[l];
      end
    end
  end

  pdl_fifo #(
      .Depth (Cfg.RdQueueDepth),
      .data_t(rd_entry_t)
  ) u_rd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_push),
      .data_i (rd_push_entry),
      .full_o (rd_full),
      .pop_i  (rd_grant_i),
      .data_o (rd_head),
      .empty_o(rd_empty),
      .count_o(rd_count)
  );

  // WRITE QUEUE
  logic [   Depth-1:0][WordAddrW-1:0] wr_addr_q;
  logic [   Depth-1:0][     CtxW-1:0] wr_ctx_q;
  logic [   Depth-1:0][   StampW-1:0] wr_stamp_q;
  logic [   Depth-1:0]                wr_valid_q;
  logic [  WrIdxW-1:0]                wr_head_q;
  logic [  WrIdxW-1:0]                wr_tail_q;
  logic [WrCountW-1:0]                wr_count_q;
  logic [WrCountW-1:0]                wr_count_next;
  logic                               wr_empty;

  assign wr_empty = (wr_count_q == '0);
  assign wr_full_o = (wr_count_q == WrCountW'(Depth));
  assign wr_tail_o = wr_tail_q;
  assign wr_head_o = wr_head_q;
  assign wr_count_next = wr_count_q + WrCountW'(wr_push_i) - WrCountW'(wr_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
      wr_head_q  <= '0;
      wr_tail_q  <= '0;
      wr_count_q <= '0;
    end else begin
      if (wr_push_i) begin
        wr_valid_q[wr_tail_q] <= 1'b1;
        wr_tail_q             <= wr_tail_q + 1'b1;
      end
      if (wr_grant_i) begin
        wr_valid_q[wr_head_q] <= 1'b0;
        wr_head_q             <= wr_head_q + 1'b1;
      end
      wr_count_q <= wr_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_push_i) begin
      wr_addr_q[wr_tail_q]  <= wr_addr_i;
      wr_ctx_q[wr_tail_q]   <= wr_ctx_i;
      wr_stamp_q[wr_tail_q] <= wr_stamp_i;
    end
  end

  // WRITE PRIORITY
  // The drain and age flags follow the queue of the next clock, so a drain
  // stops exactly at the low mark and an old head is followed without a gap.
  // The commit flag acts one clock late.
  // The age is taken modulo 2^StampW, so a head that looks young again only
  // waits until the difference passes the limit once more.
  logic              drain_q;
  logic              old_q;
  logic              commit_q;
  logic [StampW-1:0] head_age;
  logic [StampW-1:0] next_age;  // entry behind the head, which takes over on a pop
  logic              next_old;
  logic              commit_any;

  assign head_age = stamp_i - wr_stamp_q[wr_head_q];
  assign next_age = stamp_i - wr_stamp_q[wr_head_q+1'b1];
  assign next_old = (wr_count_q > WrCountW'(1)) && (next_age >= StampW'(AgeLimit));

  always_comb begin
    commit_any = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      for (int c = 0; c < Cfg.NumCtx; c++) begin
        if (wr_valid_q[e] && (32'(wr_ctx_q[e]) == c) && commit_pending_i[c]) begin
          commit_any = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q  <= 1'b0;
      old_q    <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      drain_q  <= (wr_count_next >= WrCountW'(DrainMark))
          || (drain_q && (wr_count_next > WrCountW'(LowMark)));
      old_q <= wr_grant_i ? next_old : (old_q || (!wr_empty && (head_age >= StampW'(AgeLimit))));
      commit_q <= commit_any;
    end
  end

  // ISSUE CHOICE
  logic write_first;

  assign write_first = !wr_empty && (drain_q || old_q || commit_q);
  assign wr_urgent_o = write_first;
  assign rd_want_o   = bank_on_i && !rd_empty && !write_first;
  assign wr_want_o   = bank_on_i && !wr_empty && (write_first || rd_empty);
  assign rd_lane_o   = rd_head.lane;

  // ACCESS REGISTER
  logic                 acc_en_q;
  logic                 acc_we_q;
  logic [WordAddrW-1:0] acc_addr_q;
  logic [    LaneW-1:0] acc_lane_q;
  logic [ ReadTagW-1:0] acc_tag_q;
  logic [     CtxW-1:0] acc_ctx_q;
  logic [          1:0] rd_flight_q;  // reads one and two clocks after issue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_en_q    <= 1'b0;
      acc_we_q    <= 1'b0;
      rd_flight_q <= '0;
    end else begin
      acc_en_q    <= rd_grant_i || wr_grant_i;
      acc_we_q    <= wr_grant_i;
      rd_flight_q <= {rd_flight_q[0], acc_en_q && !acc_we_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_grant_i) begin
      acc_addr_q <= wr_addr_q[wr_head_q];
      acc_ctx_q  <= wr_ctx_q[wr_head_q];
    end else if (rd_grant_i) begin
      acc_addr_q <= rd_head.addr;
      acc_lane_q <= rd_head.lane;
      acc_tag_q  <= rd_head.tag;
    end
  end

  assign acc_en_o   = acc_en_q;
  assign acc_we_o   = acc_we_q;
  assign acc_addr_o = acc_addr_q;
  assign acc_lane_o = acc_lane_q;
  assign acc_tag_o  = acc_tag_q;
  assign acc_ctx_o  = acc_ctx_q;
  assign busy_o     = !rd_empty || !wr_empty || acc_en_q || (|rd_flight_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_grant_i && wr_grant_i));
  a_rd_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_want_o);
  a_wr_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_grant_i |-> wr_want_o);
  a_access_bank_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_en_q |-> bank_on_i);
  logic on_busy_q;  // bank was on and busy last clock

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_busy_q <= 1'b0;
    end else begin
      on_busy_q <= bank_on_i && busy_o;
    end
  end

  a_off_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) on_busy_q |-> bank_on_i);
  a_wr_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push_i |-> !wr_full_o);
  a_wr_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count_q <= WrCountW'(Depth));
  a_wr_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      wr_valid_q
  ) == 32'(wr_count_q));
  a_rd_in_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_lane_grant_o));
  a_rd_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count <= RdCountW'(Cfg.RdQueueDepth));
  a_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push_i |-> 32'(wr_ctx_i) < Cfg.NumCtx);
`endif

endmodule
