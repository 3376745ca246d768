// Bit-granular packer shared by all write contexts.
module pdl_pack
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type cblk_t = pdl_cblk_t,
    parameter type take_req_t = pdl_take_req_t,
    parameter type take_rsp_t = pdl_take_rsp_t,
    parameter type bwr_t = pdl_bwr_t
) (
    input logic clk_i,
    // Waived because the assertions' disable clause samples the reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input pdl_geom_t                                         geom_i,
    input logic      [NumSlots-1:0]                          slot_alloc_i,
    input logic      [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank_i,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  cblk_t in_blk_i,

    output logic      take_valid_o,
    input  logic      take_ready_i,
    output take_req_t take_req_o,
    input  logic      take_rsp_valid_i,
    input  take_rsp_t take_rsp_i,

    output logic [1:0] wr_valid_o,
    input  logic       wr_ready_i,
    output bwr_t [1:0] wr_o,

    input  logic [Cfg.NumCtx-1:0] ctx_wr_pending_i,
    output logic [Cfg.NumCtx-1:0] commit_pending_o,

    output logic             commit_valid_o,
    output logic [SlotW-1:0] commit_slot_o,
    output logic [ RowW-1:0] commit_row_o,

    output logic [SlotW-1:0] row_query_slot_o,
    output logic [ RowW-1:0] row_query_row_o,
    input  logic             row_query_committed_i,

    output logic     err_valid_o,
    output pdl_err_t err_o,

    output logic [NumSlots-1:0] slot_idle_o
);

  localparam int unsigned NumCtx = Cfg.NumCtx;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned OffW = $clog2(WordBits);
  localparam int unsigned WordIdxW = $clog2(PageWords);
  localparam int unsigned PageOffW = $clog2(PageBits);
  localparam int unsigned BankPageW = $clog2(bank_pages(Cfg));
  localparam int unsigned BankOffW = bank_offset_bits(Cfg);
  localparam int unsigned ShiftW = 3 * WordBits;
  localparam int unsigned TakeDepth = 4;
  localparam int unsigned TakeCountW = $clog2(TakeDepth + 1);
  localparam int unsigned OutDepth = Cfg.PackOutDepth;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned MaxPush = 3;
  localparam int unsigned PushCountW = $clog2(MaxPush + 1);
  localparam int unsigned RFieldsW = GroupBlocks * RW;

  typedef struct packed {
    logic                     commit;
    logic [CtxW-1:0]          ctx;
    logic [SlotW-1:0]         slot;
    logic                     row_start;
    logic [RowW-1:0]          row;
    logic [4:0]               blk;        // index within the group
    logic [RW-1:0]            r;
    logic [BlkSizeW-1:0]      size;
    logic [MaxBlockBits-1:0]  bits;
    logic                     take;
    logic                     split;      // block ends in the next page
    logic [PageOffW-1:0]      start_off;  // start in the open page
    logic [PageOffW-1:0]      end_off;    // end in the new page of a split block
    logic [OffW-1:0]          word_off;   // residue bits before the block
    logic [1:0]               words;      // words completed
    logic [1:0]               word_new;   // completed word lies in the new page
    logic [1:0][WordIdxW-1:0] word_idx;
    logic                     pad;        // commit flushes a partial word
  } step_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    bwr_t             wr;
  } out_entry_t;

  // SEQUENCER
  logic step_valid;
  logic step_ready;
  step_t step;
  logic [NumSlots-1:0] seq_busy;

  pdl_pack_seq #(
      .Cfg   (Cfg),
      .cblk_t(cblk_t),
      .step_t(step_t)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .geom_i               (geom_i),
      .slot_alloc_i         (slot_alloc_i),
      .in_valid_i           (in_valid_i),
      .in_ready_o           (in_ready_o),
      .in_blk_i             (in_blk_i),
      .row_query_slot_o     (row_query_slot_o),
      .row_query_row_o      (row_query_row_o),
      .row_query_committed_i(row_query_committed_i),
      .report_valid_i       (commit_valid_o),
      .report_slot_i        (commit_slot_o),
      .report_row_i         (commit_row_o),
      .step_valid_o         (step_valid),
      .step_ready_i         (step_ready),
      .step_o               (step),
      .err_valid_o          (err_valid_o),
      .err_o                (err_o),
      .slot_busy_o          (seq_busy)
  );

  // PIPELINE STATE
  logic                                 v1_q;
  step_t                                s1_q;
  logic                                 take_done1_q;
  logic                                 v2_q;
  step_t                                s2_q;
  logic                                 took2_q;
  logic                                 ghost2_q;
  logic  [    ShiftW-1:0]               shift2_q;
  logic  [TableWordW-1:0]               row_base2_q;
  logic                                 v3_q;
  step_t                                s3_q;
  logic                                 took3_q;
  logic                                 ghost3_q;
  logic  [    ShiftW-1:0]               shift3_q;
  logic  [TableWordW-1:0]               row_base3_q;
  logic                                 v4_q;
  // The block bits are spent by stage 3 and are trimmed in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                                s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 took4_q;
  logic                                 ghost4_q;
  logic  [           1:0][WordBits-1:0] data4_q;
  logic  [TableWordW-1:0]               row_base4_q;

  logic                                 free1;
  logic                                 free2;
  logic                                 free3;
  logic                                 free4;
  logic                                 adv1;
  logic                                 adv2;
  logic                                 adv3;
  logic                                 adv4;

  assign step_ready = free1;

  // STAGE 1: PAGE TAKE AND COARSE SHIFT
  logic                  kill1;
  logic                  take_hs;
  logic                  took1;
  logic                  drop1;
  logic [TakeCountW-1:0] takes_out_q;
  logic                  rsp_pop;
  logic [    ShiftW-1:0] shift1;
  logic [TableWordW-1:0] row_base1;

  assign kill1 = !slot_alloc_i[s1_q.slot];
  assign take_valid_o = v1_q && s1_q.take && !take_done1_q && !kill1 &&
      (takes_out_q < TakeCountW'(TakeDepth));
  assign take_req_o = '{slot: s1_q.slot, ctx: s1_q.ctx};
  assign take_hs = take_valid_o && take_ready_i;
  assign took1 = s1_q.take && (take_done1_q || take_hs);
  assign drop1 = v1_q && kill1 && !took1;
  assign adv1 = v1_q && !drop1 && (!s1_q.take || took1) && free2;
  assign free1 = !v1_q || drop1 || adv1;

  assign shift1 = ShiftW'(s1_q.bits) << {s1_q.word_off[OffW-1:4], 4'b0000};
  assign row_base1 = TableWordW'(s1_q.row * geom_i.row_words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q         <= 1'b0;
      take_done1_q <= 1'b0;
    end else begin
      if (free1) begin
        v1_q         <= step_valid;
        take_done1_q <= 1'b0;
      end else if (take_hs) begin
        take_done1_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (free1 && step_valid) begin
      s1_q <= step;
    end
  end

  // Takes issued and not yet consumed; the response queue never overflows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes_out_q <= '0;
    end else begin
      takes_out_q <= takes_out_q + TakeCountW'(take_hs) - TakeCountW'(rsp_pop);
    end
  end

  // STAGE 2: FINE SHIFT
  logic kill2;
  logic drop2;

  assign kill2 = ghost2_q || !slot_alloc_i[s2_q.slot];
  assign drop2 = v2_q && kill2 && !took2_q;
  assign adv2  = v2_q && !drop2 && free3;
  assign free2 = !v2_q || drop2 || adv2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (free2) begin
      v2_q <= adv1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free2 && adv1) begin
      s2_q        <= s1_q;
      took2_q     <= took1;
      ghost2_q    <= kill1;
      shift2_q    <= shift1;
      row_base2_q <= row_base1;
    end
  end

  // STAGE 3: RESIDUE MERGE
  logic [  NumCtx-1:0][WordBits-1:0] residue_q;
  logic [ CtxIdxW-1:0]               ctx3;
  logic                              kill3;
  logic                              drop3;
  logic [  ShiftW-1:0]               aligned3;
  logic [  ShiftW-1:0]               merged3;
  logic [WordBits-1:0]               residue_base3;
  logic [WordBits-1:0]               residue_next3;
  logic [         1:0][WordBits-1:0] data3;

  assign ctx3 = CtxIdxW'(s3_q.ctx);
  assign kill3 = ghost3_q || !slot_alloc_i[s3_q.slot];
  assign drop3 = v3_q && kill3 && !took3_q;
  assign adv3 = v3_q && !drop3 && free4;
  assign free3 = !v3_q || drop3 || adv3;

  // An empty residue (offset 0) is ignored, so a cleared context needs no residue reset.
  assign aligned3 = shift3_q;
  assign residue_base3 = (s3_q.word_off == '0) ? '0 : residue_q[ctx3];
  assign merged3 = aligned3 | ShiftW'(residue_base3);

  always_comb begin
    if (s3_q.commit) begin
      data3[0] = residue_base3;
      data3[1] = '0;
      residue_next3 = '0;
    end else begin
      data3[0] = merged3[0+:WordBits];
      data3[1] = merged3[WordBits+:WordBits];
      residue_next3 = merged3[32'(s3_q.words)*WordBits+:WordBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q      <= 1'b0;
      residue_q <= '0;
    end else begin
      if (free3) begin
        v3_q <= adv2;
      end
      if (adv3 && !kill3) begin
        residue_q[ctx3] <= residue_next3;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (free3 && adv2) begin
      s3_q        <= s2_q;
      took3_q     <= took2_q;
      ghost3_q    <= kill2;
      shift3_q    <= shift2_q << s2_q.word_off[3:0];
      row_base3_q <= row_base2_q;
    end
  end

  // STAGE 4: PAGE RESOLUTION AND WRITES
  logic                                        rsp_empty;
  logic                                        rsp_full;
  logic       [TakeCountW-1:0]                 rsp_count;
  take_rsp_t                                   rsp;
  logic       [   CtxIdxW-1:0]                 ctx4;
  logic                                        cancel4;
  logic                                        kill4;
  logic                                        live4;
  logic                                        stall4;
  logic       [ OutCountW-1:0]                 out_free;
  logic       [PushCountW-1:0]                 push_count;
  out_entry_t [   MaxPush-1:0]                 push;

  logic       [    NumCtx-1:0]                 page_valid_q;
  logic       [    NumCtx-1:0][     SlotW-1:0] page_slot_q;
  logic       [    NumCtx-1:0][    ChainW-1:0] page_chain_q;
  logic       [    NumCtx-1:0][     BankW-1:0] page_bank_q;
  logic       [    NumCtx-1:0][ BankPageW-1:0] page_num_q;
  logic       [    NumCtx-1:0][  BitAddrW-1:0] group_start_q;
  logic       [    NumCtx-1:0][  RFieldsW-1:0] group_r_q;
  logic       [    NumCtx-1:0][TableWordW-1:0] table_idx_q;
  logic       [    NumCtx-1:0][  BitAddrW-1:0] last_end_q;
  logic       [    NumCtx-1:0]                 commit_wait_q;
  logic       [    NumCtx-1:0][     SlotW-1:0] commit_slot_q;
  logic       [    NumCtx-1:0][      RowW-1:0] commit_row_q;

  pdl_fifo #(
      .Depth (TakeDepth),
      .data_t(take_rsp_t)
  ) u_take_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take_rsp_valid_i),
      .data_i (take_rsp_i),
      .full_o (rsp_full),
      .pop_i  (rsp_pop),
      .data_o (rsp),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  assign ctx4 = CtxIdxW'(s4_q.ctx);
  assign cancel4 = took4_q && rsp.cancel;
  assign kill4 = ghost4_q || !slot_alloc_i[s4_q.slot] || cancel4;
  assign live4 = v4_q && !kill4;

  // Write address fields
  logic [   ChainW-1:0] old_chain;
  logic [    BankW-1:0] old_bank;
  logic [BankPageW-1:0] old_page;
  logic [    BankW-1:0] new_bank;
  logic [BankPageW-1:0] new_page;
  logic [    BankW-1:0] table_bank;
  logic [ BitAddrW-1:0] start_addr;
  logic [ BitAddrW-1:0] end_addr;
  logic [ RFieldsW-1:0] group_r;
  logic [ BitAddrW-1:0] group_start;
  logic                 group_last;

  function automatic logic [BitAddrW-1:0] chain_addr(input logic [ChainW-1:0] chain,
                                                     input logic [BankPageW-1:0] page,
                                                     input logic [PageOffW-1:0] offset);
    return (BitAddrW'(chain) << BankOffW) | (BitAddrW'(page) << PageOffW) | BitAddrW'(offset);
  endfunction

  function automatic logic [WordAddrW-1:0] word_addr(input logic [BankPageW-1:0] page,
                                                     input logic [WordIdxW-1:0] index);
    return WordAddrW'({page, index});
  endfunction

  assign old_chain = page_chain_q[ctx4];
  assign old_bank = page_bank_q[ctx4];
  assign old_page = page_num_q[ctx4];
  assign new_bank = rsp.bank;
  assign new_page = BankPageW'(rsp.page);
  assign table_bank = chain_bank_i[s4_q.slot][0];
  assign start_addr = (took4_q && !s4_q.split) ? chain_addr(
      rsp.chain, new_page, '0
  ) : chain_addr(
      old_chain, old_page, s4_q.start_off
  );
  // A split block ends in its new page, which need not follow the old page logically.
  assign end_addr = (took4_q && s4_q.split) ? chain_addr(
      rsp.chain, new_page, s4_q.end_off
  ) : start_addr + BitAddrW'(s4_q.size);
  assign group_last = (s4_q.blk == 5'(GroupBlocks - 1));
  assign group_start = (s4_q.blk == '0) ? start_addr : group_start_q[ctx4];

  always_comb begin
    group_r = (s4_q.blk == '0) ? '0 : group_r_q[ctx4];
    group_r[32'(s4_q.blk)*RW+:RW] = s4_q.r;
  end

  always_comb begin
    push_count = '0;
    push = '0;
    for (int k = 0; k < MaxPush; k++) begin
      push[k].slot   = s4_q.slot;
      push[k].wr.ctx = s4_q.ctx;
    end
    if (s4_q.commit) begin
      if (s4_q.pad) begin
        push[0].wr.bank = old_bank;
        push[0].wr.addr = word_addr(old_page, s4_q.word_idx[0]);
        push[0].wr.data = data4_q[0];
        push_count = PushCountW'(1);
      end
      push[push_count].wr.bank = table_bank;
      push[push_count].wr.addr = WordAddrW'(table_idx_q[ctx4]);
      push[push_count].wr.data = WordBits'(last_end_q[ctx4]);
      push_count = push_count + 1'b1;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(s4_q.words)) begin
          push[k].wr.bank = s4_q.word_new[k] ? new_bank : old_bank;
          push[k].wr.addr = word_addr(s4_q.word_new[k] ? new_page : old_page, s4_q.word_idx[k]);
          push[k].wr.data = data4_q[k];
        end
      end
      push_count = PushCountW'(s4_q.words);
      if (group_last) begin
        push[push_count].wr.bank = table_bank;
        push[push_count].wr.addr = WordAddrW'(s4_q.row_start ? row_base4_q : table_idx_q[ctx4]);
        push[push_count].wr.data = {group_r, group_start};
        push_count = push_count + 1'b1;
      end
    end
  end

  assign stall4 = v4_q && ((took4_q && rsp_empty) ||
      (!kill4 && ((OutCountW'(push_count) > out_free) ||
                  (s4_q.commit && commit_wait_q[ctx4]))));
  assign adv4 = v4_q && !stall4;
  assign free4 = !v4_q || adv4;
  assign rsp_pop = adv4 && took4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else if (free4) begin
      v4_q <= adv3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free4 && adv3) begin
      s4_q        <= s3_q;
      took4_q     <= took3_q;
      ghost4_q    <= kill3;
      data4_q     <= data3;
      row_base4_q <= row_base3_q;
    end
  end

  // CONTEXT PAGE, GROUP AND COMMIT STATE
  logic [NumCtx-1:0] commit_ready;
  logic [NumCtx-1:0] commit_grant;
  logic [NumCtx-1:0] out_has_ctx;
  logic [NumCtx-1:0] sent_q;
  logic [NumCtx-1:0] sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q  <= '0;
      page_slot_q   <= '0;
      page_chain_q  <= '0;
      page_bank_q   <= '0;
      page_num_q    <= '0;
      group_start_q <= '0;
      group_r_q     <= '0;
      table_idx_q   <= '0;
      last_end_q    <= '0;
      commit_wait_q <= '0;
      commit_slot_q <= '0;
      commit_row_q  <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (!slot_alloc_i[page_slot_q[c]]) begin
          page_valid_q[c] <= 1'b0;
        end
        if (!slot_alloc_i[commit_slot_q[c]] || commit_grant[c]) begin
          commit_wait_q[c] <= 1'b0;
        end
      end

      if (adv4 && live4) begin
        if (s4_q.commit) begin
          commit_wait_q[ctx4] <= 1'b1;
          commit_slot_q[ctx4] <= s4_q.slot;
          commit_row_q[ctx4]  <= s4_q.row;
        end else begin
          if (took4_q) begin
            page_valid_q[ctx4] <= 1'b1;
            page_slot_q[ctx4]  <= s4_q.slot;
            page_chain_q[ctx4] <= rsp.chain;
            page_bank_q[ctx4]  <= rsp.bank;
            page_num_q[ctx4]   <= new_page;
          end
          group_start_q[ctx4] <= group_start;
          group_r_q[ctx4]     <= group_r;
          last_end_q[ctx4]    <= end_addr;
          if (s4_q.row_start) begin
            table_idx_q[ctx4] <= row_base4_q + TableWordW'(group_last);
          end else if (group_last) begin
            table_idx_q[ctx4] <= table_idx_q[ctx4] + 1'b1;
          end
        end
      end
    end
  end

  // OUTPUT QUEUE
  logic       [         1:0] out_valid;
  out_entry_t [         1:0] out_head;
  logic       [OutDepth-1:0] out_entry_valid;
  out_entry_t [OutDepth-1:0] out_entries;

  pdl_pack_outq #(
      .Depth  (OutDepth),
      .PushW  (MaxPush),
      .entry_t(out_entry_t)
  ) u_outq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_count_i ((adv4 && live4) ? push_count : '0),
      .push_i       (push),
      .free_o       (out_free),
      .valid_o      (out_valid),
      .ready_i      (wr_ready_i),
      .head_o       (out_head),
      .entry_valid_o(out_entry_valid),
      .entries_o    (out_entries)
  );

  assign wr_valid_o = out_valid;
  assign wr_o[0] = out_head[0].wr;
  assign wr_o[1] = out_head[1].wr;

  // COMMIT REPORT
  // A write accepted in the last clock may not show in ctx_wr_pending_i yet, so the
  // report waits one more clock after the context's last write leaves the queue.
  always_comb begin
    out_has_ctx = '0;
    sent = '0;
    for (int e = 0; e < OutDepth; e++) begin
      if (out_entry_valid[e]) begin
        out_has_ctx[CtxIdxW'(out_entries[e].wr.ctx)] = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (out_valid[k] && wr_ready_i) begin
        sent[CtxIdxW'(out_head[k].wr.ctx)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      commit_ready[c] = commit_wait_q[c] && slot_alloc_i[commit_slot_q[c]] && !out_has_ctx[c] &&
          !sent_q[c] && !ctx_wr_pending_i[c];
    end
    commit_grant = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (commit_ready[c] && (commit_grant == '0)) begin
        commit_grant[c] = 1'b1;
      end
    end
  end

  always_comb begin
    commit_valid_o = |commit_grant;
    commit_slot_o  = '0;
    commit_row_o   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (commit_grant[c]) begin
        commit_slot_o = commit_slot_q[c];
        commit_row_o  = commit_row_q[c];
      end
    end
  end

  assign commit_pending_o = commit_wait_q;

  // SLOT IDLE
  always_comb begin
    logic [NumSlots-1:0] busy;
    busy = seq_busy;
    if (in_valid_i) begin
      busy[in_blk_i.slot] = 1'b1;
    end
    if (v1_q) begin
      busy[s1_q.slot] = 1'b1;
    end
    if (v2_q) begin
      busy[s2_q.slot] = 1'b1;
    end
    if (v3_q) begin
      busy[s3_q.slot] = 1'b1;
    end
    if (v4_q) begin
      busy[s4_q.slot] = 1'b1;
    end
    for (int e = 0; e < OutDepth; e++) begin
      if (out_entry_valid[e]) begin
        busy[out_entries[e].slot] = 1'b1;
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (page_valid_q[c]) begin
        busy[page_slot_q[c]] = 1'b1;
      end
      if (commit_wait_q[c]) begin
        busy[commit_slot_q[c]] = 1'b1;
      end
    end
    slot_idle_o = ~busy;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_valid_o && !take_ready_i && slot_alloc_i[s1_q.slot] |=> take_valid_o);
  a_rsp_not_beyond_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_rsp_valid_i |-> takes_out_q != '0);
  a_rsp_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) takes_out_q <= TakeCountW'(TakeDepth));
  a_rsp_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_rsp_valid_i |-> !rsp_full);
  a_rsp_within_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_count <= takes_out_q);
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o[0] && !wr_ready_i |=> wr_valid_o[0] && $stable(
      wr_o[0]
  ));
  a_wr_lanes_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o[1] |-> wr_valid_o[0]);
  a_wr_bank_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o[0] |-> !$isunknown(
      wr_o[0].bank
  ) && !$isunknown(
      wr_o[0].addr
  ));
  a_wr_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o[0] |-> 32'(wr_o[0].bank) < Cfg.NumBanks);
  a_data_page_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv4 && live4 && !s4_q.commit && (s4_q.words != '0) && !(took4_q && s4_q.word_new[0])
      |-> page_valid_q[ctx4] && (page_slot_q[ctx4] == s4_q.slot));
  a_commit_no_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o |-> (commit_grant & ctx_wr_pending_i) == '0);
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commit_grant));
  a_commit_slot_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o |-> slot_alloc_i[commit_slot_o]);
`endif

endmodule
