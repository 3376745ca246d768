// Formal harness for the bank scheduler, with one tracked write and one tracked read.
module pdl_bsch_formal
  import pdl_pkg::*;
#(
    parameter int unsigned UsedBanksF = 2,  // banks that take traffic
    parameter int unsigned StageDepthF = 4,
    parameter int unsigned PoolDepthF = 8,  // at least the bank drain mark
    parameter int unsigned AgeLimitF = 8,
    parameter int unsigned RdAgeLimitF = 4,
    parameter int unsigned NumCtxF = 2,
    localparam int unsigned NumBanksF = UsedBanksF,
    localparam int unsigned NumLanesF = 2,  // read lanes, one lookup bank
    localparam int unsigned CheckW = 2  // data bits followed through the scheduler
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic         [          1:0]               wr_valid_i,
    input pdl_bwr_t     [          1:0]               wr_i,
    input logic         [  NumCtxF-1:0]               commit_pending_i,
    input logic         [NumLanesF-1:0]               rd_valid_i,
    input pdl_brd_req_t [NumLanesF-1:0]               rd_i,
    input logic         [NumBanksF-1:0]               bank_on_i,
    input logic         [NumBanksF-1:0][WordBits-1:0] bank_rdata_i,

    // Environment state, so that a testbench can keep to the assumptions
    output logic                 wr_ready_o,
    output logic [NumLanesF-1:0] rd_ready_o,
    output logic [NumBanksF-1:0] bank_idle_o,
    output logic [NumBanksF-1:0] bank_keep_on_o,
    output logic                 wr_marked_o,
    output logic                 rd_marked_o
);

  localparam pdl_cfg_t CfgFormal = '{
      MaxWidth: 64,
      MaxHeight: 64,
      MaxBitDepth: 8,
      NumCtx: NumCtxF,
      NumPorts: 2,
      NumBanks: NumBanksF,
      BankWords: 2048,
      NumLookupBanks: NumLanesF / 2,
      SetsPerBank: 2,
      NumWays: 4,
      MshrsPerBank: 2,
      RobDepth: 2,
      AwCacheWords: 8,
      RdQueueDepth: 2,
      PackOutDepth: 1
  };

  // Bounds in clocks from acceptance to the bank port, as the interface
  // specification gives them, and the response latency
  localparam int unsigned WrBound = 2 * StageDepthF + AgeLimitF + 2 * PoolDepthF + 2;
  localparam int unsigned RdBound = RdAgeLimitF + (2 * NumLanesF + CfgFormal.RdQueueDepth)
      * (NumBanksF + 1) + 2;
  localparam int unsigned DrainMark = 6;  // bank writes first from here
  localparam int unsigned LowMark = 2;  // until the bank falls to this
  localparam int unsigned RspDelay = 4;  // bank access to response on its lane
  localparam int unsigned DataDelay = 2;  // bank access to read data at the bank port

  localparam int unsigned MarkBit = WordAddrW - 1;  // address bit that marks a tracked request
  localparam int unsigned TagMark = ReadTagW - 1;
  localparam int unsigned FreeW = 2;  // low address and tag bits left free, the rest are zero
  localparam int unsigned WaitW = 9;
  localparam int unsigned BankIdxW = $clog2(NumBanksF);
  localparam int unsigned LaneIdxW = $clog2(NumLanesF);

  // DESIGN
  pdl_bank_req_t [NumBanksF-1:0] bank_req;
  pdl_brd_rsp_t  [NumLanesF-1:0] rsp;
  logic          [NumLanesF-1:0] rsp_valid;

  pdl_bsch #(
      .Cfg       (CfgFormal),
      .StageDepth(StageDepthF),
      .PoolDepth (PoolDepthF),
      .AgeLimit  (AgeLimitF),
      .RdAgeLimit(RdAgeLimitF),
      .DrainMark (DrainMark),
      .LowMark   (LowMark)
  ) u_bsch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_ready_o       (wr_ready_o),
      .wr_i             (wr_i),
      .commit_pending_i (commit_pending_i),
      .ctx_wr_pending_o (),
      .rd_valid_i       (rd_valid_i),
      .rd_ready_o       (rd_ready_o),
      .rd_i             (rd_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .bank_on_i        (bank_on_i),
      .bank_idle_o      (bank_idle_o),
      .bank_req_o       (bank_req),
      .bank_rdata_i     (bank_rdata_i),
      .cnt_table_reads_o(),
      .cnt_data_reads_o (),
      .cnt_word_writes_o()
  );

  // HANDSHAKES
  logic [          1:0] wr_accept;
  logic [NumLanesF-1:0] rd_accept;
  logic [          1:0] wr_mark;
  logic [NumLanesF-1:0] rd_mark;
  logic [NumBanksF-1:0] bank_wr;
  logic [NumBanksF-1:0] bank_rd;
  logic [NumBanksF-1:0] bank_wr_mark;
  logic [NumBanksF-1:0] bank_rd_mark;
  logic [NumLanesF-1:0] rsp_mark;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wr_accept[k] = wr_valid_i[k] && wr_ready_o;
      wr_mark[k]   = wr_valid_i[k] && wr_i[k].addr[MarkBit];
    end
    for (int l = 0; l < NumLanesF; l++) begin
      rd_accept[l] = rd_valid_i[l] && rd_ready_o[l];
      rd_mark[l]   = rd_valid_i[l] && rd_i[l].addr[MarkBit];
      rsp_mark[l]  = rsp_valid[l] && rsp[l].tag[TagMark];
    end
    for (int b = 0; b < NumBanksF; b++) begin
      bank_wr[b]      = bank_req[b].en && bank_req[b].we;
      bank_rd[b]      = bank_req[b].en && !bank_req[b].we;
      bank_wr_mark[b] = bank_wr[b] && bank_req[b].addr[MarkBit];
      bank_rd_mark[b] = bank_rd[b] && bank_req[b].addr[MarkBit];
    end
  end

  // TRACKED WRITE
  // The one accepted write whose address carries the mark bit.
  logic                     tw_seen_q;  // accepted
  logic                     tw_done_q;  // written to its bank
  logic     [ BankIdxW-1:0] tw_bank_q;
  logic     [WordAddrW-1:0] tw_addr_q;
  logic     [   CheckW-1:0] tw_data_q;
  logic     [    WaitW-1:0] tw_wait_q;
  logic                     tw_take;
  pdl_bwr_t                 tw_word;

  always_comb begin
    tw_take = |(wr_accept & wr_mark);
    tw_word = wr_accept[0] && wr_mark[0] ? wr_i[0] : wr_i[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_seen_q <= 1'b0;
      tw_done_q <= 1'b0;
      tw_bank_q <= '0;
      tw_addr_q <= '0;
      tw_data_q <= '0;
      tw_wait_q <= '0;
    end else begin
      if (tw_take) begin
        tw_seen_q <= 1'b1;
        tw_bank_q <= BankIdxW'(tw_word.bank);
        tw_addr_q <= tw_word.addr;
        tw_data_q <= tw_word.data[CheckW-1:0];
      end
      if (|bank_wr_mark) begin
        tw_done_q <= 1'b1;
      end
      if (tw_seen_q && !tw_done_q && bank_on_i[tw_bank_q] && !tw_wait_q[WaitW-1]) begin
        tw_wait_q <= tw_wait_q + 1'b1;
      end
    end
  end

  // TRACKED READ
  // The one accepted read whose address carries the mark bit. Its access is
  // followed to the return lane, where its response is due exactly RspDelay
  // clocks later with the word the bank gave DataDelay clocks after the access.
  logic                 tr_seen_q;
  logic                 tr_issued_q;
  logic                 tr_done_q;
  logic [ BankIdxW-1:0] tr_bank_q;
  logic [ LaneIdxW-1:0] tr_lane_q;
  logic [WordAddrW-1:0] tr_addr_q;
  logic [ ReadTagW-1:0] tr_tag_q;
  logic [   CheckW-1:0] tr_data_q;
  logic [    WaitW-1:0] tr_wait_q;
  logic [          2:0] tr_age_q;  // clocks since the access
  logic                 tr_take;
  logic [ LaneIdxW-1:0] tr_take_lane;

  always_comb begin
    tr_take      = |(rd_accept & rd_mark);
    tr_take_lane = '0;
    for (int l = 0; l < NumLanesF; l++) begin
      if (rd_accept[l] && rd_mark[l]) begin
        tr_take_lane = LaneIdxW'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_seen_q   <= 1'b0;
      tr_issued_q <= 1'b0;
      tr_done_q   <= 1'b0;
      tr_bank_q   <= '0;
      tr_lane_q   <= '0;
      tr_addr_q   <= '0;
      tr_tag_q    <= '0;
      tr_data_q   <= '0;
      tr_wait_q   <= '0;
      tr_age_q    <= '0;
    end else begin
      if (tr_take) begin
        tr_seen_q <= 1'b1;
        tr_lane_q <= tr_take_lane;
        tr_bank_q <= BankIdxW'(rd_i[tr_take_lane].bank);
        tr_addr_q <= rd_i[tr_take_lane].addr;
        tr_tag_q  <= rd_i[tr_take_lane].tag;
      end
      if (|bank_rd_mark) begin
        tr_issued_q <= 1'b1;
        tr_age_q    <= 3'd1;
      end else if (tr_issued_q && !tr_done_q) begin
        tr_age_q <= tr_age_q + 1'b1;
      end
      if (tr_issued_q && (tr_age_q == 3'(DataDelay))) begin
        tr_data_q <= bank_rdata_i[tr_bank_q][CheckW-1:0];
      end
      if (|rsp_mark) begin
        tr_done_q <= 1'b1;
      end
      if (tr_seen_q && !tr_issued_q && bank_on_i[tr_bank_q] && !tr_wait_q[WaitW-1]) begin
        tr_wait_q <= tr_wait_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // Requests hold until taken and name a bank that takes traffic. At most one
  // write and one read carry the mark, and a marked read also has the top tag
  // bit set, so its response is recognised. A bank is on before anything for
  // it is offered and stays on while a request for it is offered or it is not
  // idle, as the power manager guarantees.
  logic         [          1:0] wr_held_q;
  pdl_bwr_t     [          1:0] wr_held_word_q;
  logic         [NumLanesF-1:0] rd_held_q;
  pdl_brd_req_t [NumLanesF-1:0] rd_held_req_q;
  logic         [NumBanksF-1:0] keep_on_q;
  logic         [NumBanksF-1:0] offered;  // banks with a request offered this clock

  always_comb begin
    offered = '0;
    for (int k = 0; k < 2; k++) begin
      if (wr_valid_i[k]) offered[BankIdxW'(wr_i[k].bank)] = 1'b1;
    end
    for (int l = 0; l < NumLanesF; l++) begin
      if (rd_valid_i[l]) offered[BankIdxW'(rd_i[l].bank)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_held_q <= '0;
      rd_held_q <= '0;
      keep_on_q <= '0;
    end else begin
      wr_held_q <= wr_valid_i & ~wr_accept;
      rd_held_q <= rd_valid_i & ~rd_accept;
      keep_on_q <= bank_on_i & (~bank_idle_o | offered);
    end
  end

  always_ff @(posedge clk_i) begin
    wr_held_word_q <= wr_i;
    rd_held_req_q  <= rd_i;
  end

  assign bank_keep_on_o = keep_on_q;
  assign wr_marked_o    = tw_seen_q;
  assign rd_marked_o    = tr_seen_q;

  logic env_wr_held;
  logic env_wr_range;
  logic env_wr_mark;
  logic env_rd_held;
  logic env_rd_range;
  logic env_rd_mark;
  logic env_on_first;
  logic env_keep_on;

  always_comb begin
    env_wr_held  = 1'b1;
    env_wr_range = 1'b1;
    env_on_first = 1'b1;
    for (int k = 0; k < 2; k++) begin
      env_wr_held = env_wr_held && (!wr_held_q[k] || (wr_valid_i[k] && (wr_i[k] == wr_held_word_q[k])));
      env_wr_range = env_wr_range && (!wr_valid_i[k] || ((32'(wr_i[k].bank) < UsedBanksF)
          && (32'(wr_i[k].ctx) < CfgFormal.NumCtx) && (wr_i[k].addr[MarkBit-1:FreeW] == '0)));
      env_on_first = env_on_first && (!wr_valid_i[k] || bank_on_i[BankIdxW'(wr_i[k].bank)]);
    end
    env_wr_mark  = ($countones(wr_mark) <= 1) && (!tw_seen_q || (wr_mark == '0));
    env_rd_held  = 1'b1;
    env_rd_range = 1'b1;
    for (int l = 0; l < NumLanesF; l++) begin
      env_rd_held = env_rd_held && (!rd_held_q[l] || (rd_valid_i[l] && (rd_i[l] == rd_held_req_q[l])));
      env_rd_range = env_rd_range && (!rd_valid_i[l] || ((32'(rd_i[l].bank) < UsedBanksF)
          && (rd_i[l].tag[TagMark] == rd_i[l].addr[MarkBit]) && (rd_i[l].tag[TagMark-1:FreeW] == '0)
          && (rd_i[l].addr[MarkBit-1:FreeW] == '0)));
      env_on_first = env_on_first && (!rd_valid_i[l] || bank_on_i[BankIdxW'(rd_i[l].bank)]);
    end
    env_rd_mark = ($countones(rd_mark) <= 1) && (!tr_seen_q || (rd_mark == '0));
    env_keep_on = ((keep_on_q & ~bank_on_i) == '0);
  end

  // PROPERTIES
  logic prop_wr_once;
  logic prop_wr_place;
  logic prop_wr_bound;
  logic prop_rd_once;
  logic prop_rd_place;
  logic prop_rd_bound;
  logic prop_rsp_time;
  logic prop_rsp_word;
  logic prop_rsp_due;

  always_comb begin
    // A marked bank write is the tracked write, once, at its bank and address
    prop_wr_once = ($countones(bank_wr_mark) <= 1) &&
        (bank_wr_mark == '0 || (tw_seen_q && !tw_done_q));
    prop_wr_place = 1'b1;
    for (int b = 0; b < NumBanksF; b++) begin
      prop_wr_place = prop_wr_place && (!bank_wr_mark[b] || ((BankIdxW'(b) == tw_bank_q)
          && (bank_req[b].addr == tw_addr_q) && (bank_req[b].wdata[CheckW-1:0] == tw_data_q)));
    end
    prop_wr_bound = !tw_seen_q || tw_done_q || (tw_wait_q <= WaitW'(WrBound));

    // A marked bank read is the tracked read, once, at its bank and address
    prop_rd_once = ($countones(bank_rd_mark) <= 1) &&
        (bank_rd_mark == '0 || (tr_seen_q && !tr_issued_q));
    prop_rd_place = 1'b1;
    for (int b = 0; b < NumBanksF; b++) begin
      prop_rd_place = prop_rd_place && (!bank_rd_mark[b] || ((BankIdxW'(b) == tr_bank_q)
          && (bank_req[b].addr == tr_addr_q)));
    end
    prop_rd_bound = !tr_seen_q || tr_issued_q || (tr_wait_q <= WaitW'(RdBound));

    // Its response comes once, RspDelay clocks after the access, on its lane
    // with its tag and the word the bank returned
    prop_rsp_time = ($countones(rsp_mark) <= 1) &&
        (rsp_mark == '0 ||
         (tr_issued_q && !tr_done_q && (tr_age_q == 3'(RspDelay)) && rsp_mark[tr_lane_q]));
    prop_rsp_word = !rsp_mark[tr_lane_q] || ((rsp[tr_lane_q].tag == tr_tag_q)
        && (rsp[tr_lane_q].data[CheckW-1:0] == tr_data_q));
    prop_rsp_due = !tr_issued_q || tr_done_q || (tr_age_q <= 3'(RspDelay));
  end

  // HELPER INVARIANTS
  // Facts that induction cannot learn from the properties alone: queue
  // pointers against counts and valid bits, the pool's arrival order and ages,
  // and where the tracked requests are. Each tracked request is held in
  // exactly one place while it is outstanding, and that place carries its
  // bank, address, data, lane and tag.
  localparam int unsigned RdDepth = CfgFormal.RdQueueDepth;
  localparam int unsigned AgeW = $clog2(AgeLimitF + 1);
  localparam int unsigned StagePtrW = $clog2(StageDepthF);

  // Staging and pool
  logic [StageDepthF-1:0] stage_in;  // entries between the read and write pointers
  logic                   shape_wr;
  logic [            7:0] wr_marks;
  logic                   wr_fit;
  logic [       AgeW-1:0] tw_age;

  assign tw_age = (tw_wait_q >= WaitW'(AgeLimitF)) ? AgeW'(AgeLimitF) : AgeW'(tw_wait_q);

  always_comb begin
    logic [AgeW-1:0] stage_old;  // oldest age in the staging queue
    logic [NumBanksF-1:0][7:0] held;

    shape_wr = (32'(u_bsch.stage_count_q) <= StageDepthF)
        && (u_bsch.stage_wr_q == StagePtrW'(u_bsch.stage_rd_q + u_bsch.stage_count_q));
    stage_old = '0;
    for (int e = 0; e < StageDepthF; e++) begin
      logic [StagePtrW-1:0] offset;
      offset = StagePtrW'(e) - u_bsch.stage_rd_q;
      stage_in[e] = ({1'b0, offset} < u_bsch.stage_count_q);
      shape_wr = shape_wr && (u_bsch.stage_valid_q[e] == stage_in[e]);
      if (stage_in[e]) begin
        shape_wr = shape_wr && (32'(u_bsch.stage_q[e].word.bank) < UsedBanksF)
            && (u_bsch.stage_q[e].age <= AgeW'(AgeLimitF));
        if (u_bsch.stage_q[e].age > stage_old) stage_old = u_bsch.stage_q[e].age;
      end
    end
    // Older staged words are nearer the head
    for (int i = 0; i + 1 < StageDepthF; i++) begin
      logic [StagePtrW-1:0] older;
      logic [StagePtrW-1:0] newer;
      older = u_bsch.stage_rd_q + StagePtrW'(i);
      newer = u_bsch.stage_rd_q + StagePtrW'(i + 1);
      if (32'(i + 1) < 32'(u_bsch.stage_count_q)) begin
        shape_wr = shape_wr && (u_bsch.stage_q[older].age >= u_bsch.stage_q[newer].age);
      end
    end

    held = '0;
    shape_wr = shape_wr && (32'(u_bsch.u_pool.count_q) == 32'($countones(u_bsch.u_pool.valid_q))) &&
        (u_bsch.u_pool.pool_drain_q == (32'(u_bsch.u_pool.count_q) >= PoolDepthF - 2));
    for (int e = 0; e < PoolDepthF; e++) begin
      if (u_bsch.u_pool.valid_q[e]) begin
        held[u_bsch.u_pool.bank_q[e]] = held[u_bsch.u_pool.bank_q[e]] + 1'b1;
        shape_wr = shape_wr && (32'(u_bsch.u_pool.bank_q[e]) < UsedBanksF)
            && (u_bsch.u_pool.age_q[e] <= AgeW'(AgeLimitF)) && (u_bsch.u_pool.age_q[e] >= stage_old)
            && !u_bsch.u_pool.ahead_q[e][e];
        for (int f = 0; f < PoolDepthF; f++) begin
          if (u_bsch.u_pool.valid_q[f] && (f != e)) begin
            shape_wr = shape_wr && (u_bsch.u_pool.ahead_q[e][f] != u_bsch.u_pool.ahead_q[f][e])
                && (!u_bsch.u_pool.ahead_q[e][f] || (u_bsch.u_pool.age_q[f] >= u_bsch.u_pool.age_q[e]));
            for (int g = 0; g < PoolDepthF; g++) begin
              shape_wr = shape_wr && !(u_bsch.u_pool.ahead_q[e][f] && u_bsch.u_pool.ahead_q[f][g]
                  && u_bsch.u_pool.valid_q[g] && !u_bsch.u_pool.ahead_q[e][g]);
            end
          end
        end
      end
    end
    for (int b = 0; b < NumBanksF; b++) begin
      shape_wr = shape_wr && (32'(held[b]) == 32'(u_bsch.u_pool.bank_count_q[b]))
          && ((32'(held[b]) < DrainMark) || u_bsch.u_pool.bank_drain_q[b])
          && (!u_bsch.u_pool.bank_drain_q[b] || (32'(held[b]) > LowMark));
    end

    // Tracked write
    wr_marks = '0;
    wr_fit   = 1'b1;
    for (int e = 0; e < StageDepthF; e++) begin
      if (stage_in[e] && u_bsch.stage_q[e].word.addr[MarkBit]) begin
        wr_marks = wr_marks + 1'b1;
        wr_fit = wr_fit && (BankIdxW'(u_bsch.stage_q[e].word.bank) == tw_bank_q)
            && (u_bsch.stage_q[e].word.addr == tw_addr_q)
            && (u_bsch.stage_q[e].word.data[CheckW-1:0] == tw_data_q)
            && (u_bsch.stage_q[e].age == tw_age);
      end
    end
    for (int e = 0; e < PoolDepthF; e++) begin
      if (u_bsch.u_pool.valid_q[e] && u_bsch.u_pool.addr_q[e][MarkBit]) begin
        wr_marks = wr_marks + 1'b1;
        wr_fit = wr_fit && (u_bsch.u_pool.bank_q[e] == tw_bank_q)
            && (u_bsch.u_pool.addr_q[e] == tw_addr_q)
            && (u_bsch.u_pool.u_data.g_array.mem_q[e][CheckW-1:0] == tw_data_q)
            && (u_bsch.u_pool.age_q[e] == tw_age);
      end
    end
  end

  // Read lanes, bank read queues and the return
  localparam int unsigned RdAgeW = $clog2(RdAgeLimitF + 1);

  logic [RdAgeW-1:0] tr_age;

  assign tr_age = (tr_wait_q >= WaitW'(RdAgeLimitF)) ? RdAgeW'(RdAgeLimitF) : RdAgeW'(tr_wait_q);

  logic                      shape_rd;
  logic [          7:0]      rd_marks;
  logic                      rd_fit;
  logic                      rd_stage_fit;
  logic [NumBanksF-1:0]      bank_rd_shape;
  logic [NumBanksF-1:0][3:0] bank_rd_marks;
  logic [NumBanksF-1:0]      bank_rd_fit;

  for (genvar b = 0; b < NumBanksF; b++) begin : g_bank_rd
    always_comb begin
      bank_rd_shape[b] = (32'(u_bsch.g_bank[b].u_bank.u_rd_queue.count_q) <= RdDepth)
          && ((b < UsedBanksF) || ((u_bsch.g_bank[b].u_bank.u_rd_queue.count_q == '0)
              && !u_bsch.g_bank[b].u_bank.acc_en_q && (u_bsch.g_bank[b].u_bank.rd_flight_q == '0)))
          && (32'(u_bsch.g_bank[b].u_bank.u_rd_queue.wr_ptr_q) == (32'(u_bsch.g_bank[b].u_bank.u_rd_queue.rd_ptr_q)
              + 32'(u_bsch.g_bank[b].u_bank.u_rd_queue.count_q)) % RdDepth);
      bank_rd_shape[b] = bank_rd_shape[b]
          && (u_bsch.g_bank[b].u_bank.rd_age_rd_q == u_bsch.g_bank[b].u_bank.u_rd_queue.rd_ptr_q)
          && (u_bsch.g_bank[b].u_bank.rd_age_wr_q == u_bsch.g_bank[b].u_bank.u_rd_queue.wr_ptr_q);
      bank_rd_marks[b] = '0;
      bank_rd_fit[b] = 1'b1;
      for (int e = 0; e < RdDepth; e++) begin
        logic in_queue;
        in_queue = (32'((e + RdDepth - int'(u_bsch.g_bank[b].u_bank.u_rd_queue.rd_ptr_q)) % RdDepth)
            < 32'(u_bsch.g_bank[b].u_bank.u_rd_queue.count_q));
        bank_rd_shape[b] = bank_rd_shape[b] && (!in_queue
            || ((u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].tag[TagMark]
                == u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].addr[MarkBit])
                && (u_bsch.g_bank[b].u_bank.rd_age_q[e] <= RdAgeW'(RdAgeLimitF))))
            && (u_bsch.g_bank[b].u_bank.rd_age_valid_q[e] == in_queue);
        if (in_queue && u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].addr[MarkBit]) begin
          bank_rd_marks[b] = bank_rd_marks[b] + 1'b1;
          bank_rd_fit[b] = bank_rd_fit[b] && (BankIdxW'(b) == tr_bank_q)
              && (u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].addr == tr_addr_q)
              && (u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].tag == tr_tag_q)
              && (LaneIdxW'(u_bsch.g_bank[b].u_bank.u_rd_queue.mem_q[e].lane) == tr_lane_q)
              && (u_bsch.g_bank[b].u_bank.rd_age_q[e] == tr_age);
        end
      end
      bank_rd_shape[b] = bank_rd_shape[b] && (!u_bsch.g_bank[b].u_bank.acc_en_q
          || u_bsch.g_bank[b].u_bank.acc_we_q
          || (u_bsch.g_bank[b].u_bank.acc_tag_q[TagMark] == u_bsch.g_bank[b].u_bank.acc_addr_q[MarkBit]));
      if (u_bsch.g_bank[b].u_bank.acc_en_q && !u_bsch.g_bank[b].u_bank.acc_we_q
          && u_bsch.g_bank[b].u_bank.acc_addr_q[MarkBit]) begin
        bank_rd_marks[b] = bank_rd_marks[b] + 1'b1;
        bank_rd_fit[b] = bank_rd_fit[b] && (BankIdxW'(b) == tr_bank_q)
            && (u_bsch.g_bank[b].u_bank.acc_addr_q == tr_addr_q)
            && (u_bsch.g_bank[b].u_bank.acc_tag_q == tr_tag_q)
            && (LaneIdxW'(u_bsch.g_bank[b].u_bank.acc_lane_q) == tr_lane_q);
      end
    end
  end

  always_comb begin
    shape_rd = (bank_rd_shape == '1);

    // One bank access per read lane and clock
    for (int l = 0; l < NumLanesF; l++) begin
      logic [NumBanksF-1:0] lane_reads;
      for (int b = 0; b < NumBanksF; b++) begin
        lane_reads[b] = bank_rd[b] && (LaneIdxW'(u_bsch.acc_lane[b]) == LaneIdxW'(l));
      end
      shape_rd = shape_rd && ((lane_reads & (lane_reads - 1'b1)) == '0);
    end
    rd_marks = '0;
    rd_fit   = (bank_rd_fit == '1);
    for (int l = 0; l < NumLanesF; l++) begin
      shape_rd = shape_rd && ((u_bsch.skid_valid_q[l] == 2'b00) || (u_bsch.skid_valid_q[l] == 2'b11)
          ? (u_bsch.skid_wr_q[l] == u_bsch.skid_rd_q[l])
          : (u_bsch.skid_valid_q[l][u_bsch.skid_rd_q[l]] && (u_bsch.skid_wr_q[l] != u_bsch.skid_rd_q[l])));
      for (int e = 0; e < 2; e++) begin
        shape_rd = shape_rd && (!u_bsch.skid_valid_q[l][e]
            || ((u_bsch.skid_q[l][e].tag[TagMark] == u_bsch.skid_q[l][e].addr[MarkBit])
                && (32'(u_bsch.skid_q[l][e].bank) < UsedBanksF)
                && (u_bsch.skid_age_q[l][e] <= RdAgeW'(RdAgeLimitF))));
        if (u_bsch.skid_valid_q[l][e] && u_bsch.skid_q[l][e].addr[MarkBit]) begin
          rd_marks = rd_marks + 1'b1;
          rd_fit = rd_fit && (LaneIdxW'(l) == tr_lane_q)
              && (BankIdxW'(u_bsch.skid_q[l][e].bank) == tr_bank_q)
              && (u_bsch.skid_q[l][e].addr == tr_addr_q) && (u_bsch.skid_q[l][e].tag == tr_tag_q)
              && (u_bsch.skid_age_q[l][e] == tr_age);
        end
      end
    end
    for (int b = 0; b < NumBanksF; b++) begin
      rd_marks = rd_marks + 8'(bank_rd_marks[b]);
    end

    // The older read of a full lane skid is at its head
    for (int l = 0; l < NumLanesF; l++) begin
      shape_rd = shape_rd && (!(&u_bsch.skid_valid_q[l])
          || (u_bsch.skid_age_q[l][u_bsch.skid_rd_q[l]] >= u_bsch.skid_age_q[l][!u_bsch.skid_rd_q[l]]));
    end

    // A bank with reads or writes in the scheduler stays on
    for (int b = 0; b < UsedBanksF; b++) begin
      shape_rd = shape_rd && (bank_idle_o[b] || keep_on_q[b]);
    end

    // At most one turn per lane, for a bank that takes traffic
    for (int l = 0; l < NumLanesF; l++) begin
      shape_rd = shape_rd && ((u_bsch.turn_q[l] & (u_bsch.turn_q[l] - 1'b1)) == '0) &&
          ((u_bsch.turn_q[l] & ~((NumBanksF)'((1 << UsedBanksF) - 1))) == '0);
    end

    // After the access the read is in return stage tr_age_q of its own lane
    rd_stage_fit = 1'b1;
    for (int l = 0; l < NumLanesF; l++) begin
      logic [3:0] marked;
      marked[0] = u_bsch.u_ret.valid1_q[l] && u_bsch.u_ret.info1_q[l].tag[TagMark];
      marked[1] = u_bsch.u_ret.valid2_q[l] && u_bsch.u_ret.info2_q[l].tag[TagMark];
      marked[2] = u_bsch.u_ret.valid3_q[l] && u_bsch.u_ret.info3_q[l].tag[TagMark];
      marked[3] = u_bsch.u_ret.rsp_valid_q[l] && u_bsch.u_ret.rsp_q[l].tag[TagMark];
      for (int k = 0; k < 4; k++) begin
        rd_stage_fit = rd_stage_fit && (marked[k] == (tr_issued_q && !tr_done_q
            && (LaneIdxW'(l) == tr_lane_q) && (tr_age_q == 3'(k + 1))));
      end
      if (LaneIdxW'(l) == tr_lane_q) begin
        rd_stage_fit = rd_stage_fit
            && (!marked[0] || ((u_bsch.u_ret.info1_q[l].bank == BankIdxW'(tr_bank_q))
                && (u_bsch.u_ret.info1_q[l].tag == tr_tag_q)))
            && (!marked[1] || ((u_bsch.u_ret.info2_q[l].bank == BankIdxW'(tr_bank_q))
                && (u_bsch.u_ret.info2_q[l].tag == tr_tag_q)))
            && (!marked[2] || ((u_bsch.u_ret.info3_q[l].bank == BankIdxW'(tr_bank_q))
                && (u_bsch.u_ret.info3_q[l].tag == tr_tag_q)
                && (u_bsch.u_ret.group_q[0][l][CheckW-1:0] == tr_data_q)));
      end
    end
  end

  // Progress measure of the tracked write. In staging its offset falls by one
  // a clock while the pool has room, and a full pool, all of it urgent, issues
  // in the clock after one in which every bank it holds words for had a read
  // turn. Once it is old, an entry ahead of it or the write itself is issued
  // in every clock in which its bank has no turn, which is at least every
  // other clock.
  logic rank_wr;
  logic pool_full;

  assign pool_full = (32'(u_bsch.u_pool.count_q) == PoolDepthF);

  always_comb begin
    rank_wr = 1'b1;
    for (int e = 0; e < StageDepthF; e++) begin
      logic [StagePtrW-1:0] offset;
      offset = StagePtrW'(e) - u_bsch.stage_rd_q;
      if (stage_in[e] && u_bsch.stage_q[e].word.addr[MarkBit]) begin
        rank_wr = rank_wr && (32'(tw_wait_q) + 2 * 32'(offset) + 32'(pool_full)
            + 32'(pool_full && !u_bsch.u_pool.urgent_waits) <= 2 * StageDepthF);
      end
    end
    for (int e = 0; e < PoolDepthF; e++) begin
      if (u_bsch.u_pool.valid_q[e] && u_bsch.u_pool.addr_q[e][MarkBit]) begin
        rank_wr = rank_wr &&
            (32'(tw_wait_q) +
             2 * 32'($countones(u_bsch.u_pool.ahead_q[e] & u_bsch.u_pool.valid_q)) +
             32'(u_bsch.bank_turn[tw_bank_q]) <= AgeLimitF + 2 * StageDepthF + 2 * PoolDepthF - 1);
      end
    end
    if (bank_wr_mark != '0) begin
      rank_wr = rank_wr && (32'(tw_wait_q) <= AgeLimitF + 2 * StageDepthF + 2 * PoolDepthF);
    end

    // Every bank that holds a write stays on
    for (int b = 0; b < UsedBanksF; b++) begin
      if (u_bsch.u_pool.bank_count_q[b] != '0) begin
        rank_wr = rank_wr && keep_on_q[b];
      end
    end
    for (int e = 0; e < StageDepthF; e++) begin
      if (stage_in[e]) begin
        rank_wr = rank_wr && keep_on_q[BankIdxW'(u_bsch.stage_q[e].word.bank)];
      end
    end
  end

  logic help_wr;
  logic help_rd;

  always_comb begin
    logic [7:0] acc_marks;
    logic       acc_fit;
    acc_marks = '0;
    acc_fit   = 1'b1;
    for (int b = 0; b < NumBanksF; b++) begin
      if (bank_wr_mark[b]) begin
        acc_marks = acc_marks + 1'b1;
        acc_fit = acc_fit && (BankIdxW'(b) == tw_bank_q) && (bank_req[b].addr == tw_addr_q)
            && (u_bsch.pool_wdata[CheckW-1:0] == tw_data_q);
      end
    end
    help_wr = wr_fit && acc_fit && (!tw_seen_q || tw_done_q || keep_on_q[tw_bank_q]) && ((bank_wr & ~((NumBanksF)'((1 << UsedBanksF) - 1))) == '0) && (!tw_done_q || tw_seen_q) && (tw_seen_q || (tw_wait_q == '0))
        && ((wr_marks + acc_marks) == ((tw_seen_q && !tw_done_q) ? 8'd1 : 8'd0))
        && (32'(tw_bank_q) < UsedBanksF);
    help_rd = shape_rd && rd_fit && rd_stage_fit && (!tr_issued_q || tr_seen_q)
        && (tr_seen_q || (tr_wait_q == '0)) && (tr_issued_q || (tr_age_q == '0))
        && (!tr_seen_q || tr_issued_q || keep_on_q[tr_bank_q])
        && (!tr_done_q || tr_issued_q) && (rd_marks == ((tr_seen_q && !tr_issued_q) ? 8'd1 : 8'd0))
        && (!tr_issued_q || tr_done_q || ((tr_age_q != '0) && (tr_age_q <= 3'(RspDelay))))
        && (32'(tr_bank_q) < UsedBanksF);
  end

`ifdef FORMAL
  // RESET IN THE FIRST CLOCK ONLY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);
  m_wr_held :
  assume property (@(posedge clk_i) !rst_ni || env_wr_held);
  m_wr_range :
  assume property (@(posedge clk_i) !rst_ni || env_wr_range);
  m_wr_mark :
  assume property (@(posedge clk_i) !rst_ni || env_wr_mark);
  m_rd_held :
  assume property (@(posedge clk_i) !rst_ni || env_rd_held);
  m_rd_range :
  assume property (@(posedge clk_i) !rst_ni || env_rd_range);
  m_rd_mark :
  assume property (@(posedge clk_i) !rst_ni || env_rd_mark);
  m_on_first :
  assume property (@(posedge clk_i) !rst_ni || env_on_first);
  m_keep_on :
  assume property (@(posedge clk_i) !rst_ni || env_keep_on);

  // PROPERTIES
  p_wr_once :
  assert property (@(posedge clk_i) !rst_ni || prop_wr_once);
  p_wr_place :
  assert property (@(posedge clk_i) !rst_ni || prop_wr_place);
  p_wr_bound :
  assert property (@(posedge clk_i) !rst_ni || prop_wr_bound);
  p_rd_once :
  assert property (@(posedge clk_i) !rst_ni || prop_rd_once);
  p_rd_place :
  assert property (@(posedge clk_i) !rst_ni || prop_rd_place);
  p_rd_bound :
  assert property (@(posedge clk_i) !rst_ni || prop_rd_bound);
  p_rsp_time :
  assert property (@(posedge clk_i) !rst_ni || prop_rsp_time);
  p_rsp_word :
  assert property (@(posedge clk_i) !rst_ni || prop_rsp_word);
  p_rsp_due :
  assert property (@(posedge clk_i) !rst_ni || prop_rsp_due);

  h_pool :
  assert property (@(posedge clk_i) !rst_ni || shape_wr);
  h_wr :
  assert property (@(posedge clk_i) !rst_ni || help_wr);
  h_rd :
  assert property (@(posedge clk_i) !rst_ni || help_rd);
  h_rank_wr :
  assert property (@(posedge clk_i) !rst_ni || rank_wr);

  // COVER
  c_wr_done :
  cover property (@(posedge clk_i) rst_ni && tw_done_q && (tw_wait_q > WaitW'(8)));
  c_rsp :
  cover property (@(posedge clk_i) rst_ni && (|rsp_mark) && (tr_wait_q > WaitW'(4)));
  c_rd_old :
  cover property (@(posedge clk_i) rst_ni && (|bank_rd_mark) && (tr_wait_q > WaitW'(RdAgeLimitF)));
  c_drain :
  cover property (@(posedge clk_i) rst_ni && u_bsch.u_pool.bank_drain_q[0] && u_bsch.u_pool.pool_drain_q);
`else
  // CONCURRENT FORMS FOR SIMULATION
  // Assumptions are checked as assertions here, so a testbench that breaks
  // the environment rules fails.
  m_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_wr_held);
  m_wr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_wr_range);
  m_wr_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_wr_mark);
  m_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_rd_held);
  m_rd_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_rd_range);
  m_rd_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_rd_mark);
  m_on_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_on_first);
  m_keep_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_keep_on);

  a_help_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shape_wr);
  a_help_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) help_wr);
  a_help_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) help_rd);
  a_rank_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_wr);

  a_wr_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |bank_wr_mark |-> $onehot(
      bank_wr_mark
  ) && tw_seen_q && !tw_done_q);
  a_wr_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_wr_mark[tw_bank_q] || bank_wr_mark == '0);
  a_wr_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_wr_mark[tw_bank_q] |-> bank_req[tw_bank_q].addr == tw_addr_q
      && bank_req[tw_bank_q].wdata[CheckW-1:0] == tw_data_q);
  a_wr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tw_seen_q && !tw_done_q |-> tw_wait_q <= WaitW'(WrBound));
  a_rd_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |bank_rd_mark |-> $onehot(
      bank_rd_mark
  ) && tr_seen_q && !tr_issued_q);
  a_rd_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |bank_rd_mark |-> bank_rd_mark[tr_bank_q] && bank_req[tr_bank_q].addr == tr_addr_q);
  a_rd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tr_seen_q && !tr_issued_q |-> tr_wait_q <= WaitW'(RdBound));
  a_rsp_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |bank_rd_mark |-> ##RspDelay rsp_mark[tr_lane_q]);
  a_rsp_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |rsp_mark |-> $onehot(
      rsp_mark
  ) && tr_issued_q && !tr_done_q && tr_age_q == 3'(RspDelay));
  a_rsp_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_mark[tr_lane_q] |-> rsp[tr_lane_q].tag == tr_tag_q
      && rsp[tr_lane_q].data[CheckW-1:0] == tr_data_q);
`endif

endmodule
