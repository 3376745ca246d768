// Formal harness for the read cache at two ports, one lookup bank and two MSHRs.
module pdl_rc_formal
  import pdl_pkg::*;
#(
    parameter int unsigned NumLanesF = 1,
    parameter int unsigned RobDepthF = 2,
    parameter int unsigned NumPortsF = 2,
    localparam int unsigned MshrsF = 2,
    localparam int unsigned TagW = 3,  // request tag, carried in x
    localparam int unsigned MshrSelW = $clog2(MshrsF)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic [NumPortsF-1:0]               req_valid_i,
    input logic [NumPortsF-1:0][    TagW-1:0] req_tag_i,
    input logic [NumPortsF-1:0]               rsp_ready_i,
    input logic [NumLanesF-1:0]               miss_ready_i,
    input logic [NumLanesF-1:0]               fill_valid_i,
    input logic [NumLanesF-1:0][MshrSelW-1:0] fill_id_i,
    input logic                               cache_en_i,

    // Environment state, so that a testbench can keep to the assumptions
    output logic [NumPortsF-1:0]             req_ready_o,
    output logic [NumPortsF-1:0]             rsp_valid_o,
    output logic [NumPortsF-1:0]             rsp_due_o,
    output logic [NumLanesF-1:0]             miss_valid_o,
    output logic [NumLanesF-1:0]             miss_due_o,
    output logic [NumLanesF-1:0][MshrsF-1:0] fill_open_o,
    output logic [NumLanesF-1:0][MshrsF-1:0] fill_due_o
);

  localparam pdl_cfg_t CfgFormal = '{
      MaxWidth: 64,
      MaxHeight: 64,
      MaxBitDepth: 8,
      NumCtx: 1,
      NumPorts: NumPortsF,
      NumBanks: 1,
      BankWords: 2048,
      NumLookupBanks: NumLanesF,
      SetsPerBank: 2,
      NumWays: 4,
      MshrsPerBank: MshrsF,
      RobDepth: RobDepthF,
      AwCacheWords: 8,
      RdQueueDepth: 1,
      PackOutDepth: 1
  };

  // Environment bounds, in clocks
  localparam int unsigned RspWait = 2;
  localparam int unsigned MissWait = 2;
  localparam int unsigned FillWait = 4;
  localparam int unsigned Progress = 40;  // oldest request of a port answered within

  localparam int unsigned WaitW = 3;
  localparam int unsigned AgeW = 7;  // ages saturate at 64, above every bound
  localparam int unsigned CountW = $clog2(RobDepthF + 1);

  // DESIGN
  pdl_geom_t                             geom;
  pdl_slot_e   [ NumSlots-1:0]           slot_state;
  logic        [ NumSlots-1:0][RowW-1:0] watermark;
  pdl_rd_req_t [NumPortsF-1:0]           req;
  pdl_rd_rsp_t [NumPortsF-1:0]           rsp;
  pdl_miss_t   [NumLanesF-1:0]           miss;
  pdl_fill_t   [NumLanesF-1:0]           fill;

  // One allocated slot, every row committed, no invalidation
  always_comb begin
    geom             = '0;
    geom.ctu_size    = Ctu16;
    geom.width       = PelW'(64);
    geom.height      = PelW'(64);
    geom.width_ctus  = 8'd4;
    geom.height_ctus = RowW'(4);
    slot_state       = '{default: SlotFree};
    slot_state[0]    = SlotAllocated;
    watermark        = '{default: '1};
    for (int p = 0; p < NumPortsF; p++) begin
      req[p]   = '0;
      req[p].x = BlkXW'(req_tag_i[p]);
    end
  end

  pdl_rc #(
      .Cfg(CfgFormal)
  ) u_rc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom),
      .cache_en_i   (cache_en_i),
      .slot_state_i (slot_state),
      .watermark_i  (watermark),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_o        (rsp),
      .miss_valid_o (miss_valid_o),
      .miss_ready_i (miss_ready_i),
      .miss_o       (miss),
      .fill_valid_i (fill_valid_i),
      .fill_i       (fill),
      .inval_valid_i(1'b0),
      .inval_slot_i ('0),
      .inval_done_o (),
      .slot_idle_o  (),
      .err_valid_o  (),
      .err_o        (),
      .cnt_rd_reqs_o(),
      .cnt_hits_o   (),
      .cnt_misses_o (),
      .cnt_held_o   ()
  );

  // LOCATOR MODEL
  // A miss is open from its handshake to its refill, and the refill carries
  // the tag of the missed block in sample 0.
  logic [NumLanesF-1:0][MshrsF-1:0]           open_q;
  logic [NumLanesF-1:0][MshrsF-1:0][TagW-1:0] open_tag_q;
  logic [NumLanesF-1:0][MshrsF-1:0][AgeW-1:0] open_age_q;
  logic [NumLanesF-1:0][ WaitW-1:0]           miss_wait_q;

  always_comb begin
    for (int l = 0; l < NumLanesF; l++) begin
      fill[l]            = '0;
      fill[l].id         = MshrIdW'(fill_id_i[l]);
      fill[l].samples[0] = SampleW'(open_tag_q[l][fill_id_i[l]]);
      miss_due_o[l]      = miss_valid_o[l] && (miss_wait_q[l] == WaitW'(MissWait));
      for (int m = 0; m < MshrsF; m++) begin
        fill_due_o[l][m] = open_q[l][m] && (open_age_q[l][m] >= AgeW'(FillWait));
      end
    end
  end

  assign fill_open_o = open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_tag_q  <= '0;
      open_age_q  <= '0;
      miss_wait_q <= '0;
    end else begin
      for (int l = 0; l < NumLanesF; l++) begin
        for (int m = 0; m < MshrsF; m++) begin
          if (open_q[l][m] && !open_age_q[l][m][AgeW-1]) begin
            open_age_q[l][m] <= open_age_q[l][m] + 1'b1;
          end
        end
        if (fill_valid_i[l]) begin
          open_q[l][fill_id_i[l]] <= 1'b0;
        end
        if (miss_valid_o[l] && miss_ready_i[l]) begin
          open_q[l][MshrSelW'(miss[l].id)]     <= 1'b1;
          open_tag_q[l][MshrSelW'(miss[l].id)] <= TagW'(miss[l].x);
          open_age_q[l][MshrSelW'(miss[l].id)] <= '0;
        end
        if (miss_valid_o[l] && !miss_ready_i[l]) begin
          miss_wait_q[l] <= miss_wait_q[l] + 1'b1;
        end else begin
          miss_wait_q[l] <= '0;
        end
      end
    end
  end

  // RESPONSE WAIT AND REQUEST HOLD
  logic [NumPortsF-1:0][WaitW-1:0] rsp_wait_q;
  logic [NumPortsF-1:0]            req_hold_q;
  logic [NumPortsF-1:0][ TagW-1:0] req_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= '0;
      req_hold_q <= '0;
      req_tag_q  <= '0;
    end else begin
      for (int p = 0; p < NumPortsF; p++) begin
        if (rsp_valid_o[p] && !rsp_ready_i[p]) begin
          rsp_wait_q[p] <= rsp_wait_q[p] + 1'b1;
        end else begin
          rsp_wait_q[p] <= '0;
        end
        req_hold_q[p] <= req_valid_i[p] && !req_ready_o[p];
        req_tag_q[p]  <= req_tag_i[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPortsF; p++) begin
      rsp_due_o[p] = rsp_valid_o[p] && (rsp_wait_q[p] == WaitW'(RspWait));
    end
  end

  // SHADOW ORDER
  // Per port, the tags of the accepted and unanswered requests in acceptance
  // order. The count is the accepted requests minus the responses.
  logic [NumPortsF-1:0][RobDepthF-1:0][TagW-1:0] shadow_q;
  logic [NumPortsF-1:0][   CountW-1:0]           count_q;
  logic [NumPortsF-1:0][     AgeW-1:0]           head_age_q;
  logic [NumPortsF-1:0]                          accept;
  logic [NumPortsF-1:0]                          answer;
  logic [NumPortsF-1:0]                          rsp_ok;

  always_comb begin
    for (int p = 0; p < NumPortsF; p++) begin
      accept[p] = req_valid_i[p] && req_ready_o[p];
      answer[p] = rsp_valid_o[p] && rsp_ready_i[p];
      rsp_ok[p] = (count_q[p] != '0) && !rsp[p].err && (TagW'(rsp[p].samples[0]) == shadow_q[p][0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q   <= '0;
      count_q    <= '0;
      head_age_q <= '0;
    end else begin
      for (int p = 0; p < NumPortsF; p++) begin
        logic [RobDepthF-1:0][TagW-1:0] next;
        logic [   CountW-1:0]           level;
        next  = shadow_q[p];
        level = count_q[p];
        if (answer[p] && (level != '0)) begin
          for (int i = 0; i < RobDepthF - 1; i++) begin
            next[i] = next[i+1];
          end
          level = level - 1'b1;
        end
        if (accept[p] && (level < CountW'(RobDepthF))) begin
          next[level] = req_tag_i[p];
          level = level + 1'b1;
        end
        shadow_q[p] <= next;
        count_q[p]  <= count_q[p] + CountW'(accept[p]) - CountW'(answer[p]);

        // Age of the oldest unanswered request
        if (answer[p] || (count_q[p] == '0)) begin
          head_age_q[p] <= '0;
        end else if (!head_age_q[p][AgeW-1]) begin
          head_age_q[p] <= head_age_q[p] + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // A request is held until it is taken, a response is taken within RspWait
  // clocks, a miss within MissWait clocks, and a refill answers an open miss
  // within FillWait clocks. A lane returns one refill per clock, so once one
  // is due only a due one may come.
  logic [NumLanesF-1:0] fill_to_open;
  logic [NumLanesF-1:0] fill_in_time;

  always_comb begin
    for (int l = 0; l < NumLanesF; l++) begin
      fill_to_open[l] = !fill_valid_i[l] || open_q[l][fill_id_i[l]];
      fill_in_time[l] = (fill_due_o[l] == '0) || (fill_valid_i[l] && fill_due_o[l][fill_id_i[l]]);
    end
  end

  // SHARED PROPERTY TERMS
  logic env_req_held;
  logic env_rsp_taken;
  logic env_miss_taken;
  logic env_fill_open;
  logic env_fill_time;
  logic prop_rsp_in_order;
  logic prop_port_limit;
  logic prop_progress;

  always_comb begin
    env_req_held      = 1'b1;
    env_rsp_taken     = 1'b1;
    prop_rsp_in_order = 1'b1;
    prop_port_limit   = 1'b1;
    prop_progress     = 1'b1;
    for (int p = 0; p < NumPortsF; p++) begin
      env_req_held = env_req_held &&
          (!req_hold_q[p] || (req_valid_i[p] && (req_tag_i[p] == req_tag_q[p])));
      env_rsp_taken = env_rsp_taken && (!rsp_due_o[p] || rsp_ready_i[p]);
      prop_rsp_in_order = prop_rsp_in_order && (!answer[p] || rsp_ok[p]);
      prop_port_limit = prop_port_limit && (count_q[p] <= CountW'(RobDepthF)) &&
          !(accept[p] && !answer[p] && (count_q[p] == CountW'(RobDepthF)));
      prop_progress = prop_progress && (head_age_q[p] < AgeW'(Progress));
    end
    env_miss_taken = ((miss_due_o & ~miss_ready_i) == '0);
    env_fill_open  = (fill_to_open == '1);
    env_fill_time  = (fill_in_time == '1);
  end

  // ORDER HELPERS
  // Every entry in state Issued has exactly one token in the lookup pipeline
  // or the bank write queue of its port, and every copy of a block's data
  // (cache line, install buffer, refill queue, delivery register, write queue,
  // reorder RAM, output queue) carries the x of the key it is held for.
  localparam int unsigned Sets = 2;
  localparam int unsigned Ways = 4;

  pdl_rd_req_t [Ways-1:0][Sets-1:0]           tag_key;
  logic        [Ways-1:0][Sets-1:0][TagW-1:0] tag_x;

  for (genvar w = 0; w < Ways; w++) begin : g_tag_view
    for (genvar s = 0; s < Sets; s++) begin : g_set
      assign tag_key[w][s] = u_rc.g_bank[0].u_bank.g_tag[w].u_tag.g_array.mem_q[s];
      assign tag_x[w][s]   = TagW'(tag_key[w][s].x);
    end
  end

  logic order_bank;
  logic order_bank_lines;
  logic order_bank_tags;
  logic order_bank_mshr;
  logic order_bank_inst;
  logic [1:0] misses;  // MSHRs waiting in the miss queue
  logic [1:0] fills;  // MSHRs waiting in the refill queue
  assign order_bank = order_bank_lines && order_bank_tags && order_bank_mshr && order_bank_inst;

  always_comb begin
    order_bank_tags = 1'b1;
    order_bank_mshr = 1'b1;
    order_bank_inst = 1'b1;
    order_bank_lines = !u_rc.g_bank[0].u_bank.walking_q && !u_rc.g_bank[0].u_bank.l1_walk_q
        && !u_rc.g_bank[0].u_bank.l2_walk_q;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        order_bank_lines = order_bank_lines && !(u_rc.g_bank[0].u_bank.valid_q[s][w] && u_rc.g_bank[0].u_bank.pending_q[s][w])
            && (!u_rc.g_bank[0].u_bank.valid_q[s][w]
                || (TagW'(u_rc.g_bank[0].u_bank.g_data[0].u_data.g_array.mem_q[s*Ways+w])
                    == TagW'(tag_x[w][s])));
      end
    end

    // Tags read one clock before agree with the tags of valid ways
    if (u_rc.g_bank[0].u_bank.l2_valid_q) begin
      for (int w = 0; w < Ways; w++) begin
        order_bank_tags = order_bank_tags && (!u_rc.g_bank[0].u_bank.valid_q[u_rc.g_bank[0].u_bank.l2_set_q][w]
            || (u_rc.g_bank[0].u_bank.tag_rdata[w] == tag_key[w][u_rc.g_bank[0].u_bank.l2_set_q]));
      end
    end

    // MSHRs against the locator model, the miss and refill queues and their ways
    misses = '0;
    fills  = '0;
    for (int j = 0; j < MshrsF; j++) begin
      if (32'((j + MshrsF - int'(u_rc.g_bank[0].u_bank.u_miss.rd_ptr_q)) % MshrsF)
          < 32'(u_rc.g_bank[0].u_bank.u_miss.count_q)) begin
        order_bank_mshr = order_bank_mshr && (32'(u_rc.g_bank[0].u_bank.u_miss.mem_q[j].id) < MshrsF);
      end
      if (32'((j + MshrsF - int'(u_rc.g_bank[0].u_bank.u_fill.rd_ptr_q)) % MshrsF)
          < 32'(u_rc.g_bank[0].u_bank.u_fill.count_q)) begin
        order_bank_mshr = order_bank_mshr && (32'(u_rc.g_bank[0].u_bank.u_fill.mem_q[j].id) < MshrsF);
      end
    end
    for (int m = 0; m < MshrsF; m++) begin
      logic in_miss;
      logic in_fill;
      logic in_dlv;
      in_miss = 1'b0;
      in_fill = 1'b0;
      in_dlv  = u_rc.g_bank[0].u_bank.dlv_valid_q && (32'(u_rc.g_bank[0].u_bank.dlv_id_q) == m);
      for (int j = 0; j < MshrsF; j++) begin
        if ((32'((j + MshrsF - int'(u_rc.g_bank[0].u_bank.u_miss.rd_ptr_q)) % MshrsF)
            < 32'(u_rc.g_bank[0].u_bank.u_miss.count_q))
            && (MshrSelW'(u_rc.g_bank[0].u_bank.u_miss.mem_q[j].id) == MshrSelW'(m))) begin
          in_miss = 1'b1;
          order_bank_mshr = order_bank_mshr && (TagW'(u_rc.g_bank[0].u_bank.u_miss.mem_q[j].x)
              == TagW'(u_rc.g_bank[0].u_bank.mshr_key_q[m].x));
        end
        if ((32'((j + MshrsF - int'(u_rc.g_bank[0].u_bank.u_fill.rd_ptr_q)) % MshrsF)
            < 32'(u_rc.g_bank[0].u_bank.u_fill.count_q))
            && (MshrSelW'(u_rc.g_bank[0].u_bank.u_fill.mem_q[j].id) == MshrSelW'(m))) begin
          in_fill = 1'b1;
          order_bank_mshr = order_bank_mshr && (TagW'(u_rc.g_bank[0].u_bank.u_fill.mem_q[j].samples[0])
              == TagW'(u_rc.g_bank[0].u_bank.mshr_key_q[m].x));
        end
      end
      misses = misses + 2'(in_miss);
      fills = fills + 2'(in_fill);
      order_bank_mshr = order_bank_mshr
          && ((u_rc.g_bank[0].u_bank.mshr_valid_q[m] && !u_rc.g_bank[0].u_bank.mshr_open_q[m])
              == (in_fill || in_dlv)) && !(in_fill && in_dlv)
          && (!open_q[0][m] || (u_rc.g_bank[0].u_bank.mshr_valid_q[m] && u_rc.g_bank[0].u_bank.mshr_open_q[m]
              && (open_tag_q[0][m] == TagW'(u_rc.g_bank[0].u_bank.mshr_key_q[m].x))))
          && ((u_rc.g_bank[0].u_bank.mshr_valid_q[m] && u_rc.g_bank[0].u_bank.mshr_open_q[m])
              == (in_miss != open_q[0][m]))
          && (!in_miss || !open_q[0][m])
          && (!in_fill || (u_rc.g_bank[0].u_bank.mshr_valid_q[m] && !u_rc.g_bank[0].u_bank.mshr_open_q[m]))
          && (!u_rc.g_bank[0].u_bank.mshr_valid_q[m] || !u_rc.g_bank[0].u_bank.mshr_has_way_q[m]
              || (u_rc.g_bank[0].u_bank.dlv_valid_q && (32'(u_rc.g_bank[0].u_bank.dlv_id_q) == m))
              || (u_rc.g_bank[0].u_bank.pending_q[u_rc.g_bank[0].u_bank.mshr_set_q[m]][u_rc.g_bank[0].u_bank.mshr_way_q[m]]
                  && (tag_key[u_rc.g_bank[0].u_bank.mshr_way_q[m]][u_rc.g_bank[0].u_bank.mshr_set_q[m]]
                      == u_rc.g_bank[0].u_bank.mshr_key_q[m])));
    end
    order_bank_mshr = order_bank_mshr
        && (32'(misses) == 32'(u_rc.g_bank[0].u_bank.u_miss.count_q))
        && (32'(fills) == 32'(u_rc.g_bank[0].u_bank.u_fill.count_q))
        && (32'(u_rc.g_bank[0].u_bank.u_miss.count_q) <= MshrsF)
        && (32'(u_rc.g_bank[0].u_bank.u_miss.wr_ptr_q) == (32'(u_rc.g_bank[0].u_bank.u_miss.rd_ptr_q)
            + 32'(u_rc.g_bank[0].u_bank.u_miss.count_q)) % MshrsF)
        && (32'(u_rc.g_bank[0].u_bank.u_fill.count_q) <= MshrsF)
        && (32'(u_rc.g_bank[0].u_bank.u_fill.wr_ptr_q) == (32'(u_rc.g_bank[0].u_bank.u_fill.rd_ptr_q)
            + 32'(u_rc.g_bank[0].u_bank.u_fill.count_q)) % MshrsF);
    if (u_rc.g_bank[0].u_bank.dlv_valid_q) begin
      order_bank_mshr = order_bank_mshr && (32'(u_rc.g_bank[0].u_bank.dlv_id_q) < MshrsF)
          && u_rc.g_bank[0].u_bank.mshr_valid_q[MshrSelW'(u_rc.g_bank[0].u_bank.dlv_id_q)]
          && !u_rc.g_bank[0].u_bank.mshr_open_q[MshrSelW'(u_rc.g_bank[0].u_bank.dlv_id_q)]
          && (TagW'(u_rc.g_bank[0].u_bank.dlv_data_q)
              == TagW'(u_rc.g_bank[0].u_bank.mshr_key_q[MshrSelW'(u_rc.g_bank[0].u_bank.dlv_id_q)].x));
    end

    // Install buffer, one entry per pending line, apart from the lines of
    // MSHRs whose refill has not been loaded
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) begin
        if ((j > k) && u_rc.g_bank[0].u_bank.inst_valid_q[k] && u_rc.g_bank[0].u_bank.inst_valid_q[j]) begin
          order_bank_inst = order_bank_inst
              && ({u_rc.g_bank[0].u_bank.inst_q[k].set, u_rc.g_bank[0].u_bank.inst_q[k].way}
                  != {u_rc.g_bank[0].u_bank.inst_q[j].set, u_rc.g_bank[0].u_bank.inst_q[j].way});
        end
      end
      for (int m = 0; m < MshrsF; m++) begin
        if (u_rc.g_bank[0].u_bank.inst_valid_q[k] && u_rc.g_bank[0].u_bank.mshr_valid_q[m]
            && u_rc.g_bank[0].u_bank.mshr_has_way_q[m]
            && !(u_rc.g_bank[0].u_bank.dlv_valid_q && (32'(u_rc.g_bank[0].u_bank.dlv_id_q) == m))) begin
          order_bank_inst = order_bank_inst
              && ({u_rc.g_bank[0].u_bank.inst_q[k].set, u_rc.g_bank[0].u_bank.inst_q[k].way}
                  != {u_rc.g_bank[0].u_bank.mshr_set_q[m], u_rc.g_bank[0].u_bank.mshr_way_q[m]});
        end
      end
    end
    if (u_rc.g_bank[0].u_bank.mshr_valid_q == 2'b11 && u_rc.g_bank[0].u_bank.mshr_has_way_q == 2'b11) begin
      order_bank_inst = order_bank_inst
          && ({u_rc.g_bank[0].u_bank.mshr_set_q[0], u_rc.g_bank[0].u_bank.mshr_way_q[0]}
              != {u_rc.g_bank[0].u_bank.mshr_set_q[1], u_rc.g_bank[0].u_bank.mshr_way_q[1]});
    end
    for (int k = 0; k < 4; k++) begin
      if (u_rc.g_bank[0].u_bank.inst_valid_q[k]) begin
        order_bank_inst = order_bank_inst && ((k == 0) || u_rc.g_bank[0].u_bank.inst_valid_q[k-1])
            && u_rc.g_bank[0].u_bank.pending_q[u_rc.g_bank[0].u_bank.inst_q[k].set][u_rc.g_bank[0].u_bank.inst_q[k].way]
            && (TagW'(u_rc.g_bank[0].u_bank.inst_q[k].data)
                == TagW'(tag_x[u_rc.g_bank[0].u_bank.inst_q[k].way][u_rc.g_bank[0].u_bank.inst_q[k].set]));
      end
    end
  end

  for (genvar p = 0; p < NumPortsF; p++) begin : g_port_order
    localparam int unsigned RobIdxW = $clog2(RobDepthF);

    logic order_port;
    logic order_key;  // pipeline keys and data
    logic order_credit;
    logic order_entry;
    logic order_shadow;

    assign order_port = order_key && order_credit && order_entry && order_shadow;

    always_comb begin
      logic [RobDepthF-1:0][2:0] tokens;
      logic [3:0] credit;
      logic [CountW:0] ahead;
      order_key = 1'b1;
      order_credit = 1'b1;
      order_entry = 1'b1;
      order_shadow = 1'b1;
      credit = '0;

      // Pipeline tokens
      for (int i = 0; i < RobDepthF; i++) begin
        tokens[i] = '0;
      end
      if (u_rc.g_bank[0].u_bank.l1_valid_q && (32'(u_rc.g_bank[0].u_bank.l1_port_q) == p)) begin
        tokens[u_rc.g_bank[0].u_bank.l1_idx_q] += 1'b1;
        credit += 1'b1;
        order_key = order_key && (u_rc.g_bank[0].u_bank.l1_key_q == u_rc.g_port[p].u_ingress.key_q[u_rc.g_bank[0].u_bank.l1_idx_q]);
      end
      if (u_rc.g_bank[0].u_bank.l2_valid_q && (32'(u_rc.g_bank[0].u_bank.l2_port_q) == p)) begin
        tokens[u_rc.g_bank[0].u_bank.l2_idx_q] += 1'b1;
        credit += 1'b1;
        order_key = order_key && (u_rc.g_bank[0].u_bank.l2_key_q == u_rc.g_port[p].u_ingress.key_q[u_rc.g_bank[0].u_bank.l2_idx_q]);
      end
      if (u_rc.g_bank[0].u_bank.l3_valid_q && (32'(u_rc.g_bank[0].u_bank.l3_port_q) == p)) begin
        tokens[u_rc.g_bank[0].u_bank.l3_idx_q] += 1'b1;
        if (u_rc.g_bank[0].u_bank.l3_hit_q) begin
          credit += 1'b1;
          order_key = order_key && (TagW'(u_rc.g_bank[0].u_bank.g_data[0].u_data.g_array.mem_q[u_rc.g_bank[0].u_bank.l3_addr_q])
              == TagW'(u_rc.g_port[p].u_ingress.key_q[u_rc.g_bank[0].u_bank.l3_idx_q].x));
        end
      end
      if (u_rc.g_bank[0].u_bank.l4_valid_q && (32'(u_rc.g_bank[0].u_bank.l4_port_q) == p)) begin
        tokens[u_rc.g_bank[0].u_bank.l4_idx_q] += 1'b1;
        credit += 1'b1;
        order_key = order_key && (TagW'(u_rc.g_bank[0].u_bank.data_rdata)
            == TagW'(u_rc.g_port[p].u_ingress.key_q[u_rc.g_bank[0].u_bank.l4_idx_q].x));
      end
      for (int j = 0; j < 4; j++) begin
        if (32'((j + 4 - int'(u_rc.g_bank[0].u_bank.g_queue[p].u_queue.rd_ptr_q)) % 4)
            < 32'(u_rc.g_bank[0].u_bank.g_queue[p].u_queue.count_q)) begin
          tokens[u_rc.g_bank[0].u_bank.g_queue[p].u_queue.mem_q[j].idx] += 1'b1;
          credit += 1'b1;
          order_key = order_key && (TagW'(u_rc.g_bank[0].u_bank.g_queue[p].u_queue.mem_q[j].data)
              == TagW'(u_rc.g_port[p].u_ingress.key_q[u_rc.g_bank[0].u_bank.g_queue[p].u_queue.mem_q[j].idx].x));
        end
      end
      order_credit = order_credit && (credit == 4'(u_rc.g_bank[0].u_bank.credit_q[p]))
          && (u_rc.g_bank[0].u_bank.g_queue[p].u_queue.wr_ptr_q == 2'(u_rc.g_bank[0].u_bank.g_queue[p].u_queue.rd_ptr_q
              + u_rc.g_bank[0].u_bank.g_queue[p].u_queue.count_q));

      // Entry states, keys and data
      for (int i = 0; i < RobDepthF; i++) begin
        order_entry = order_entry
            && (tokens[i] == ((u_rc.g_port[p].u_ingress.state_q[i] == 3'd1) ? 3'd1 : 3'd0))
            && ((u_rc.g_port[p].u_ingress.state_q[i] == 3'd0) || (!u_rc.g_port[p].u_ingress.err_q[i]
                && (32'(u_rc.g_port[p].u_ingress.bank_q[i]) < NumLanesF)))
            && ((u_rc.g_port[p].u_ingress.state_q[i] != 3'd5)
                || (TagW'(u_rc.g_port[p].u_ingress.u_data.g_array.mem_q[i])
                    == TagW'(u_rc.g_port[p].u_ingress.key_q[i].x)))
            && ((u_rc.g_port[p].u_ingress.state_q[i] != 3'd2)
                || ((32'(u_rc.g_port[p].u_ingress.mshr_q[i]) < MshrsF)
                    && u_rc.g_bank[0].u_bank.mshr_valid_q[MshrSelW'(u_rc.g_port[p].u_ingress.mshr_q[i])]
                    && (u_rc.g_bank[0].u_bank.mshr_key_q[MshrSelW'(u_rc.g_port[p].u_ingress.mshr_q[i])]
                        == u_rc.g_port[p].u_ingress.key_q[i])));
      end

      // Shadow order: output queue, the move stage, then the reorder window
      for (int j = 0; j < 4; j++) begin
        if (32'(j) < 32'(u_rc.g_port[p].u_ingress.out_count)) begin
          order_shadow = order_shadow && !u_rc.g_port[p].u_ingress.u_out.mem_q[2'(u_rc.g_port[p].u_ingress.u_out.rd_ptr_q + 2'(j))].err
              && (TagW'(u_rc.g_port[p].u_ingress.u_out.mem_q[2'(u_rc.g_port[p].u_ingress.u_out.rd_ptr_q + 2'(j))].samples[0])
                  == shadow_q[p][j]);
        end
      end
      order_shadow = order_shadow && (u_rc.g_port[p].u_ingress.u_out.wr_ptr_q
          == 2'(u_rc.g_port[p].u_ingress.u_out.rd_ptr_q + u_rc.g_port[p].u_ingress.u_out.count_q));
      ahead = (CountW + 1)'(u_rc.g_port[p].u_ingress.out_count);
      if (u_rc.g_port[p].u_ingress.move_q) begin
        order_shadow = order_shadow && !u_rc.g_port[p].u_ingress.move_err_q
            && (TagW'(u_rc.g_port[p].u_ingress.move_bypass_q ? u_rc.g_port[p].u_ingress.bypass_data_q
                : u_rc.g_port[p].u_ingress.rd_data) == shadow_q[p][ahead]);
        ahead = ahead + 1'b1;
      end
      for (int k = 0; k < RobDepthF; k++) begin
        if (32'(k) < 32'(u_rc.g_port[p].u_ingress.count_q)) begin
          order_shadow = order_shadow && (TagW'(u_rc.g_port[p].u_ingress.key_q[RobIdxW'(u_rc.g_port[p].u_ingress.head_q + RobIdxW'(k))].x)
              == shadow_q[p][ahead + (CountW + 1)'(k)]);
        end
      end
    end

    h_order_port :
    assert property (@(posedge clk_i) !rst_ni || order_port);
  end

  h_order_lines :
  assert property (@(posedge clk_i) !rst_ni || order_bank_lines);
  h_order_tags :
  assert property (@(posedge clk_i) !rst_ni || order_bank_tags);
  h_order_mshr :
  assert property (@(posedge clk_i) !rst_ni || order_bank_mshr);
  h_order_inst :
  assert property (@(posedge clk_i) !rst_ni || order_bank_inst);

`ifdef FORMAL
  // RESET IN THE FIRST CLOCK ONLY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);
  m_req_held :
  assume property (@(posedge clk_i) !rst_ni || env_req_held);
  m_rsp_taken :
  assume property (@(posedge clk_i) !rst_ni || env_rsp_taken);
  m_miss_taken :
  assume property (@(posedge clk_i) !rst_ni || env_miss_taken);
  m_fill_open :
  assume property (@(posedge clk_i) !rst_ni || env_fill_open);
  m_fill_time :
  assume property (@(posedge clk_i) !rst_ni || env_fill_time);

  // PROPERTIES
  p_rsp_in_order :
  assert property (@(posedge clk_i) !rst_ni || prop_rsp_in_order);
  p_port_limit :
  assert property (@(posedge clk_i) !rst_ni || prop_port_limit);
  p_progress :
  assert property (@(posedge clk_i) !rst_ni || prop_progress);

  // HELPER INVARIANTS
  // Facts about the reorder buffers that k-induction cannot learn from the
  // properties alone: pointers against the count, free entries outside the
  // window, and the in-flight count against the shadow count.
  for (genvar p = 0; p < NumPortsF; p++) begin : g_port_inv
    localparam int unsigned RobIdxW = $clog2(RobDepthF);

    logic [RobDepthF-1:0] in_window;
    logic [RobDepthF-1:0] entry_ok;

    always_comb begin
      for (int i = 0; i < RobDepthF; i++) begin
        logic [RobIdxW-1:0] offset;
        offset = RobIdxW'(i) - u_rc.g_port[p].u_ingress.head_q;
        in_window[i] = ({1'b0, offset} < u_rc.g_port[p].u_ingress.count_q);
        entry_ok[i] = (u_rc.g_port[p].u_ingress.state_q[i] <= 3'd5)
            && ((u_rc.g_port[p].u_ingress.state_q[i] == 3'd0) == !in_window[i]);
      end
    end

    h_in_flight :
    assert property (@(posedge clk_i) !rst_ni
        || (32'(count_q[p]) == 32'(u_rc.g_port[p].u_ingress.in_flight)));
    h_rob_count :
    assert property (@(posedge clk_i) !rst_ni
        || (32'(u_rc.g_port[p].u_ingress.count_q) <= RobDepthF));
    h_rob_tail :
    assert property (@(posedge clk_i) !rst_ni || (u_rc.g_port[p].u_ingress.tail_q
        == RobIdxW'(u_rc.g_port[p].u_ingress.head_q + u_rc.g_port[p].u_ingress.count_q)));
    h_rob_entries :
    assert property (@(posedge clk_i) !rst_ni || (entry_ok == '1));
    h_out_room :
    assert property (@(posedge clk_i) !rst_ni
        || (32'(u_rc.g_port[p].u_ingress.out_count) + 32'(u_rc.g_port[p].u_ingress.move_q) <= 4));
  end

  // COVER
  c_hit_answered :
  cover property (@(posedge clk_i) rst_ni && answer[0] && answer[NumPortsF-1] && (count_q[0] == 2'd2));
  c_park :
  cover property (@(posedge clk_i) rst_ni && (u_rc.g_bank[0].u_bank.l3_kind_q == 2'd2) &&
                  u_rc.g_bank[0].u_bank.l3_valid_q);
  c_retry :
  cover property (@(posedge clk_i) rst_ni && (u_rc.g_bank[0].u_bank.l3_kind_q == 2'd3) &&
                  u_rc.g_bank[0].u_bank.l3_valid_q);
`else
  // CONCURRENT FORMS FOR SIMULATION
  // Assumptions are checked as assertions here, so a testbench that breaks
  // the environment rules fails.
  for (genvar p = 0; p < NumPortsF; p++) begin : g_port_sva
    m_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
        req_tag_i[p]
    ));
    m_rsp_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_due_o[p] |-> rsp_ready_i[p]);
    a_rsp_after_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) answer[p] |-> count_q[p] != '0);
    a_rsp_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer[p] |-> !rsp[p].err && TagW'(rsp[p].samples[0]) == shadow_q[p][0]);
    a_port_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[p] && !answer[p] |-> count_q[p] < CountW'(RobDepthF));
    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] != '0 |-> head_age_q[p] < AgeW'(Progress));
  end
  for (genvar l = 0; l < NumLanesF; l++) begin : g_lane_sva
    m_miss_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) miss_due_o[l] |-> miss_ready_i[l]);
    m_fill_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_valid_i[l] |-> open_q[l][fill_id_i[l]]);
    m_fill_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_due_o[l] != '0 |-> fill_valid_i[l] && fill_due_o[l][fill_id_i[l]]);
  end
`endif

endmodule
