// Bank scheduler: per-bank queues for packer writes and table and data reads.
module pdl_bsch
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type bwr_t = pdl_bwr_t,
    parameter type brd_req_t = pdl_brd_req_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter type bank_req_t = pdl_bank_req_t,
    parameter int unsigned StageDepth = 4,  // accepted writes ahead of the pool
    parameter int unsigned PoolDepth = 16,  // writes waiting for their banks
    parameter int unsigned AgeLimit = 64,  // clocks from acceptance
    parameter int unsigned RdAgeLimit = 16,  // clocks from acceptance, for reads
    parameter int unsigned DrainMark = 6,  // bank writes first from here
    parameter int unsigned LowMark = 2,  // back to reads first at or below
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

  // SIZES AND WIDTHS
  localparam int unsigned GroupBanks = (Cfg.NumBanks < 8) ? Cfg.NumBanks : 8;  // first return mux

  localparam int unsigned NumLanes = Cfg.NumLookupBanks;
  localparam int unsigned LaneW = $clog2(NumRdLanes);
  localparam int unsigned BankIdxW = $clog2(Cfg.NumBanks);
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);
  localparam int unsigned RdAgeW = $clog2(RdAgeLimit + 1);
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned PendingW = $clog2(StageDepth + PoolDepth + 2);

  typedef struct packed {
    logic [AgeW-1:0] age;
    bwr_t            word;
  } stage_entry_t;

  // RUN FLAG
  // No port accepts in reset or in the first clock after it.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // WRITE STAGING
  // The pool RAM has one write port, so accepted words wait here and one per
  // clock moves into the pool, whatever its bank. Ready asks for room for two.
  stage_entry_t [ StageDepth-1:0] stage_q;
  logic         [ StageDepth-1:0] stage_valid_q;
  logic         [  StagePtrW-1:0] stage_wr_q;
  logic         [  StagePtrW-1:0] stage_rd_q;
  logic         [StageCountW-1:0] stage_count_q;
  logic         [            1:0] wr_accept;
  logic         [  StagePtrW-1:0] stage_second;
  stage_entry_t                   stage_head;
  logic                           stage_pop;
  logic                           pool_full;

  assign wr_ready_o   = run_q && (stage_count_q <= StageCountW'(StageDepth - 2));
  assign wr_accept    = wr_valid_i & {2{wr_ready_o}};
  assign stage_second = stage_wr_q + StagePtrW'(wr_accept[0]);
  assign stage_head   = stage_q[stage_rd_q];
  assign stage_pop    = (stage_count_q != '0) && !pool_full;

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

  // Staged ages count from acceptance and saturate at the limit.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < StageDepth; e++) begin
      if (stage_q[e].age != AgeW'(AgeLimit)) begin
        stage_q[e].age <= stage_q[e].age + 1'b1;
      end
    end
    if (wr_accept[0]) begin
      stage_q[stage_wr_q].age  <= '0;
      stage_q[stage_wr_q].word <= wr_i[0];
    end
    if (wr_accept[1]) begin
      stage_q[stage_second].age  <= '0;
      stage_q[stage_second].word <= wr_i[1];
    end
  end

  // READ LANE SKIDS
  brd_req_t [NumRdLanes-1:0][       1:0]             skid_q;
  logic     [NumRdLanes-1:0][       1:0][RdAgeW-1:0] skid_age_q;
  logic     [NumRdLanes-1:0][RdAgeW-1:0]             lane_age;
  logic     [NumRdLanes-1:0][       1:0]             skid_valid_q;
  logic     [NumRdLanes-1:0]                         skid_wr_q;
  logic     [NumRdLanes-1:0]                         skid_rd_q;
  logic     [NumRdLanes-1:0]                         skid_pop;
  logic     [NumRdLanes-1:0]                         rd_accept;
  brd_req_t [NumRdLanes-1:0]                         lane_head;
  logic     [NumRdLanes-1:0]                         lane_head_valid;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      rd_ready_o[l]      = run_q && !(&skid_valid_q[l]);
      rd_accept[l]       = rd_valid_i[l] && rd_ready_o[l];
      lane_head[l]       = skid_q[l][skid_rd_q[l]];
      lane_head_valid[l] = skid_valid_q[l][skid_rd_q[l]];
      lane_age[l]        = skid_age_q[l][skid_rd_q[l]];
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

  // Read ages count from acceptance and saturate at the limit, as the writes' do
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumRdLanes; l++) begin
      for (int e = 0; e < 2; e++) begin
        if (skid_age_q[l][e] != RdAgeW'(RdAgeLimit)) begin
          skid_age_q[l][e] <= skid_age_q[l][e] + 1'b1;
        end
      end
      if (rd_accept[l]) begin
        skid_q[l][skid_wr_q[l]]     <= rd_i[l];
        skid_age_q[l][skid_wr_q[l]] <= '0;
      end
    end
  end

  // BANKS
  logic [Cfg.NumBanks-1:0][NumRdLanes-1:0] bank_lane_valid;
  logic [Cfg.NumBanks-1:0][NumRdLanes-1:0] bank_lane_grant;
  logic [  NumRdLanes-1:0][ WordAddrW-1:0] lane_addr;
  logic [  NumRdLanes-1:0][  ReadTagW-1:0] lane_tag;
  logic [Cfg.NumBanks-1:0]                 bank_rd_want;
  logic [Cfg.NumBanks-1:0][     LaneW-1:0] bank_rd_lane;
  logic [Cfg.NumBanks-1:0]                 bank_rd_old;
  logic [Cfg.NumBanks-1:0]                 bank_rd_grant;
  logic [Cfg.NumBanks-1:0]                 bank_wr_grant;
  logic [Cfg.NumBanks-1:0]                 acc_en;
  logic [Cfg.NumBanks-1:0]                 acc_we;
  logic [Cfg.NumBanks-1:0][ WordAddrW-1:0] acc_addr;
  logic [Cfg.NumBanks-1:0][     LaneW-1:0] acc_lane;
  logic [Cfg.NumBanks-1:0][  ReadTagW-1:0] acc_tag;
  logic [Cfg.NumBanks-1:0]                 bank_busy;
  logic [   WordAddrW-1:0]                 issue_addr;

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
  end

  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_bank
    pdl_bsch_bank #(
        .Cfg       (Cfg),
        .NumRdLanes(NumRdLanes),
        .RdAgeLimit(RdAgeLimit)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .bank_on_i      (bank_on_i[b]),
        .rd_lane_valid_i(bank_lane_valid[b]),
        .rd_lane_addr_i (lane_addr),
        .rd_lane_tag_i  (lane_tag),
        .rd_lane_age_i  (lane_age),
        .rd_lane_grant_o(bank_lane_grant[b]),
        .rd_want_o      (bank_rd_want[b]),
        .rd_lane_o      (bank_rd_lane[b]),
        .rd_old_o       (bank_rd_old[b]),
        .rd_grant_i     (bank_rd_grant[b]),
        .wr_grant_i     (bank_wr_grant[b]),
        .wr_addr_i      (issue_addr),
        .acc_en_o       (acc_en[b]),
        .acc_we_o       (acc_we[b]),
        .acc_addr_o     (acc_addr[b]),
        .acc_lane_o     (acc_lane[b]),
        .acc_tag_o      (acc_tag[b]),
        .busy_o         (bank_busy[b])
    );
  end

  // READ TURNS
  // A bank with an old read in its queue or at the head of a lane skid gets
  // turns on the return lane of its head read, one bank per lane and clock,
  // so that a full queue also drains for an old read outside it. Turns are
  // chosen a clock ahead from registered state. A turn read goes first on its
  // lane, and the pool leaves that bank's writes alone in that clock. A bank
  // that has a turn gets none in the next clock, so old reads and urgent
  // writes of one bank alternate.
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_want;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] turn_q;  // turn for the next clock, per lane
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] turn_valid;  // turn whose bank asks for that lane
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] turn_cand;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] turn_grant;
  logic [  NumRdLanes-1:0]                   lane_turn;
  logic [Cfg.NumBanks-1:0]                   bank_turn;
  logic [Cfg.NumBanks-1:0]                   bank_old;  // old read queued or at a lane head

  always_comb begin
    bank_turn = '0;
    for (int l = 0; l < NumRdLanes; l++) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        lane_want[l][b]  = bank_rd_want[b] && (bank_rd_lane[b] == LaneW'(l));
        turn_valid[l][b] = turn_q[l][b] && lane_want[l][b];
      end
      lane_turn[l] = |turn_valid[l];
      bank_turn    = bank_turn | turn_valid[l];
    end
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_old[b] = bank_rd_old[b];
      for (int l = 0; l < NumRdLanes; l++) begin
        bank_old[b] = bank_old[b]
            || (bank_lane_valid[b][l] && (lane_age[l] == RdAgeW'(RdAgeLimit)));
      end
    end
    for (int l = 0; l < NumRdLanes; l++) begin
      turn_cand[l] = lane_want[l] & bank_old & ~bank_turn;
    end
  end

  for (genvar l = 0; l < NumRdLanes; l++) begin : g_turn_arb
    /* verilator lint_off PINCONNECTEMPTY */
    pdl_bsch_arb #(
        .Num(Cfg.NumBanks)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (turn_cand[l]),
        .grant_o      (turn_grant[l]),
        .trial_req_i  ('0),
        .trial_grant_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_grant;
    end
  end

  // READ ISSUE AT NORMAL PRIORITY, ONE BANK PER RETURN LANE
  // A bank with urgent writes asks for its lane only at low priority, so that
  // it still reads when its write loses the pool's choice. Each lane arbiter
  // also grants the requests without that mask on trial, for the pool. A lane
  // with a turn takes no other request.
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_req;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_trial_req;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_normal_grant;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_normal_trial;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_grant;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_trial_grant;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_low_req;
  logic [  NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_low_grant;
  logic [Cfg.NumBanks-1:0][  NumRdLanes-1:0] bank_lane_taken;
  logic [Cfg.NumBanks-1:0][  NumRdLanes-1:0] bank_lane_trial;
  logic [Cfg.NumBanks-1:0][  NumRdLanes-1:0] bank_lane_low;
  logic [Cfg.NumBanks-1:0]                   bank_urgent;
  logic [Cfg.NumBanks-1:0]                   bank_urgent_grant;
  logic [Cfg.NumBanks-1:0]                   bank_rd_taken;
  logic [Cfg.NumBanks-1:0]                   bank_trial_taken;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      lane_req[l]         = lane_want[l] & ~bank_urgent & {Cfg.NumBanks{!lane_turn[l]}};
      lane_trial_req[l]   = lane_want[l] & {Cfg.NumBanks{!lane_turn[l]}};
      lane_grant[l]       = lane_normal_grant[l] | turn_valid[l];
      lane_trial_grant[l] = lane_normal_trial[l] | turn_valid[l];
    end
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      for (int l = 0; l < NumRdLanes; l++) begin
        bank_lane_taken[b][l] = lane_grant[l][b];
        bank_lane_trial[b][l] = lane_trial_grant[l][b];
      end
      bank_rd_taken[b]    = |bank_lane_taken[b];
      bank_trial_taken[b] = |bank_lane_trial[b];
    end
  end

  for (genvar l = 0; l < NumRdLanes; l++) begin : g_lane_arb
    pdl_bsch_arb #(
        .Num(Cfg.NumBanks)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (lane_req[l]),
        .grant_o      (lane_normal_grant[l]),
        .trial_req_i  (lane_trial_req[l]),
        .trial_grant_o(lane_normal_trial[l])
    );
  end

  // WRITE POOL
  logic                    issue;
  logic [    BankIdxW-1:0] issue_bank;
  logic [        CtxW-1:0] issue_ctx;
  logic [    WordBits-1:0] pool_wdata;
  logic [Cfg.NumBanks-1:0] bank_pool_held;

  pdl_bsch_pool #(
      .Cfg      (Cfg),
      .PoolDepth(PoolDepth),
      .AgeLimit (AgeLimit),
      .DrainMark(DrainMark),
      .LowMark  (LowMark)
  ) u_pool (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (stage_pop),
      .push_bank_i        (BankIdxW'(stage_head.word.bank)),
      .push_addr_i        (stage_head.word.addr),
      .push_ctx_i         (stage_head.word.ctx),
      .push_age_i         (stage_head.age),
      .push_data_i        (stage_head.word.data),
      .full_o             (pool_full),
      .commit_pending_i   (commit_pending_i),
      .bank_on_i          (bank_on_i),
      .rd_taken_i         (bank_trial_taken),
      .rd_turn_i          (bank_turn),
      .bank_urgent_o      (bank_urgent),
      .bank_urgent_grant_o(bank_urgent_grant),
      .bank_held_o        (bank_pool_held),
      .issue_o            (issue),
      .issue_bank_o       (issue_bank),
      .issue_addr_o       (issue_addr),
      .issue_ctx_o        (issue_ctx),
      .wdata_o            (pool_wdata)
  );

  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_wr_grant[b] = issue && (32'(issue_bank) == b);
    end
  end

  // READ ISSUE AT LOW PRIORITY
  // Lanes with no normal request go to banks with urgent writes that are not
  // writing this clock. The pool's urgent choice stands for its issue here,
  // because a bank with urgent writes can only lose to an urgent write.
  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        lane_low_req[l][b] = lane_want[l][b] && bank_urgent[b] && !bank_urgent_grant[b]
            && (lane_req[l] == '0) && !lane_turn[l];
      end
    end
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      for (int l = 0; l < NumRdLanes; l++) begin
        bank_lane_low[b][l] = lane_low_grant[l][b];
      end
      bank_rd_grant[b] = bank_rd_taken[b] || (|bank_lane_low[b]);
    end
  end

  // The low-priority arbiters need no trial grant
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar l = 0; l < NumRdLanes; l++) begin : g_lane_low_arb
    pdl_bsch_arb #(
        .Num(Cfg.NumBanks)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (lane_low_req[l]),
        .grant_o      (lane_low_grant[l]),
        .trial_req_i  ('0),
        .trial_grant_o()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // BANK PORTS
  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      bank_req_o[b]       = '0;
      bank_req_o[b].en    = acc_en[b];
      bank_req_o[b].we    = acc_we[b];
      bank_req_o[b].addr  = acc_addr[b];
      bank_req_o[b].wdata = pool_wdata;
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
  // A write counts until the clock it is on its bank port.
  logic [Cfg.NumCtx-1:0][PendingW-1:0] pending_q;
  logic                                wr_issue_q;
  logic [      CtxW-1:0]               wr_issue_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_issue_q     <= 1'b0;
      wr_issue_ctx_q <= '0;
      pending_q      <= '0;
    end else begin
      wr_issue_q     <= issue;
      wr_issue_ctx_q <= issue_ctx;
      for (int c = 0; c < Cfg.NumCtx; c++) begin
        pending_q[c] <= pending_q[c]
            + PendingW'(wr_accept[0] && (32'(wr_i[0].ctx) == c))
            + PendingW'(wr_accept[1] && (32'(wr_i[1].ctx) == c))
            - PendingW'(wr_issue_q && (32'(wr_issue_ctx_q) == c));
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
      bank_idle_o[b] = !bank_busy[b] && !bank_pool_held[b];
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
    cnt_word_writes_o = BankCountW'(wr_issue_q);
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
    assert (StageDepth >= 2);
    assert ((StageDepth & (StageDepth - 1)) == 0);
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
  logic [NumRdLanes-1:0] lane_one_grant;
  logic [StageDepth-1:0] stage_age_ok;
  logic [NumRdLanes-1:0] turn_one;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wr_hold_ok[k] = !wr_held_q[k] || (wr_valid_i[k] && (wr_i[k] == wr_held_word_q[k]));
      wr_range_ok[k] = !wr_valid_i[k]
          || ((32'(wr_i[k].bank) < Cfg.NumBanks) && (32'(wr_i[k].ctx) < Cfg.NumCtx));
    end
    for (int l = 0; l < NumRdLanes; l++) begin
      rd_hold_ok[l]     = !rd_held_q[l] || (rd_valid_i[l] && (rd_i[l] == rd_held_req_q[l]));
      rd_range_ok[l]    = !rd_valid_i[l] || (32'(rd_i[l].bank) < Cfg.NumBanks);
      rsp_requested[l]  = !rsp_valid_o[l] || (outstanding_q[l] != '0);
      lane_drained[l]   = (outstanding_q[l] == '0);
      lane_one_grant[l] = $onehot0(lane_grant[l] | lane_low_grant[l]);
      turn_one[l]       = $onehot0(turn_q[l]);
    end
    for (int e = 0; e < StageDepth; e++) begin
      stage_age_ok[e] = !stage_valid_q[e] || (stage_q[e].age <= AgeW'(AgeLimit));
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
  a_stage_age_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &stage_age_ok);
  a_one_write_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(acc_en & acc_we));
  a_trial_grant_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((bank_urgent & bank_on_i & ~bank_turn) == '0) |-> (lane_trial_grant == lane_grant));
  a_turn_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &turn_one);
  a_turn_read_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_turn & ~bank_rd_grant) == '0);
  a_turn_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_turn & bank_wr_grant) == '0);
  a_turn_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(bank_turn) & bank_turn) == '0);
  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_rd_grant & bank_wr_grant) == '0);
  a_one_bank_per_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lane_one_grant);
  a_no_access_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_en & ~bank_on_i) == '0);
  a_reads_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(acc_rd) <= NumRdLanes);
  a_pending_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_issue_q |-> pending_q[wr_issue_ctx_q] != '0);
  a_write_on_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_q == (|(acc_en & acc_we)));
  a_busy_bank_stays_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      bank_on_i
  ) & ~$past(
      bank_idle_o
  ) & ~bank_on_i) == '0);
`endif

endmodule
