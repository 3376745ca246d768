// Address-word cache of the locator, shared by every resolver lane.
module pdl_loc_awc
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type brd_req_t = pdl_brd_req_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    localparam int unsigned NumLanes = Cfg.NumLookupBanks,
    localparam int unsigned NumTableReads = 4,  // table reads in flight per lane
    localparam int unsigned TableIdW = $clog2(NumTableReads),
    localparam int unsigned LaneIdW = (NumLanes > 1) ? $clog2(NumLanes) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank_i,

    // Probes, one per lane per clock
    input  logic [NumLanes-1:0]                 probe_valid_i,
    input  logic [NumLanes-1:0][     SlotW-1:0] probe_slot_i,
    input  logic [NumLanes-1:0][TableWordW-1:0] probe_index_i,
    output logic [NumLanes-1:0]                 probe_done_o,
    output logic [NumLanes-1:0]                 probe_hit_o,       // word on hit_data_o next clock
    output logic [NumLanes-1:0]                 probe_now_o,       // word on now_data_o this clock
    output logic [NumLanes-1:0][   LaneIdW-1:0] probe_ref_lane_o,  // else wait for this read
    output logic [NumLanes-1:0][  TableIdW-1:0] probe_ref_id_o,
    output logic [NumLanes-1:0][  WordBits-1:0] now_data_o,
    output logic [NumLanes-1:0][  WordBits-1:0] hit_data_o,

    // Table reads
    output logic     [NumLanes-1:0] table_valid_o,
    input  logic     [NumLanes-1:0] table_ready_i,
    output brd_req_t [NumLanes-1:0] table_o,
    input  logic     [NumLanes-1:0] table_rsp_valid_i,
    input  brd_rsp_t [NumLanes-1:0] table_rsp_i,

    // Invalidation
    input  logic                inval_valid_i,
    input  logic [   SlotW-1:0] inval_slot_i,
    output logic                inval_done_o,
    output logic [NumSlots-1:0] slot_busy_o     // a table read of the slot is in flight
);

  localparam int unsigned Words = Cfg.AwCacheWords;
  localparam int unsigned SetW = $clog2(Words);
  localparam int unsigned NumAwBanks = 2 * NumLanes;
  localparam int unsigned AwBankW = $clog2(NumAwBanks);
  localparam int unsigned BankSets = Words / NumAwBanks;
  localparam int unsigned BankSetW = SetW - AwBankW;
  localparam int unsigned SlotShift = SetW - SlotW;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [TableWordW-1:0] index;
  } key_t;

  typedef struct packed {
    logic [TableIdW-1:0] id;
    key_t                key;
  } table_rd_t;

  // The slot is folded into the upper set bits so that two reference pictures
  // read at the same position do not evict each other. Bank bits stay the
  // low table index bits, so neighbouring groups sit in different banks.
  function automatic logic [SetW-1:0] set_of(key_t key);
    return key.index[SetW-1:0] ^ (SetW'(key.slot) << SlotShift);
  endfunction

  // TAG STATE
  logic [   Words-1:0]                    valid_q;
  key_t [   Words-1:0]                    tag_q;

  // TABLE READS IN FLIGHT
  logic [NumLanes-1:0][NumTableReads-1:0] mshr_valid_q;
  key_t [NumLanes-1:0][NumTableReads-1:0] mshr_key_q;

  // PROBE DECODE
  key_t [NumLanes-1:0]                    probe_key;
  logic [NumLanes-1:0][         SetW-1:0] probe_set;
  logic [NumLanes-1:0][      AwBankW-1:0] probe_bank;
  logic [NumLanes-1:0]                    tag_hit;
  logic [NumLanes-1:0]                    granted;
  logic [NumLanes-1:0]                    mshr_match;
  logic [NumLanes-1:0][      LaneIdW-1:0] match_lane;
  logic [NumLanes-1:0][     TableIdW-1:0] match_id;
  logic [NumLanes-1:0]                    need_alloc;
  logic [NumLanes-1:0]                    lower_match;
  logic [NumLanes-1:0][      LaneIdW-1:0] lower_lane;
  logic [NumLanes-1:0]                    own_alloc;
  logic [NumLanes-1:0]                    alloc_ok;
  logic [NumLanes-1:0]                    free_any;
  logic [NumLanes-1:0][     TableIdW-1:0] free_id;
  logic [ LaneIdW-1:0]                    rr_q;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      probe_key[l].slot = probe_slot_i[l];
      probe_key[l].index = probe_index_i[l];
      probe_set[l] = set_of(probe_key[l]);
      probe_bank[l] = probe_set[l][AwBankW-1:0];
      tag_hit[l]         = probe_valid_i[l] && valid_q[probe_set[l]] && (tag_q[probe_set[l]] == probe_key[l]);
    end
  end

  // One RAM read per bank and clock. Priority rotates every clock over the
  // lanes, so a lane that loses a bank wins it within NumLanes clocks.
  always_comb begin
    logic        [NumLanes-1:0] taken;
    int unsigned                lane;
    taken   = '0;
    granted = '0;
    for (int k = 0; k < NumLanes; k++) begin
      lane = (int'(rr_q) + k) % NumLanes;
      if (tag_hit[lane]) begin
        granted[lane] = 1'b1;
        for (int o = 0; o < NumLanes; o++) begin
          if (taken[o] && probe_bank[o] == probe_bank[lane]) begin
            granted[lane] = 1'b0;
          end
        end
        if (granted[lane]) begin
          taken[lane] = 1'b1;
        end
      end
    end
  end

  // Merge with a table read in flight
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      mshr_match[l] = 1'b0;
      match_lane[l] = '0;
      match_id[l]   = '0;
      for (int o = 0; o < NumLanes; o++) begin
        for (int m = 0; m < NumTableReads; m++) begin
          if (mshr_valid_q[o][m] && mshr_key_q[o][m] == probe_key[l]) begin
            mshr_match[l] = 1'b1;
            match_lane[l] = LaneIdW'(o);
            match_id[l]   = TableIdW'(m);
          end
        end
      end
    end
  end

  // Free read slot per lane
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      free_any[l] = 1'b0;
      free_id[l]  = '0;
      for (int m = NumTableReads - 1; m >= 0; m--) begin
        if (!mshr_valid_q[l][m]) begin
          free_any[l] = 1'b1;
          free_id[l]  = TableIdW'(m);
        end
      end
    end
  end

  // Same-clock misses of one word
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      need_alloc[l] = probe_valid_i[l] && !tag_hit[l] && !mshr_match[l];
    end
    for (int l = 0; l < NumLanes; l++) begin
      lower_match[l] = 1'b0;
      lower_lane[l]  = '0;
      for (int o = l - 1; o >= 0; o--) begin
        if (need_alloc[o] && probe_key[o] == probe_key[l]) begin
          lower_match[l] = 1'b1;
          lower_lane[l]  = LaneIdW'(o);
        end
      end
      own_alloc[l] = need_alloc[l] && !lower_match[l];
      alloc_ok[l]  = own_alloc[l] && free_any[l];
    end
  end

  // PROBE RESULTS
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      probe_hit_o[l]      = granted[l];
      probe_now_o[l]      = 1'b0;
      probe_ref_lane_o[l] = LaneIdW'(l);
      probe_ref_id_o[l]   = free_id[l];
      now_data_o[l]       = table_rsp_i[match_lane[l]].data;
      probe_done_o[l]     = 1'b0;
      if (tag_hit[l]) begin
        probe_done_o[l] = granted[l];
      end else if (mshr_match[l]) begin
        probe_done_o[l] = 1'b1;
        probe_ref_lane_o[l] = match_lane[l];
        probe_ref_id_o[l] = match_id[l];
        probe_now_o[l] = table_rsp_valid_i[match_lane[l]] &&
            (TableIdW'(table_rsp_i[match_lane[l]].tag) == match_id[l]);
      end else if (lower_match[l]) begin
        probe_done_o[l]     = alloc_ok[lower_lane[l]];
        probe_ref_lane_o[l] = lower_lane[l];
        probe_ref_id_o[l]   = free_id[lower_lane[l]];
      end else begin
        probe_done_o[l] = alloc_ok[l];
      end
    end
  end

  // TABLE READ QUEUES
  logic      [NumLanes-1:0] rdq_empty;
  logic      [NumLanes-1:0] rdq_full;
  table_rd_t [NumLanes-1:0] rdq_in;
  table_rd_t [NumLanes-1:0] rdq_out;

  for (genvar l = 0; l < NumLanes; l++) begin : g_rdq
    assign rdq_in[l].id  = free_id[l];
    assign rdq_in[l].key = probe_key[l];

    // Occupancy is not needed, only full and empty
    /* verilator lint_off PINCONNECTEMPTY */
    pdl_fifo #(
        .Depth (NumTableReads),
        .data_t(table_rd_t)
    ) u_rdq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (alloc_ok[l]),
        .data_i (rdq_in[l]),
        .full_o (rdq_full[l]),
        .pop_i  (table_valid_o[l] && table_ready_i[l]),
        .data_o (rdq_out[l]),
        .empty_o(rdq_empty[l]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign table_valid_o[l] = !rdq_empty[l];
    assign table_o[l].bank  = chain_bank_i[rdq_out[l].key.slot][0];
    assign table_o[l].addr  = WordAddrW'(rdq_out[l].key.index);
    assign table_o[l].tag   = ReadTagW'(rdq_out[l].id);
  end

  // RESPONSES
  key_t [NumLanes-1:0]           rsp_key;
  logic [NumLanes-1:0][SetW-1:0] rsp_set;
  logic [NumLanes-1:0]           install;

  always_comb begin
    logic [NumAwBanks-1:0] bank_used;
    bank_used = '0;
    for (int l = 0; l < NumLanes; l++) begin
      rsp_key[l] = mshr_key_q[l][TableIdW'(table_rsp_i[l].tag)];
      rsp_set[l] = set_of(rsp_key[l]);
      install[l] = table_rsp_valid_i[l] && !bank_used[rsp_set[l][AwBankW-1:0]];
      if (install[l]) begin
        bank_used[rsp_set[l][AwBankW-1:0]] = 1'b1;
      end
    end
  end

  // DATA BANKS
  logic [NumAwBanks-1:0]               bank_we;
  logic [NumAwBanks-1:0][BankSetW-1:0] bank_waddr;
  logic [NumAwBanks-1:0][WordBits-1:0] bank_wdata;
  logic [NumAwBanks-1:0]               bank_re;
  logic [NumAwBanks-1:0][BankSetW-1:0] bank_raddr;
  logic [NumAwBanks-1:0][WordBits-1:0] bank_rdata;

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_re    = '0;
    bank_raddr = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (install[l]) begin
        bank_we[rsp_set[l][AwBankW-1:0]]    = 1'b1;
        bank_waddr[rsp_set[l][AwBankW-1:0]] = rsp_set[l][SetW-1:AwBankW];
        bank_wdata[rsp_set[l][AwBankW-1:0]] = table_rsp_i[l].data;
      end
      if (granted[l]) begin
        bank_re[probe_bank[l]]    = 1'b1;
        bank_raddr[probe_bank[l]] = probe_set[l][SetW-1:AwBankW];
      end
    end
  end

  for (genvar b = 0; b < NumAwBanks; b++) begin : g_bank
    pdl_ram_1r1w #(
        .Words(BankSets),
        .Width(WordBits)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Read data back to the lane one clock after its hit
  logic [NumLanes-1:0][AwBankW-1:0] hit_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_bank_q <= '0;
    end else begin
      hit_bank_q <= probe_bank;
    end
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      hit_data_o[l] = bank_rdata[hit_bank_q[l]];
    end
  end

  // INVALIDATION
  // The request is a level held until the answer is seen, so it is taken
  // once and answered once, and taken again only after it has dropped.
  logic inval_take;
  logic inval_answered_q;

  assign inval_take = inval_valid_i && !inval_done_o && !inval_answered_q;

  // TAG AND READ STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      tag_q            <= '0;
      mshr_valid_q     <= '0;
      mshr_key_q       <= '0;
      rr_q             <= '0;
      inval_done_o     <= 1'b0;
      inval_answered_q <= 1'b0;
    end else begin
      rr_q <= (rr_q == LaneIdW'(NumLanes - 1)) ? '0 : rr_q + 1'b1;

      if (inval_take) begin
        for (int s = 0; s < Words; s++) begin
          if (tag_q[s].slot == inval_slot_i) begin
            valid_q[s] <= 1'b0;
          end
        end
      end
      inval_done_o     <= inval_take;
      inval_answered_q <= inval_valid_i && (inval_answered_q || inval_done_o);

      for (int l = 0; l < NumLanes; l++) begin
        if (table_rsp_valid_i[l]) begin
          mshr_valid_q[l][TableIdW'(table_rsp_i[l].tag)] <= 1'b0;
        end
        if (install[l]) begin
          valid_q[rsp_set[l]] <= 1'b1;
          tag_q[rsp_set[l]]   <= rsp_key[l];
        end
        if (alloc_ok[l]) begin
          mshr_valid_q[l][free_id[l]] <= 1'b1;
          mshr_key_q[l][free_id[l]]   <= probe_key[l];
        end
      end
    end
  end

  always_comb begin
    slot_busy_o = '0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int m = 0; m < NumTableReads; m++) begin
        if (mshr_valid_q[l][m]) begin
          slot_busy_o[mshr_key_q[l][m].slot] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : g_assert
    a_table_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_valid_o[l] && !table_ready_i[l] |=> table_valid_o[l] && $stable(
        table_o[l]
    ));
    a_one_rsp_per_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_rsp_valid_i[l] |-> table_rsp_i[l].tag < ReadTagW'(NumTableReads) &&
        mshr_valid_q[l][TableIdW'(table_rsp_i[l].tag)]);
    a_rdq_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok[l] |-> !rdq_full[l]);
    a_single_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) probe_valid_i[l] |-> $countones(
        mshr_match_vec(probe_key[l])
    ) <= 1);
    a_hit_excludes_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tag_hit[l] |-> !mshr_match[l]);
  end

  function automatic logic [NumLanes*NumTableReads-1:0] mshr_match_vec(key_t key);
    logic [NumLanes*NumTableReads-1:0] vec;
    for (int o = 0; o < NumLanes; o++) begin
      for (int m = 0; m < NumTableReads; m++) begin
        vec[o*NumTableReads+m] = mshr_valid_q[o][m] && mshr_key_q[o][m] == key;
      end
    end
    return vec;
  endfunction

  a_inval_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inval_valid_i |-> !slot_busy_o[inval_slot_i]);
  a_inval_slot_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_valid_i && $past(
      inval_valid_i
  ) |-> $stable(
      inval_slot_i
  ));
`endif

endmodule
