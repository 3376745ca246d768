// Bank scheduler: per-bank queues for packer writes and table and data reads.
module pdl_bsch
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type bwr_t = pdl_bwr_t,
    parameter type brd_req_t = pdl_brd_req_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter type bank_req_t = pdl_bank_req_t,
    localparam int unsigned NumRdLanes = 2 * Cfg.NumLookupBanks,
    localparam int unsigned LaneCountW = $clog2(NumRdLanes + 1),
    localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Packer writes, lane 0 older
    input  logic [1:0] wr_valid_i,
    output logic       wr_ready_o,
    input  bwr_t [1:0] wr_i,

    input  logic [Cfg.NumCtx-1:0] commit_pending_i,
    output logic [Cfg.NumCtx-1:0] ctx_wr_pending_o,

    // Table reads on lanes 0 to L-1, data reads on lanes L to 2L-1
    input  logic     [NumRdLanes-1:0] rd_valid_i,
    output logic     [NumRdLanes-1:0] rd_ready_o,
    input  brd_req_t [NumRdLanes-1:0] rd_i,
    output logic     [NumRdLanes-1:0] rsp_valid_o,
    output brd_rsp_t [NumRdLanes-1:0] rsp_o,

    // Banks
    input  logic      [Cfg.NumBanks-1:0]               bank_on_i,
    output logic      [Cfg.NumBanks-1:0]               bank_idle_o,
    output bank_req_t [Cfg.NumBanks-1:0]               bank_req_o,
    input  logic      [Cfg.NumBanks-1:0][WordBits-1:0] bank_rdata_i,

    // Events this clock
    output logic [LaneCountW-1:0] cnt_table_reads_o,
    output logic [LaneCountW-1:0] cnt_data_reads_o,
    output logic [BankCountW-1:0] cnt_word_writes_o
);

  // SCHEDULING CONSTANTS
  localparam int unsigned DrainMark = Cfg.WrQueueDepth - 2;  // writes first from here
  localparam int unsigned LowMark = 2;  // back to reads first at or below
  localparam int unsigned AgeLimit = 64;  // clocks from acceptance
  localparam int unsigned StampW = 10;
  localparam int unsigned StageDepth = 4;  // accepted writes ahead of the bank queues
  localparam int unsigned GroupBanks = 8;  // banks per first return mux

  localparam int unsigned NumLanes = Cfg.NumLookupBanks;
  localparam int unsigned LaneW = $clog2(NumRdLanes);
  localparam int unsigned BankIdxW = $clog2(Cfg.NumBanks);
  localparam int unsigned WrIdxW = $clog2(Cfg.WrQueueDepth);
  localparam int unsigned RamWords = Cfg.NumBanks * Cfg.WrQueueDepth;
  localparam int unsigned RamAddrW = $clog2(RamWords);
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned PendingW = $clog2(StageDepth + RamWords + 2);

  typedef struct packed {
    logic [StampW-1:0] stamp;
    bwr_t              word;
  } stage_entry_t;

  // RUN FLAG AND AGE CLOCK
  // No port accepts in reset or in the first clock after it.
  logic              run_q;
  logic [StampW-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      stamp_q <= '0;
    end else begin
      run_q   <= 1'b1;
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // WRITE STAGING
  // The data RAM has one write port, so accepted words wait here and one per
  // clock moves into its bank queue. Ready asks for room for two words.
  stage_entry_t [  StageDepth-1:0]             stage_q;
  logic         [  StageDepth-1:0]             stage_valid_q;
  logic         [   StagePtrW-1:0]             stage_wr_q;
  logic         [   StagePtrW-1:0]             stage_rd_q;
  logic         [ StageCountW-1:0]             stage_count_q;
  logic         [             1:0]             wr_accept;
  logic         [   StagePtrW-1:0]             stage_second;
  stage_entry_t                                stage_head;
  logic                                        stage_pop;
  logic         [Cfg.NumBanks-1:0]             bank_wr_full;
  logic         [Cfg.NumBanks-1:0][WrIdxW-1:0] bank_wr_tail;

  assign wr_ready_o   = run_q && (stage_count_q <= StageCountW'(StageDepth - 2));
  assign wr_accept    = wr_valid_i & {2{wr_ready_o}};
  assign stage_second = stage_wr_q + StagePtrW'(wr_accept[0]);
  assign stage_head   = stage_q[stage_rd_q];
  assign stage_pop    = (stage_count_q != '0)
      && !bank_wr_full[BankIdxW'(stage_head.word.bank)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_wr_q    <= '0;
      stage_rd_q    <= '0;
      stage_count_q <= '0;
    end else begin
      if (stage_pop) begin
        stage_valid_q[stage_rd_q] <= 1'b0;
        stage_rd_q                <= stage_rd_q + 1'b1;
      end
      if (wr_accept[0]) begin
        stage_valid_q[stage_wr_q] <= 1'b1;
      end
      if (wr_accept[1]) begin
        stage_valid_q[stage_second] <= 1'b1;
      end
      stage_wr_q <= stage_wr_q + StagePtrW'(wr_accept[0]) + StagePtrW'(wr_accept[1]);
      stage_count_q <= stage_count_q + StageCountW'(wr_accept[0]) + StageCountW'(wr_accept[1])
          - StageCountW'(stage_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_accept[0]) begin
      stage_q[stage_wr_q].stamp <= stamp_q;
      stage_q[stage_wr_q].word  <= wr_i[0];
    end
    if (wr_accept[1]) begin
      stage_q[stage_second].stamp <= stamp_q;
      stage_q[stage_second].word  <= wr_i[1];
    end
  end

  // WRITE DATA RAM
  logic                ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic                ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  logic [WordBits-1:0] ram_rdata;

  assign ram_we = stage_pop;
  assign ram_waddr = RamAddrW'(stage_head.word.bank) * RamAddrW'(Cfg.WrQueueDepth)
      + RamAddrW'(bank_wr_tail[BankIdxW'(stage_head.word.bank)]);

  pdl_ram_1r1w #(
      .Words(RamWords),
      .Width(WordBits)
  ) u_wr_data (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(stage_head.word.data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // READ LANE SKIDS
  brd_req_t [NumRdLanes-1:0][1:0] skid_q;
  logic     [NumRdLanes-1:0][1:0] skid_valid_q;
  logic     [NumRdLanes-1:0]      skid_wr_q;
  logic     [NumRdLanes-1:0]      skid_rd_q;
  logic     [NumRdLanes-1:0]      skid_pop;
  logic     [NumRdLanes-1:0]      rd_accept;
  brd_req_t [NumRdLanes-1:0]      lane_head;
  logic     [NumRdLanes-1:0]      lane_head_valid;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      rd_ready_o[l]      = run_q && !(&skid_valid_q[l]);
      rd_accept[l]       = rd_valid_i[l] && rd_ready_o[l];
      lane_head[l]       = skid_q[l][skid_rd_q[l]];
      lane_head_valid[l] = skid_valid_q[l][skid_rd_q[l]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= '0;
      skid_wr_q    <= '0;
      skid_rd_q    <= '0;
    end else begin
      for (int l = 0; l < NumRdLanes; l++) begin
        if (skid_pop[l]) begin
          skid_valid_q[l][skid_rd_q[l]] <= 1'b0;
          skid_rd_q[l]                  <= !skid_rd_q[l];
        end
        if (rd_accept[l]) begin
          skid_valid_q[l][skid_wr_q[l]] <= 1'b1;
          skid_wr_q[l]                  <= !skid_wr_q[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumRdLanes; l++) begin
      if (rd_accept[l]) begin
        skid_q[l][skid_wr_q[l]] <= rd_i[l];
      end
    end
  end

  // BANKS
  logic [Cfg.NumBanks-1:0][NumRdLanes-1:0] bank_lane_valid;
  logic [Cfg.NumBanks-1:0][NumRdLanes-1:0] bank_lane_grant;
  logic [  NumRdLanes-1:0][ WordAddrW-1:0] lane_addr;
  logic [  NumRdLanes-1:0][  ReadTagW-1:0] lane_tag;
  logic [Cfg.NumBanks-1:0]                 bank_wr_push;
  logic [Cfg.NumBanks-1:0]                 bank_rd_want;
  logic [Cfg.NumBanks-1:0][     LaneW-1:0] bank_rd_lane;
  logic [Cfg.NumBanks-1:0]                 bank_rd_grant;
  logic [Cfg.NumBanks-1:0]                 bank_wr_want;
  logic [Cfg.NumBanks-1:0]                 bank_wr_urgent;
  logic [Cfg.NumBanks-1:0][    WrIdxW-1:0] bank_wr_head;
  logic [Cfg.NumBanks-1:0]                 bank_wr_grant;
  logic [Cfg.NumBanks-1:0]                 acc_en;
  logic [Cfg.NumBanks-1:0]                 acc_we;
  logic [Cfg.NumBanks-1:0][ WordAddrW-1:0] acc_addr;
  logic [Cfg.NumBanks-1:0][     LaneW-1:0] acc_lane;
  logic [Cfg.NumBanks-1:0][  ReadTagW-1:0] acc_tag;
  logic [Cfg.NumBanks-1:0][      CtxW-1:0] acc_ctx;
  logic [Cfg.NumBanks-1:0]                 bank_busy;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      lane_addr[l] = lane_head[l].addr;
      lane_tag[l]  = lane_head[l].tag;
      skid_pop[l]  = 1'b0;
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        bank_lane_valid[b][l] = lane_head_valid[l] && (32'(lane_head[l].bank) == b);
        skid_pop[l]           = skid_pop[l] || bank_lane_grant[b][l];
      end
    end
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_wr_push[b] = stage_pop && (32'(stage_head.word.bank) == b);
    end
  end

  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_bank
    pdl_bsch_bank #(
        .Cfg       (Cfg),
        .NumRdLanes(NumRdLanes),
        .StampW    (StampW),
        .DrainMark (DrainMark),
        .LowMark   (LowMark),
        .AgeLimit  (AgeLimit)
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .bank_on_i       (bank_on_i[b]),
        .commit_pending_i(commit_pending_i),
        .stamp_i         (stamp_q),
        .rd_lane_valid_i (bank_lane_valid[b]),
        .rd_lane_addr_i  (lane_addr),
        .rd_lane_tag_i   (lane_tag),
        .rd_lane_grant_o (bank_lane_grant[b]),
        .wr_push_i       (bank_wr_push[b]),
        .wr_addr_i       (stage_head.word.addr),
        .wr_ctx_i        (stage_head.word.ctx),
        .wr_stamp_i      (stage_head.stamp),
        .wr_full_o       (bank_wr_full[b]),
        .wr_tail_o       (bank_wr_tail[b]),
        .rd_want_o       (bank_rd_want[b]),
        .rd_lane_o       (bank_rd_lane[b]),
        .rd_grant_i      (bank_rd_grant[b]),
        .wr_want_o       (bank_wr_want[b]),
        .wr_urgent_o     (bank_wr_urgent[b]),
        .wr_head_o       (bank_wr_head[b]),
        .wr_grant_i      (bank_wr_grant[b]),
        .acc_en_o        (acc_en[b]),
        .acc_we_o        (acc_we[b]),
        .acc_addr_o      (acc_addr[b]),
        .acc_lane_o      (acc_lane[b]),
        .acc_tag_o       (acc_tag[b]),
        .acc_ctx_o       (acc_ctx[b]),
        .busy_o          (bank_busy[b])
    );
  end

  // READ ISSUE, ONE BANK PER RETURN LANE
  logic [NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_req;
  logic [NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_grant;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        lane_req[l][b] = bank_rd_want[b] && (bank_rd_lane[b] == LaneW'(l));
      end
    end
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_rd_grant[b] = 1'b0;
      for (int l = 0; l < NumRdLanes; l++) begin
        bank_rd_grant[b] = bank_rd_grant[b] || lane_grant[l][b];
      end
    end
  end

  for (genvar l = 0; l < NumRdLanes; l++) begin : g_lane_arb
    pdl_bsch_arb #(
        .Num(Cfg.NumBanks)
    ) u_arb (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lane_req[l]),
        .grant_o(lane_grant[l])
    );
  end

  // WRITE ISSUE, ONE BANK PER CLOCK ON THE RAM READ PORT
  // Banks that must write (drain, age, commit) are served ahead of banks that
  // write only because they have no read waiting.
  logic [Cfg.NumBanks-1:0] wr_req;
  logic [Cfg.NumBanks-1:0] wr_urgent_req;

  assign wr_urgent_req = bank_wr_want & bank_wr_urgent;
  assign wr_req        = (|wr_urgent_req) ? wr_urgent_req : bank_wr_want;

  pdl_bsch_arb #(
      .Num(Cfg.NumBanks)
  ) u_wr_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wr_req),
      .grant_o(bank_wr_grant)
  );

  always_comb begin
    ram_re    = |bank_wr_grant;
    ram_raddr = '0;
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      if (bank_wr_grant[b]) begin
        ram_raddr = ram_raddr | (RamAddrW'(b) * RamAddrW'(Cfg.WrQueueDepth)
            + RamAddrW'(bank_wr_head[b]));
      end
    end
  end

  // BANK PORTS
  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_req_o[b]       = '0;
      bank_req_o[b].en    = acc_en[b];
      bank_req_o[b].we    = acc_we[b];
      bank_req_o[b].addr  = acc_addr[b];
      bank_req_o[b].wdata = ram_rdata;
    end
  end

  // READ RETURN
  logic [Cfg.NumBanks-1:0] acc_rd;
  logic [  NumRdLanes-1:0] lane_issue;
  logic                    ret_busy;

  assign acc_rd = acc_en & ~acc_we;

  pdl_bsch_ret #(
      .Cfg       (Cfg),
      .brd_rsp_t (brd_rsp_t),
      .NumRdLanes(NumRdLanes),
      .GroupBanks(GroupBanks)
  ) u_ret (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acc_rd_i    (acc_rd),
      .acc_lane_i  (acc_lane),
      .acc_tag_i   (acc_tag),
      .bank_rdata_i(bank_rdata_i),
      .lane_issue_o(lane_issue),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .busy_o      (ret_busy)
  );

  // CONTEXT WRITES PENDING
  logic [Cfg.NumCtx-1:0][PendingW-1:0] pending_q;
  logic                                wr_issue;
  logic [      CtxW-1:0]               wr_issue_ctx;

  always_comb begin
    wr_issue     = 1'b0;
    wr_issue_ctx = '0;
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      if (acc_en[b] && acc_we[b]) begin
        wr_issue     = 1'b1;
        wr_issue_ctx = wr_issue_ctx | acc_ctx[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < Cfg.NumCtx; c++) begin
        pending_q[c] <= pending_q[c]
            + PendingW'(wr_accept[0] && (32'(wr_i[0].ctx) == c))
            + PendingW'(wr_accept[1] && (32'(wr_i[1].ctx) == c))
            - PendingW'(wr_issue && (32'(wr_issue_ctx) == c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Cfg.NumCtx; c++) begin
      ctx_wr_pending_o[c] = (pending_q[c] != '0)
          || (wr_accept[0] && (32'(wr_i[0].ctx) == c))
          || (wr_accept[1] && (32'(wr_i[1].ctx) == c));
    end
  end

  // BANK IDLE
  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_idle_o[b] = !bank_busy[b];
      for (int e = 0; e < StageDepth; e++) begin
        if (stage_valid_q[e] && (32'(stage_q[e].word.bank) == b)) begin
          bank_idle_o[b] = 1'b0;
        end
      end
      for (int l = 0; l < NumRdLanes; l++) begin
        for (int e = 0; e < 2; e++) begin
          if (skid_valid_q[l][e] && (32'(skid_q[l][e].bank) == b)) begin
            bank_idle_o[b] = 1'b0;
          end
        end
      end
    end
  end

  // EVENT COUNTS
  always_comb begin
    cnt_table_reads_o = '0;
    cnt_data_reads_o  = '0;
    for (int l = 0; l < NumLanes; l++) begin
      cnt_table_reads_o = cnt_table_reads_o + LaneCountW'(lane_issue[l]);
      cnt_data_reads_o  = cnt_data_reads_o + LaneCountW'(lane_issue[NumLanes+l]);
    end
    cnt_word_writes_o = BankCountW'(wr_issue);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned OutW = 16;

  logic     [NumRdLanes-1:0][OutW-1:0] outstanding_q;
  logic     [           1:0]           wr_held_q;
  bwr_t     [           1:0]           wr_held_word_q;
  logic     [NumRdLanes-1:0]           rd_held_q;
  brd_req_t [NumRdLanes-1:0]           rd_held_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      wr_held_q     <= '0;
      rd_held_q     <= '0;
    end else begin
      for (int l = 0; l < NumRdLanes; l++) begin
        outstanding_q[l] <= outstanding_q[l] + OutW'(rd_accept[l]) - OutW'(rsp_valid_o[l]);
      end
      wr_held_q <= wr_valid_i & ~wr_accept;
      rd_held_q <= rd_valid_i & ~rd_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_held_word_q <= wr_i;
    rd_held_req_q  <= rd_i;
  end

  initial begin
    assert ((Cfg.WrQueueDepth & (Cfg.WrQueueDepth - 1)) == 0);
    assert (DrainMark > LowMark);
    assert (DrainMark <= Cfg.WrQueueDepth);
    assert (32'(BankW) >= BankIdxW);
  end

  // Lane checks are folded into vectors, because Verilator takes a disable
  // iff inside a generate loop as a synchronous use of the reset.
  logic [           1:0] wr_hold_ok;
  logic [           1:0] wr_range_ok;
  logic [NumRdLanes-1:0] rd_hold_ok;
  logic [NumRdLanes-1:0] rd_range_ok;
  logic [NumRdLanes-1:0] rsp_requested;
  logic [NumRdLanes-1:0] lane_drained;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wr_hold_ok[k] = !wr_held_q[k] || (wr_valid_i[k] && (wr_i[k] == wr_held_word_q[k]));
      wr_range_ok[k] = !wr_valid_i[k]
          || ((32'(wr_i[k].bank) < Cfg.NumBanks) && (32'(wr_i[k].ctx) < Cfg.NumCtx));
    end
    for (int l = 0; l < NumRdLanes; l++) begin
      rd_hold_ok[l]    = !rd_held_q[l] || (rd_valid_i[l] && (rd_i[l] == rd_held_req_q[l]));
      rd_range_ok[l]   = !rd_valid_i[l] || (32'(rd_i[l].bank) < Cfg.NumBanks);
      rsp_requested[l] = !rsp_valid_o[l] || (outstanding_q[l] != '0);
      lane_drained[l]  = (outstanding_q[l] == '0);
    end
  end

  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &wr_hold_ok);
  a_wr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &wr_range_ok);
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &rd_hold_ok);
  a_rd_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &rd_range_ok);
  a_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &rsp_requested);
  a_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&bank_idle_o) && !ret_busy |-> &lane_drained);
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !run_q |-> !wr_ready_o && (rd_ready_o == '0));
  a_stage_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stage_count_q) + 32'($countones(
      wr_accept
  )) <= StageDepth);
  a_stage_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      stage_valid_q
  ) == 32'(stage_count_q));
  a_one_write_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(acc_en & acc_we));
  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_rd_grant & bank_wr_grant) == '0);
  a_no_access_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_en & ~bank_on_i) == '0);
  a_reads_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(acc_rd) <= NumRdLanes);
  a_pending_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_issue |-> pending_q[wr_issue_ctx] != '0);
`endif

endmodule
