// Read port ingress of the cache: checks, reorder buffer and response output.
module pdl_rc_ingress
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type rd_req_t = pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_rd_rsp_t,
    localparam int unsigned NumBanks = Cfg.NumLookupBanks,
    localparam int unsigned BankIdxW = (NumBanks > 1) ? $clog2(NumBanks) : 1,
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned RobIdxW = $clog2(Cfg.RobDepth),
    localparam int unsigned DataW = BlockSamples * SampleW
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the CTU size and picture size are used here
    // verilator lint_off UNUSEDSIGNAL
    input pdl_geom_t                          geom_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               cache_en_i,
    input pdl_slot_e [NumSlots-1:0]           slot_state_i,
    input logic      [NumSlots-1:0][RowW-1:0] watermark_i,

    // Port
    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  rd_req_t req_i,
    output logic    rsp_valid_o,
    input  logic    rsp_ready_i,
    output rd_rsp_t rsp_o,

    // New request towards its lookup bank
    output logic                   new_valid_o,
    output logic                   new_head_o,
    output logic    [BankIdxW-1:0] new_bank_o,
    output rd_req_t                new_key_o,
    output logic    [    SetW-1:0] new_set_o,
    output logic                   new_en_o,
    output logic    [ RobIdxW-1:0] new_idx_o,
    input  logic                   new_grant_i,

    // Replay of a parked entry
    output logic    [NumBanks-1:0]              rep_valid_o,
    output logic    [NumBanks-1:0]              rep_head_o,
    output rd_req_t [NumBanks-1:0]              rep_key_o,
    output logic    [NumBanks-1:0][   SetW-1:0] rep_set_o,
    output logic    [NumBanks-1:0]              rep_en_o,
    output logic    [NumBanks-1:0][RobIdxW-1:0] rep_idx_o,
    input  logic    [NumBanks-1:0]              rep_grant_i,
    input  logic    [NumBanks-1:0]              bank_mshr_free_i,

    // Lookup results and refill deliveries from each bank
    input logic [NumBanks-1:0]              res_valid_i,
    input logic [NumBanks-1:0][RobIdxW-1:0] res_idx_i,
    input logic [NumBanks-1:0][        1:0] res_kind_i,
    input logic [NumBanks-1:0][MshrIdW-1:0] res_mshr_i,
    input logic [NumBanks-1:0]              dlv_valid_i,
    input logic [NumBanks-1:0][RobIdxW-1:0] dlv_idx_i,

    // Waiting entries, seen by the delivery scan of each bank
    output logic [NumBanks-1:0][Cfg.RobDepth-1:0] wait_o,
    output logic [Cfg.RobDepth-1:0][MshrIdW-1:0] wait_mshr_o,

    // Data writes queued by each bank
    input  logic [NumBanks-1:0]              wq_valid_i,
    input  logic [NumBanks-1:0][RobIdxW-1:0] wq_idx_i,
    input  logic [NumBanks-1:0][  DataW-1:0] wq_data_i,
    output logic [NumBanks-1:0]              wq_pop_o,

    output logic [NumSlots-1:0] slot_busy_o,
    output logic                accepted_o,
    output logic                held_o,
    output logic                err_o
);

  localparam int unsigned Depth = Cfg.RobDepth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BankSel = (NumBanks > 1) ? $clog2(NumBanks) : 0;

  // Result kinds, shared with the lookup bank
  localparam logic [1:0] ResHit = 2'd0;
  localparam logic [1:0] ResWait = 2'd1;
  localparam logic [1:0] ResPark = 2'd2;
  localparam logic [1:0] ResRetry = 2'd3;

  typedef enum logic [2:0] {
    EntryFree   = 3'd0,
    EntryIssued = 3'd1,  // in a lookup bank or its data on the way
    EntryWait   = 3'd2,  // merged into an MSHR
    EntryFull   = 3'd3,  // parked, every MSHR was busy
    EntryRetry  = 3'd4,  // waiting for a first lookup, or its line for the install
    EntryDone   = 3'd5
  } entry_e;

  // SET AND BANK SELECTION
  function automatic logic [BankIdxW-1:0] bank_of(logic [BlkXW-1:0] x, logic [BlkYW-1:0] y);
    logic [BlkXW-1:0] mix;
    mix = x + (y << (BankSel / 2));
    return BankIdxW'(mix & BlkXW'(NumBanks - 1));
  endfunction

  // A 16-bit fold of the key is scrambled by an odd constant, then its top bits
  // are scaled to the set count, so no divide is needed.
  function automatic logic [SetW-1:0] set_of(rd_req_t key);
    logic [15:0] fold;
    logic [15:0] scrambled;
    logic [15+SetW:0] scaled;
    fold = {key.y[7:0], key.x[7:0]} ^ {key.x[9:8], key.y[9:8], key.plane, key.slot, 6'd0};
    scrambled = fold * 16'h9E37;
    scaled = (16 + SetW)'(scrambled) * (16 + SetW)'(Cfg.SetsPerBank);
    return SetW'(scaled >> 16);
  endfunction

  // REQUEST CHECK
  // Both plane cases are checked alongside the slot lookups, and the plane
  // picks between them last.
  logic [         2:0] ctu_log2;
  logic                is_luma;
  logic [NumSlots-1:0] allocated;
  logic [    RowW-1:0] watermark;
  logic [   BlkYW-1:0] luma_row;
  logic [   BlkYW-1:0] chroma_row;
  logic                luma_in;
  logic                chroma_in;
  logic                luma_held;
  logic                chroma_held;
  logic                slot_ok;
  logic                in_bounds;
  logic                req_err;
  logic                req_held;
  logic                room;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      allocated[s] = (slot_state_i[s] == SlotAllocated);
    end
  end

  assign ctu_log2 = 3'd4 + 3'(geom_i.ctu_size);
  assign is_luma = (req_i.plane == PlaneY);
  assign watermark = watermark_i[req_i.slot];
  assign luma_row = req_i.y >> (ctu_log2 - 3'd2);
  assign chroma_row = req_i.y >> (ctu_log2 - 3'd3);
  assign luma_in = (req_i.x < BlkXW'(geom_i.width >> 2)) && (req_i.y < BlkYW'(geom_i.height >> 2));
  assign chroma_in = (req_i.x < BlkXW'(geom_i.width >> 3)) &&
      (req_i.y < BlkYW'(geom_i.height >> 3));
  assign luma_held = (luma_row >= BlkYW'(watermark));
  assign chroma_held = (chroma_row >= BlkYW'(watermark));
  assign slot_ok = allocated[req_i.slot];
  assign in_bounds = (req_i.plane != 2'd3) && (is_luma ? luma_in : chroma_in);
  assign req_err = !slot_ok || !in_bounds;
  assign req_held = !req_err && (is_luma ? luma_held : chroma_held);

  // REORDER STATE
  entry_e  [  Depth-1:0]               state_q;
  rd_req_t [  Depth-1:0]               key_q;
  logic    [  Depth-1:0][    SetW-1:0] set_q;
  logic    [  Depth-1:0][BankIdxW-1:0] bank_q;
  logic    [  Depth-1:0]               en_q;
  logic    [  Depth-1:0]               err_q;
  logic    [  Depth-1:0][ MshrIdW-1:0] mshr_q;
  logic    [RobIdxW-1:0]               head_q;
  logic    [RobIdxW-1:0]               tail_q;
  logic    [ CountW-1:0]               count_q;

  logic                                accept_new;
  logic                                accept_queue;
  logic                                accept_err;
  logic                                accept;
  logic                                retire;

  // No request is taken in the first clock after reset
  logic                                live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // In flight counts the output queue too, so at most Depth are unanswered
  logic [CountW:0] in_flight;
  logic move_q;
  logic [OutCountW-1:0] out_count;

  assign in_flight = (CountW + 1)'(count_q) + (CountW + 1)'(out_count) + (CountW + 1)'(move_q);
  assign room = live_q && (in_flight < (CountW + 1)'(Depth));
  assign new_valid_o = req_valid_i && room && !req_err && !req_held;
  assign new_head_o = (count_q == '0);
  assign new_bank_o = bank_of(req_i.x, req_i.y);
  assign new_key_o = req_i;
  assign new_set_o = set_of(req_i);
  assign new_en_o = cache_en_i;
  assign new_idx_o = tail_q;

  // A port with requests in flight takes a request without a grant. The
  // request then waits in its entry for a first lookup, issued as a replay.
  // Every other case is settled before the grant arrives, and a grant is
  // only given to an offered request, so the grant is the last term.
  logic accept_early;

  assign accept_new = new_valid_o && new_grant_i;
  assign accept_queue = new_valid_o && !new_grant_i && (in_flight != '0);
  assign accept_err = req_valid_i && room && req_err;
  assign accept_early = accept_err || (new_valid_o && (in_flight != '0));
  assign accept = accept_early || new_grant_i;
  assign req_ready_o = accept;
  assign accepted_o = accept;
  assign held_o = req_valid_i && req_held;
  assign err_o = accept_err;

  // REPLAY CANDIDATE
  // One candidate per lookup bank, the oldest eligible entry for that bank,
  // so that a replay waiting for a busy bank does not hold up the others.
  // The search leaves out the entry on offer, and the grant then only
  // decides whether that entry still competes on age.
  logic [   Depth-1:0]              eligible;
  logic [NumBanks-1:0]              rep_valid_q;
  logic [NumBanks-1:0][RobIdxW-1:0] rep_idx_q;
  logic [NumBanks-1:0]              cand_found;
  logic [NumBanks-1:0][RobIdxW-1:0] cand_idx;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      eligible[i] = (state_q[i] == EntryRetry) ||
          ((state_q[i] == EntryFull) && bank_mshr_free_i[bank_q[i]]);
    end
    for (int b = 0; b < NumBanks; b++) begin
      logic [  Depth-1:0] mine;
      logic [  Depth-1:0] others;
      logic [  Depth-1:0] rotated;
      logic [RobIdxW-1:0] offset;
      logic               others_found;
      logic               offered_stays;
      for (int i = 0; i < Depth; i++) begin
        mine[i] = eligible[i] && (int'(bank_q[i]) == b);
      end
      others = mine;
      others[rep_idx_q[b]] = mine[rep_idx_q[b]] && !rep_valid_q[b];
      rotated = (others >> head_q) | (others << (Depth - int'(head_q)));
      others_found = 1'b0;
      offset = '0;
      for (int i = Depth - 1; i >= 0; i--) begin
        if (rotated[i]) begin
          others_found = 1'b1;
          offset = RobIdxW'(i);
        end
      end

      // The entry on offer stays if it was not granted and is older
      offered_stays = rep_valid_q[b] && mine[rep_idx_q[b]] && !rep_grant_i[b] &&
          (!others_found || (RobIdxW'(rep_idx_q[b] - head_q) < offset));
      cand_found[b] = others_found || (rep_valid_q[b] && mine[rep_idx_q[b]] && !rep_grant_i[b]);
      cand_idx[b] = offered_stays ? rep_idx_q[b] : head_q + offset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_q <= '0;
      rep_idx_q   <= '0;
    end else begin
      rep_valid_q <= cand_found;
      rep_idx_q   <= cand_idx;
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rep_valid_o[b] = rep_valid_q[b];
      rep_idx_o[b] = rep_idx_q[b];
      rep_head_o[b] = (rep_idx_q[b] == head_q);
      rep_key_o[b] = key_q[rep_idx_q[b]];
      rep_set_o[b] = set_q[rep_idx_q[b]];
      rep_en_o[b] = en_q[rep_idx_q[b]];
    end
  end

  // WRITE ARBITER
  logic [BankIdxW-1:0] wr_rr_q;
  logic                wr_valid;
  logic [BankIdxW-1:0] wr_bank;
  logic [ RobIdxW-1:0] wr_idx;
  logic [   DataW-1:0] wr_data;

  always_comb begin
    wr_valid = 1'b0;
    wr_bank  = '0;
    for (int k = NumBanks - 1; k >= 0; k--) begin
      logic [BankIdxW-1:0] b;
      b = BankIdxW'((int'(wr_rr_q) + k) % NumBanks);
      if (wq_valid_i[b]) begin
        wr_valid = 1'b1;
        wr_bank  = b;
      end
    end
    wq_pop_o = '0;
    wq_pop_o[wr_bank] = wr_valid;
    wr_idx = wq_idx_i[wr_bank];
    wr_data = wq_data_i[wr_bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rr_q <= '0;
    end else if (wr_valid) begin
      wr_rr_q <= (int'(wr_bank) == NumBanks - 1) ? '0 : wr_bank + 1'b1;
    end
  end

  // REORDER DATA
  logic [RobIdxW-1:0] rd_idx;
  logic               rd_en;
  logic [  DataW-1:0] rd_data;

  pdl_ram_1r1w #(
      .Words(Depth),
      .Width(DataW)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (wr_valid),
      .waddr_i(wr_idx),
      .wdata_i(wr_data),
      .re_i   (rd_en),
      .raddr_i(rd_idx),
      .rdata_o(rd_data)
  );

  // OUTPUT STAGE
  // The head moves out when it is done, or in the clock its data is written,
  // in which case the write data is taken instead of the RAM read.
  logic                move_err_q;
  logic                move_bypass_q;
  logic    [DataW-1:0] bypass_data_q;
  logic                out_full;
  logic                out_empty;
  logic                head_done;
  logic                head_written;
  rd_rsp_t             out_push_data;

  assign head_done = (count_q != '0) && (state_q[head_q] == EntryDone);
  assign head_written = (count_q != '0) && wr_valid && (wr_idx == head_q) &&
      (state_q[head_q] == EntryIssued);
  assign retire = (head_done || head_written) &&
      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(move_q) < (OutCountW + 1)'(OutDepth));
  assign rd_en = retire && head_done;
  assign rd_idx = head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q        <= 1'b0;
      move_err_q    <= 1'b0;
      move_bypass_q <= 1'b0;
    end else begin
      move_q        <= retire;
      move_err_q    <= retire && head_done && err_q[head_q];
      move_bypass_q <= retire && !head_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire && !head_done) begin
      bypass_data_q <= wr_data;
    end
  end

  always_comb begin
    out_push_data = '0;
    out_push_data.err = move_err_q;
    if (!move_err_q) begin
      out_push_data.samples = move_bypass_q ? bypass_data_q : rd_data;
    end
  end

  pdl_fifo #(
      .Depth (OutDepth),
      .data_t(rd_rsp_t)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (move_q),
      .data_i (out_push_data),
      .full_o (out_full),
      .pop_i  (rsp_ready_i && !out_empty),
      .data_o (rsp_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign rsp_valid_o = !out_empty;

  // ENTRY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: EntryFree};
      mshr_q  <= '0;
      err_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (res_valid_i[b]) begin
          unique case (res_kind_i[b])
            ResHit:   state_q[res_idx_i[b]] <= EntryIssued;
            ResWait: begin
              state_q[res_idx_i[b]] <= EntryWait;
              mshr_q[res_idx_i[b]]  <= res_mshr_i[b];
            end
            ResPark:  state_q[res_idx_i[b]] <= EntryFull;
            ResRetry: state_q[res_idx_i[b]] <= EntryRetry;
            default:  ;
          endcase
        end
        if (dlv_valid_i[b]) begin
          state_q[dlv_idx_i[b]] <= EntryIssued;
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (rep_valid_q[b] && rep_grant_i[b]) begin
          state_q[rep_idx_q[b]] <= EntryIssued;
        end
      end
      if (wr_valid) begin
        state_q[wr_idx] <= EntryDone;
      end
      if (accept) begin
        state_q[tail_q] <= accept_new ? EntryIssued : accept_queue ? EntryRetry : EntryDone;
        err_q[tail_q]   <= accept_err;
        tail_q          <= tail_q + 1'b1;
      end
      if (retire) begin
        state_q[head_q] <= EntryFree;
        head_q          <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(accept) - CountW'(retire);
    end
  end

  // The tail entry is free whenever there is room, and a free entry's fields
  // are never read, so they are written without waiting for the grant.
  always_ff @(posedge clk_i) begin
    if (room) begin
      key_q[tail_q]  <= req_i;
      set_q[tail_q]  <= new_set_o;
      bank_q[tail_q] <= new_bank_o;
      en_q[tail_q]   <= cache_en_i;
    end
  end

  // BANK VIEW
  always_comb begin
    wait_o = '0;
    slot_busy_o = '0;
    for (int i = 0; i < Depth; i++) begin
      wait_o[bank_q[i]][i] = (state_q[i] == EntryWait);
      wait_mshr_o[i] = mshr_q[i];
      if (state_q[i] inside {EntryIssued, EntryWait, EntryFull, EntryRetry}) begin
        slot_busy_o[key_q[i].slot] = 1'b1;
      end
    end

    // A request taken in this clock counts at once, so that the registered
    // idle flag never shows a slot idle in the clock after its last acceptance
    if (accept_new || accept_queue) begin
      slot_busy_o[req_i.slot] = 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i);
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_no_accept_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q |-> !req_ready_o);
  int unsigned accepted_total;
  int unsigned answered_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_total <= 0;
      answered_total <= 0;
    end else begin
      accepted_total <= accepted_total + 32'(accept);
      answered_total <= answered_total + 32'(rsp_valid_o && rsp_ready_i);
    end
  end

  a_exactly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accepted_total - answered_total == 32'(in_flight));
  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= (CountW + 1)'(Depth));
  a_rob_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_q |-> !out_full);
  a_write_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> state_q[wr_idx] == EntryIssued);
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    a_result_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        res_valid_i[b] |-> state_q[res_idx_i[b]] == EntryIssued);
    a_delivery_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dlv_valid_i[b] |-> state_q[dlv_idx_i[b]] == EntryWait);
  end
  for (genvar b = 0; b < NumBanks; b++) begin : g_replay_sva
    a_replay_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rep_valid_q[b] && rep_grant_i[b] |-> state_q[rep_idx_q[b]] inside {EntryFull, EntryRetry});
    a_replay_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rep_valid_q[b] |-> int'(bank_q[rep_idx_q[b]]) == b);
  end
  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire |-> count_q != '0 && state_q[head_q] inside {EntryDone, EntryIssued});
  a_grant_only_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_grant_i |-> new_valid_o);
`endif

endmodule
