// Bank allocator and power manager.
module pdl_pwr
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type take_req_t = pdl_take_req_t,
    parameter type take_rsp_t = pdl_take_rsp_t,
    parameter int unsigned SlotCount = NumSlots,  // fewer only for formal runs
    localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    // Only the row and table sizes, the depth and the error flag are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pdl_geom_t        geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [15:0] wake_latency_i,
    input  logic      [ 8:0] fill_rate_i,
    output logic      [15:0] wake_threshold_o,
    output logic             cfg_err_o,

    // Picture table
    input logic [SlotCount-1:0] slot_alloc_i,
    input logic [SlotCount-1:0] slot_complete_i,
    input logic                 alloc_valid_i,
    input logic [    SlotW-1:0] alloc_slot_i,

    // Page takes
    input  logic      take_valid_i,
    output logic      take_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  take_req_t take_req_i,        // context not used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      take_rsp_valid_o,
    output take_rsp_t take_rsp_o,

    // Release
    input  logic             release_valid_i,
    input  logic [SlotW-1:0] release_slot_i,
    output logic             release_done_o,

    // Banks
    input  logic [Cfg.NumBanks-1:0] bank_idle_i,
    output logic [Cfg.NumBanks-1:0] pwr_req_o,
    input  logic [Cfg.NumBanks-1:0] pwr_ack_i,
    output logic [Cfg.NumBanks-1:0] bank_on_o,

    // Chains
    output logic [SlotCount-1:0][ChainLen-1:0][BankW-1:0] chain_bank_o,
    output logic [SlotCount-1:0][    ChainW:0]            chain_len_o,
    output logic [SlotCount-1:0][  ChainW-1:0]            chain_cur_o,
    output logic [SlotCount-1:0][     PageW:0]            next_page_o,

    // Events
    output logic                  late_wake_o,
    output logic                  pool_empty_o,
    output logic [BankCountW-1:0] banks_powered_o
);

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned BankPages = bank_pages(Cfg);
  localparam int unsigned PageCountW = $clog2(BankPages + 1);
  localparam int unsigned LenW = ChainW + 1;
  localparam int unsigned TakeDepth = 2;
  localparam logic [PageCountW-1:0] FullPage = PageCountW'(BankPages);
  localparam logic [LenW-1:0] MaxLen = LenW'(ChainLen);

  typedef logic [ChainLen-1:0][BankW-1:0] chain_t;

  typedef enum logic [1:0] {
    RelIdle  = 2'd0,
    RelDrain = 2'd1,
    RelOff   = 2'd2
  } rel_state_e;

  // SLOT STATE
  chain_t     [ SlotCount-1:0]                 chain_q;
  logic       [ SlotCount-1:0][      LenW-1:0] len_q;
  logic       [ SlotCount-1:0][    ChainW-1:0] cur_q;
  logic       [ SlotCount-1:0][PageCountW-1:0] page_q;  // next free page of the current bank
  logic       [ SlotCount-1:0]                 need_first_q;

  // BANK HANDSHAKES
  logic       [  NumBanks-1:0]                 bank_take;
  logic       [  NumBanks-1:0]                 bank_down;
  logic       [  NumBanks-1:0]                 bank_return;
  logic       [  NumBanks-1:0]                 bank_req;
  logic       [  NumBanks-1:0]                 bank_awake;
  logic       [  NumBanks-1:0]                 bank_free;
  logic       [  NumBanks-1:0]                 bank_off;

  // THRESHOLD AND CHAIN BOUND
  logic       [PageCountW-1:0]                 prefetch_page;
  logic       [      LenW-1:0]                 chain_limit;

  // TAKE QUEUE
  logic                                        take_full;
  logic                                        take_empty;
  logic                                        take_pop;
  logic       [     SlotW-1:0]                 head_slot;
  logic                                        head_valid;

  // HEAD DECODE
  chain_t                                      head_chain;
  logic                                        head_alloc;
  logic       [      LenW-1:0]                 head_len;
  logic       [    ChainW-1:0]                 head_cur;
  logic       [    ChainW-1:0]                 head_next;
  logic       [PageCountW-1:0]                 head_page;
  logic                                        head_full;
  logic                                        head_has_next;
  logic                                        head_placed;
  logic       [     BankW-1:0]                 head_bank;
  logic                                        head_awake;
  logic                                        take_cancel;
  logic                                        take_grant;
  logic                                        stall_late;
  logic                                        stall_pool;

  // POOL PICK
  logic                                        pool_any;
  logic       [     BankW-1:0]                 pick_bank;
  logic       [ SlotCount-1:0]                 first_req;
  logic       [ SlotCount-1:0]                 grow_req;
  logic                                        first_any;
  logic                                        grow_any;
  logic       [     SlotW-1:0]                 first_slot;
  logic       [     SlotW-1:0]                 grow_slot;
  logic                                        pick_first;
  logic                                        pick_grow;

  // UNUSED BANK POWER-DOWN
  logic       [ SlotCount-1:0]                 unused_cand;
  logic                                        unused_any;
  logic       [     SlotW-1:0]                 unused_pick;
  logic                                        unused_busy_q;
  logic       [     SlotW-1:0]                 unused_slot_q;
  logic       [     BankW-1:0]                 unused_bank_q;
  logic                                        unused_return;

  // RELEASE
  rel_state_e                                  rel_state_q;
  logic       [     SlotW-1:0]                 rel_slot_q;
  logic                                        rel_accept;
  logic                                        rel_done;
  logic                                        release_done_q;
  logic       [  NumBanks-1:0]                 rel_mask;
  logic                                        rel_idle;
  logic                                        rel_off;

  // EVENTS
  logic                                        late_prev_q;
  logic                                        pool_prev_q;
  logic                                        late_wake_q;
  logic                                        pool_empty_q;
  logic       [BankCountW-1:0]                 banks_powered_q;
  logic                                        rsp_valid_q;
  take_rsp_t                                   rsp_q;

  // THRESHOLD PIPELINE
  pdl_pwr_thresh #(
      .Cfg(Cfg)
  ) u_thresh (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wake_latency_i (wake_latency_i),
      .fill_rate_i    (fill_rate_i),
      .table_pages_i  (geom_i.table_pages),
      .bd10_i         (geom_i.bd10),
      .row_words_i    (geom_i.row_words),
      .height_ctus_i  (geom_i.height_ctus),
      .geom_err_i     (geom_i.err),
      .threshold_o    (wake_threshold_o),
      .prefetch_page_o(prefetch_page),
      .chain_limit_o  (chain_limit),
      .cfg_err_o      (cfg_err_o)
  );

  // BANK HANDSHAKES
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    pdl_pwr_bank u_bank (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (bank_take[b]),
        .down_i  (bank_down[b]),
        .return_i(bank_return[b]),
        .idle_i  (bank_idle_i[b]),
        .ack_i   (pwr_ack_i[b]),
        .req_o   (bank_req[b]),
        .awake_o (bank_awake[b]),
        .on_o    (bank_on_o[b]),
        .free_o  (bank_free[b]),
        .off_o   (bank_off[b])
    );
  end

  assign pwr_req_o = bank_req;

  // TAKE QUEUE
  // The context does not change the page choice, so only the slot is queued.
  // The fill level is not needed because ready follows the full flag.
  /* verilator lint_off PINCONNECTEMPTY */
  pdl_fifo #(
      .Depth (TakeDepth),
      .data_t(logic [SlotW-1:0])
  ) u_take_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take_valid_i && take_ready_o),
      .data_i (take_req_i.slot),
      .full_o (take_full),
      .pop_i  (take_pop),
      .data_o (head_slot),
      .empty_o(take_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign take_ready_o = !take_full;
  assign head_valid = !take_empty;

  // HEAD DECODE
  assign head_chain = chain_q[head_slot];
  assign head_alloc = slot_alloc_i[head_slot];
  assign head_len = len_q[head_slot];
  assign head_cur = cur_q[head_slot];
  assign head_next = head_cur + 1'b1;
  assign head_page = page_q[head_slot];
  assign head_full = (head_page == FullPage);
  assign head_has_next = (head_len > LenW'(head_cur) + 1'b1) &&
      !(unused_busy_q && (unused_slot_q == head_slot));
  assign head_placed = (head_len != '0) && (!head_full || head_has_next);
  assign head_bank = head_full ? head_chain[head_next] : head_chain[head_cur];
  assign head_awake = bank_awake[head_bank];

  assign take_cancel = head_valid && !head_alloc;
  assign take_grant = head_valid && head_alloc && head_placed && head_awake;
  assign stall_late = head_valid && head_alloc && head_placed && !head_awake;
  assign stall_pool = head_valid && head_alloc && !head_placed &&
      (!pool_any || (head_len >= chain_limit));
  assign take_pop = take_cancel || take_grant;

  // POOL PICK
  always_comb begin
    pick_bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_free[b]) begin
        pick_bank = BankW'(b);
      end
    end
  end

  assign pool_any = |bank_free;

  always_comb begin
    for (int s = 0; s < SlotCount; s++) begin
      first_req[s] = need_first_q[s] || (alloc_valid_i && (alloc_slot_i == SlotW'(s)));
      grow_req[s] = slot_alloc_i[s] && (len_q[s] != '0) && (len_q[s] == LenW'(cur_q[s]) + 1'b1) &&
          (len_q[s] < chain_limit) && !(unused_busy_q && (unused_slot_q == SlotW'(s))) &&
          (((page_q[s] >= prefetch_page) && !slot_complete_i[s]) ||
           (head_valid && (head_slot == SlotW'(s)) && (page_q[s] == FullPage)));
    end
  end

  always_comb begin
    first_slot = '0;
    grow_slot  = '0;
    for (int s = SlotCount - 1; s >= 0; s--) begin
      if (first_req[s]) begin
        first_slot = SlotW'(s);
      end
      if (grow_req[s]) begin
        grow_slot = SlotW'(s);
      end
    end
  end

  assign first_any  = |first_req;
  assign grow_any   = |grow_req;
  assign pick_first = pool_any && first_any;
  assign pick_grow  = pool_any && !first_any && grow_any;

  always_comb begin
    bank_take = '0;
    if (pick_first || pick_grow) begin
      bank_take[pick_bank] = 1'b1;
    end
  end

  // UNUSED BANK POWER-DOWN
  // A completed picture gives back its prefetched bank, one slot at a time.
  // The head take of the slot blocks the start, because in the same clock it
  // could move the chain onto that bank.
  always_comb begin
    unused_pick = '0;
    for (int s = SlotCount - 1; s >= 0; s--) begin
      unused_cand[s] = slot_complete_i[s] && slot_alloc_i[s] &&
          (len_q[s] > LenW'(cur_q[s]) + 1'b1) && !(head_valid && (head_slot == SlotW'(s))) &&
          !((rel_state_q != RelIdle) && (rel_slot_q == SlotW'(s)));
      if (unused_cand[s]) begin
        unused_pick = SlotW'(s);
      end
    end
  end

  assign unused_any    = |unused_cand;
  assign unused_return = unused_busy_q && bank_off[unused_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_busy_q <= 1'b0;
      unused_slot_q <= '0;
      unused_bank_q <= '0;
    end else begin
      if (!unused_busy_q) begin
        if (unused_any) begin
          unused_busy_q <= 1'b1;
          unused_slot_q <= unused_pick;
          unused_bank_q <= chain_q[unused_pick][cur_q[unused_pick]+1'b1];
        end
      end else if (unused_return || (rel_done && (rel_slot_q == unused_slot_q))) begin
        unused_busy_q <= 1'b0;
      end
    end
  end

  // RELEASE
  always_comb begin
    rel_mask = '0;
    for (int i = 0; i < ChainLen; i++) begin
      if (LenW'(i) < len_q[rel_slot_q]) begin
        rel_mask[chain_q[rel_slot_q][i]] = 1'b1;
      end
    end
  end

  assign rel_idle = &(~rel_mask | bank_idle_i);
  assign rel_off = &(~rel_mask | bank_off);
  // A release held until its done pulse must not start again in the done clock.
  assign rel_accept = (rel_state_q == RelIdle) && release_valid_i &&
      !(release_done_q && (release_slot_i == rel_slot_q));
  assign rel_done = (rel_state_q == RelOff) && rel_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_state_q    <= RelIdle;
      rel_slot_q     <= '0;
      release_done_q <= 1'b0;
    end else begin
      release_done_q <= rel_done;
      unique case (rel_state_q)
        RelIdle: begin
          if (rel_accept) begin
            rel_state_q <= RelDrain;
            rel_slot_q  <= release_slot_i;
          end
        end
        RelDrain: begin
          if (rel_idle) begin
            rel_state_q <= RelOff;
          end
        end
        RelOff: begin
          if (rel_off) begin
            rel_state_q <= RelIdle;
          end
        end
        default: rel_state_q <= RelIdle;
      endcase
    end
  end

  assign release_done_o = release_done_q;

  // BANK DOWN AND RETURN
  always_comb begin
    bank_down   = '0;
    bank_return = '0;
    if (rel_state_q == RelOff) begin
      bank_down = rel_mask;
    end
    if (rel_done) begin
      bank_return = rel_mask;
    end
    if (unused_busy_q) begin
      bank_down[unused_bank_q] = 1'b1;
    end
    if (unused_return) begin
      bank_return[unused_bank_q] = 1'b1;
    end
  end

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q      <= '0;
      len_q        <= '0;
      cur_q        <= '0;
      page_q       <= '0;
      need_first_q <= '0;
    end else begin
      for (int s = 0; s < SlotCount; s++) begin
        if (rel_done && (rel_slot_q == SlotW'(s))) begin
          chain_q[s] <= '0;
          len_q[s]   <= '0;
          cur_q[s]   <= '0;
          page_q[s]  <= '0;
        end else begin
          if (take_grant && (head_slot == SlotW'(s))) begin
            if (head_full) begin
              cur_q[s]  <= head_next;
              page_q[s] <= PageCountW'(1);
            end else begin
              page_q[s] <= page_q[s] + 1'b1;
            end
          end

          if (pick_first && (first_slot == SlotW'(s))) begin
            chain_q[s][0] <= pick_bank;
            len_q[s]      <= LenW'(1);
            cur_q[s]      <= '0;
            page_q[s]     <= PageCountW'(geom_i.table_pages);
          end else if (pick_grow && (grow_slot == SlotW'(s))) begin
            chain_q[s][len_q[s][ChainW-1:0]] <= pick_bank;
            len_q[s] <= len_q[s] + 1'b1;
          end else if (unused_return && (unused_slot_q == SlotW'(s))) begin
            len_q[s] <= LenW'(cur_q[s]) + 1'b1;
          end
        end

        if (rel_accept && (release_slot_i == SlotW'(s))) begin
          need_first_q[s] <= 1'b0;
        end else if (pick_first && (first_slot == SlotW'(s))) begin
          need_first_q[s] <= 1'b0;
        end else if (first_req[s]) begin
          need_first_q[s] <= 1'b1;
        end
      end
    end
  end

  // RESPONSES AND EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q     <= 1'b0;
      rsp_q           <= '0;
      late_prev_q     <= 1'b0;
      pool_prev_q     <= 1'b0;
      late_wake_q     <= 1'b0;
      pool_empty_q    <= 1'b0;
      banks_powered_q <= '0;
    end else begin
      rsp_valid_q <= take_pop;
      if (take_pop) begin
        rsp_q        <= '0;
        rsp_q.cancel <= take_cancel;
        if (take_grant) begin
          rsp_q.chain <= head_full ? head_next : head_cur;
          rsp_q.bank  <= head_bank;
          rsp_q.page  <= head_full ? '0 : PageW'(head_page);
        end
      end

      late_prev_q     <= stall_late;
      pool_prev_q     <= stall_pool;
      late_wake_q     <= stall_late && !late_prev_q;
      pool_empty_q    <= stall_pool && !pool_prev_q;
      banks_powered_q <= BankCountW'($countones(bank_req));
    end
  end

  assign take_rsp_valid_o = rsp_valid_q;
  assign take_rsp_o       = rsp_q;
  assign late_wake_o      = late_wake_q;
  assign pool_empty_o     = pool_empty_q;
  assign banks_powered_o  = banks_powered_q;

  // CHAIN OUTPUTS
  always_comb begin
    for (int s = 0; s < SlotCount; s++) begin
      chain_bank_o[s] = chain_q[s];
      chain_len_o[s]  = len_q[s];
      chain_cur_o[s]  = cur_q[s];
      next_page_o[s]  = (PageW + 1)'(page_q[s]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned OutstandingW = 8;

  logic [NumBanks-1:0] live_bank;
  logic [NumBanks-1:0] chain_member;
  logic [NumBanks-1:0] chain_twice;
  logic [OutstandingW-1:0] outstanding_q;

  // Banks named by a chain, twice over, and with pages of an allocated slot
  always_comb begin
    live_bank    = '0;
    chain_member = '0;
    chain_twice  = '0;
    for (int s = 0; s < SlotCount; s++) begin
      for (int i = 0; i < ChainLen; i++) begin
        if (LenW'(i) < len_q[s]) begin
          if (chain_member[chain_q[s][i]]) begin
            chain_twice[chain_q[s][i]] = 1'b1;
          end
          chain_member[chain_q[s][i]] = 1'b1;
          if (slot_alloc_i[s] && (ChainW'(i) <= cur_q[s])) begin
            live_bank[chain_q[s][i]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(take_valid_i && take_ready_o) -
          OutstandingW'(take_rsp_valid_o);
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    a_gating_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        pwr_req_o[b]
    ) |-> $past(
        !live_bank[b] && bank_idle_i[b]
    ));
    a_chain_bank_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) chain_member[b] |-> !bank_free[b]);
    a_pool_bank_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_free[b] |-> !pwr_req_o[b] && !pwr_ack_i[b]);
  end

  a_one_chain_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_twice == '0);
  a_rsp_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_rsp_valid_o |-> outstanding_q != '0);
  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingW'(TakeDepth));
  a_alloc_empty_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> (len_q[alloc_slot_i] == '0) && !need_first_q[alloc_slot_i]);
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i && (rel_state_q != RelIdle) |-> release_slot_i == rel_slot_q);
  a_chain_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_q[head_slot] <= MaxLen);
  a_page_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_page <= FullPage);
  a_chain_limit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_limit <= MaxLen);
  // The chain bound of the geometry covers every take, so no take waits for a ninth bank.
  a_take_within_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && head_alloc && head_full |-> LenW'(head_cur) + 1'b1 < chain_limit);
`endif

endmodule
