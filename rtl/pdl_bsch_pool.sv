// Shared write pool of the bank scheduler, issuing urgent writes oldest first.
module pdl_bsch_pool
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter int unsigned PoolDepth = 16,
    parameter int unsigned AgeLimit = 64,
    parameter int unsigned DrainMark = 6,  // writes of a bank go first from here
    parameter int unsigned LowMark = 2,  // until the bank falls to this
    parameter int unsigned PoolDrainMark = PoolDepth - 2,
    localparam int unsigned AgeW = $clog2(AgeLimit + 1),
    localparam int unsigned BankIdxW = $clog2(Cfg.NumBanks)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry from the staging queue
    input  logic                 push_i,
    input  logic [ BankIdxW-1:0] push_bank_i,
    input  logic [WordAddrW-1:0] push_addr_i,
    input  logic [     CtxW-1:0] push_ctx_i,
    input  logic [     AgeW-1:0] push_age_i,
    input  logic [ WordBits-1:0] push_data_i,
    output logic                 full_o,

    input logic [Cfg.NumCtx-1:0] commit_pending_i,
    input logic [Cfg.NumBanks-1:0] bank_on_i,
    input logic [Cfg.NumBanks-1:0] rd_taken_i,  // normal reads granted without the urgency mask
    input logic [Cfg.NumBanks-1:0] rd_turn_i,  // banks whose old read has its turn

    output logic [Cfg.NumBanks-1:0] bank_urgent_o,
    output logic [Cfg.NumBanks-1:0] bank_urgent_grant_o,  // urgent write issued this clock
    output logic [Cfg.NumBanks-1:0] bank_held_o,

    // Write issued this clock, data on wdata_o in the next clock
    output logic                 issue_o,
    output logic [ BankIdxW-1:0] issue_bank_o,
    output logic [WordAddrW-1:0] issue_addr_o,
    output logic [     CtxW-1:0] issue_ctx_o,
    output logic [ WordBits-1:0] wdata_o
);

  localparam int unsigned IdxW = $clog2(PoolDepth);
  localparam int unsigned CountW = $clog2(PoolDepth + 1);
  localparam int unsigned NumBanks = Cfg.NumBanks;

  // ENTRY STATE
  logic [PoolDepth-1:0]                valid_q;
  logic [PoolDepth-1:0][ BankIdxW-1:0] bank_q;
  logic [PoolDepth-1:0][WordAddrW-1:0] addr_q;
  logic [PoolDepth-1:0][     CtxW-1:0] ctx_q;
  logic [PoolDepth-1:0][     AgeW-1:0] age_q;
  logic [PoolDepth-1:0][PoolDepth-1:0] ahead_q;  // entries that arrived earlier
  logic [   CountW-1:0]                count_q;
  logic                                pool_drain_q;
  logic [ NumBanks-1:0][   CountW-1:0] bank_count_q;
  logic [ NumBanks-1:0]                bank_drain_q;

  assign full_o = (count_q == CountW'(PoolDepth));

  // FREE ENTRY
  logic [IdxW-1:0] free_idx;

  always_comb begin
    free_idx = '0;
    for (int e = PoolDepth - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_idx = IdxW'(e);
      end
    end
  end

  // SET HELPERS
  function automatic logic [PoolDepth-1:0] oldest(input logic [PoolDepth-1:0] set,
                                                  input logic [PoolDepth-1:0][PoolDepth-1:0] ahead);
    for (int e = 0; e < PoolDepth; e++) begin
      oldest[e] = set[e] && ((set & ahead[e]) == '0);
    end
  endfunction

  logic [NumBanks-1:0][PoolDepth-1:0] bank_match;  // entry e is for bank b

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < PoolDepth; e++) begin
        bank_match[b][e] = (32'(bank_q[e]) == b);
      end
    end
  end

  // Banks with an entry in the set, each a balanced OR over the entries.
  function automatic logic [NumBanks-1:0] per_bank(input logic [PoolDepth-1:0] set,
                                                   input logic [NumBanks-1:0][PoolDepth-1:0] match);
    for (int b = 0; b < NumBanks; b++) begin
      per_bank[b] = |(set & match[b]);
    end
  endfunction

  // URGENCY
  // A write is urgent when it is old, its context has a commit waiting, or its
  // bank or the whole pool has reached its drain mark. Urgent writes go ahead
  // of the reads of their bank, except in a clock in which an old read of the
  // bank has its turn. Such a bank takes no write in that clock.
  logic [PoolDepth-1:0] old;
  logic [PoolDepth-1:0] urgent;
  logic [PoolDepth-1:0] entry_ready;
  logic [PoolDepth-1:0] entry_rd_taken;
  logic [PoolDepth-1:0] entry_commit;

  always_comb begin
    for (int e = 0; e < PoolDepth; e++) begin
      old[e] = (age_q[e] == AgeW'(AgeLimit));
      entry_ready[e] = bank_on_i[bank_q[e]] && !rd_turn_i[bank_q[e]];
      entry_rd_taken[e] = rd_taken_i[bank_q[e]];
      entry_commit[e] = 1'b0;
      for (int c = 0; c < Cfg.NumCtx; c++) begin
        entry_commit[e] = entry_commit[e] || (commit_pending_i[c] && (32'(ctx_q[e]) == c));
      end
      urgent[e] = valid_q[e] && (old[e] || pool_drain_q || bank_drain_q[bank_q[e]]
          || entry_commit[e]);
    end
    bank_urgent_o = per_bank(urgent, bank_match);
    for (int b = 0; b < NumBanks; b++) begin
      bank_held_o[b] = (bank_count_q[b] != '0);
    end
  end

  // ISSUE CHOICE
  // While an urgent write of a powered bank waits, the oldest of these goes
  // whatever the reads do, and its bank depends on registered state and the
  // commit flags only. Otherwise every powered bank with urgent writes has a
  // read turn, whose lane no other bank asks for, so the normal reads are
  // exactly the trial grants on unmasked requests
  // (rd_taken_i), and the oldest write to a powered bank that takes no read
  // goes. Neither choice waits for the urgency mask of the read requests.
  logic [PoolDepth-1:0] urgent_on;
  logic [PoolDepth-1:0] urgent_pick;
  logic                 urgent_waits;
  logic [PoolDepth-1:0] normal;
  logic [PoolDepth-1:0] normal_pick;
  logic [PoolDepth-1:0] pick;
  logic [     IdxW-1:0] pick_idx;

  always_comb begin
    urgent_on           = urgent & entry_ready;
    urgent_waits        = |urgent_on;
    urgent_pick         = oldest(urgent_on, ahead_q);
    bank_urgent_grant_o = per_bank(urgent_pick, bank_match);
    normal              = valid_q & entry_ready & ~entry_rd_taken;
    normal_pick         = oldest(normal, ahead_q);
    pick                = urgent_waits ? urgent_pick : normal_pick;
    issue_o             = urgent_waits || (|normal);
  end

  // PICKED ENTRY
  // Fields are gathered bit by bit as AND-OR trees over the one-hot pick.
  typedef struct packed {
    logic [BankIdxW-1:0]  bank;
    logic [WordAddrW-1:0] addr;
    logic [CtxW-1:0]      ctx;
    logic [IdxW-1:0]      idx;
  } fields_t;

  fields_t [      PoolDepth-1:0]                fields;
  logic    [$bits(fields_t)-1:0][PoolDepth-1:0] field_bits;
  fields_t                                      picked;

  always_comb begin
    for (int e = 0; e < PoolDepth; e++) begin
      fields[e] = '{bank: bank_q[e], addr: addr_q[e], ctx: ctx_q[e], idx: IdxW'(e)};
      for (int k = 0; k < $bits(fields_t); k++) begin
        field_bits[k][e] = fields[e][k];
      end
    end
    for (int k = 0; k < $bits(fields_t); k++) begin
      picked[k] = |(pick & field_bits[k]);
    end
  end

  assign issue_bank_o = picked.bank;
  assign issue_addr_o = picked.addr;
  assign issue_ctx_o  = picked.ctx;
  assign pick_idx     = picked.idx;

  // ENTRY UPDATE
  logic [PoolDepth-1:0] remain;
  logic [   CountW-1:0] count_next;

  assign remain = valid_q & ~pick;
  assign count_next = count_q + CountW'(push_i) - CountW'(issue_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      ahead_q      <= '0;
      count_q      <= '0;
      pool_drain_q <= 1'b0;
    end else begin
      valid_q <= remain;
      if (push_i) begin
        valid_q[free_idx] <= 1'b1;
        for (int e = 0; e < PoolDepth; e++) begin
          ahead_q[e][free_idx] <= 1'b0;
        end
        ahead_q[free_idx] <= remain;
      end
      count_q      <= count_next;
      pool_drain_q <= (count_next >= CountW'(PoolDrainMark));
    end
  end

  // Ages saturate at the limit, so a write that waited longer stays old.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < PoolDepth; e++) begin
      if (!old[e]) begin
        age_q[e] <= age_q[e] + 1'b1;
      end
    end
    if (push_i) begin
      bank_q[free_idx] <= push_bank_i;
      addr_q[free_idx] <= push_addr_i;
      ctx_q[free_idx]  <= push_ctx_i;
      age_q[free_idx]  <= (push_age_i == AgeW'(AgeLimit)) ? push_age_i : push_age_i + 1'b1;
    end
  end

  // BANK COUNTS AND DRAIN
  logic [NumBanks-1:0][CountW-1:0] bank_count_next;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_count_next[b] = bank_count_q[b]
          + CountW'(push_i && (32'(push_bank_i) == b))
          - CountW'(issue_o && (32'(issue_bank_o) == b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_count_q <= '0;
      bank_drain_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        bank_count_q[b] <= bank_count_next[b];
        bank_drain_q[b] <= (bank_count_next[b] >= CountW'(DrainMark))
            || (bank_drain_q[b] && (bank_count_next[b] > CountW'(LowMark)));
      end
    end
  end

  // WRITE DATA RAM
  pdl_ram_1r1w #(
      .Words(PoolDepth),
      .Width(WordBits)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(free_idx),
      .wdata_i(push_data_i),
      .re_i   (issue_o),
      .raddr_i(pick_idx),
      .rdata_o(wdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic        [PoolDepth-1:0] age_ok;
  logic        [PoolDepth-1:0] order_ok;
  logic        [ NumBanks-1:0] bank_count_ok;
  int unsigned                 bank_total;

  always_comb begin
    bank_total = 0;
    for (int e = 0; e < PoolDepth; e++) begin
      age_ok[e]   = !valid_q[e] || (age_q[e] <= AgeW'(AgeLimit));
      order_ok[e] = !valid_q[e] || !ahead_q[e][e];
    end
    for (int b = 0; b < NumBanks; b++) begin
      bank_total = bank_total + 32'(bank_count_q[b]);
      bank_count_ok[b] = (bank_count_q[b] <= CountW'(PoolDepth));
    end
  end

  initial begin
    assert (DrainMark > LowMark);
    assert (DrainMark <= PoolDepth);
    assert (PoolDrainMark <= PoolDepth);
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == 32'(count_q));
  a_bank_counts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_total == 32'(count_q)) && (&bank_count_ok));
  a_age_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &age_ok);
  a_push_age_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_age_i <= AgeW'(AgeLimit));
  a_order_irreflexive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &order_ok);
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && (issue_o == (|pick)));
  a_issue_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & ~valid_q) == '0);
  a_issue_bank_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> bank_on_i[issue_bank_o]);
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_o |-> ((ahead_q[pick_idx] & (urgent_waits ? urgent_on : normal)) == '0));
  a_urgent_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|(urgent & entry_ready)) |-> issue_o);
`endif

endmodule
