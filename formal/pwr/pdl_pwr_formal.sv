// Formal harness for the power manager at four banks and two live slots.
module pdl_pwr_formal
  import pdl_pkg::*;
#(
    localparam int unsigned NumBanksF = 4
) (
    input logic clk_i,

    // Free environment choices
    input logic                          alloc_valid_i,
    input logic          [    SlotW-1:0] alloc_slot_i,
    input logic          [          1:0] drop_i,
    input logic          [          1:0] complete_i,
    input logic                          take_valid_i,
    input pdl_take_req_t                 take_req_i,
    input logic                          release_valid_i,
    input logic          [    SlotW-1:0] release_slot_i,
    input logic          [NumBanksF-1:0] bank_idle_i,
    input logic          [NumBanksF-1:0] pwr_ack_i
);

  localparam int unsigned LiveSlots = 2;
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned TrackW = 3;

  localparam pdl_cfg_t CfgFormal = '{
      MaxWidth: 64,
      MaxHeight: 64,
      MaxBitDepth: 8,
      NumCtx: 1,
      NumPorts: 4,
      NumBanks: NumBanksF,
      BankWords: 2048,
      NumLookupBanks: 2,
      SetsPerBank: 4,
      NumWays: 4,
      MshrsPerBank: 8,
      RobDepth: 4,
      AwCacheWords: 8,
      RdQueueDepth: 1,
      PackOutDepth: 1
  };

  localparam int unsigned BankCountW = $clog2(NumBanksF + 1);

  // DESIGN
  logic                                                    rst_ni;
  pdl_geom_t                                               geom;
  logic          [ LiveSlots-1:0]                          slot_alloc;
  logic          [ LiveSlots-1:0]                          slot_complete;
  logic                                                    take_ready;
  logic                                                    take_rsp_valid;
  pdl_take_rsp_t                                           take_rsp;
  logic                                                    release_done;
  logic          [ NumBanksF-1:0]                          pwr_req;
  logic          [ NumBanksF-1:0]                          bank_on;
  logic          [ LiveSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank;
  logic          [ LiveSlots-1:0][    ChainW:0]            chain_len;
  logic          [ LiveSlots-1:0][  ChainW-1:0]            chain_cur;
  logic          [ LiveSlots-1:0][   PageW-1:0]            next_page;
  logic          [          15:0]                          wake_threshold;
  logic                                                    cfg_err;
  logic                                                    late_wake;
  logic                                                    pool_empty;
  logic          [BankCountW-1:0]                          banks_powered;

  always_comb begin
    geom             = '0;
    geom.table_pages = 8'd1;
    // Chain bound of 33 pages, so a chain can take every bank
    geom.row_words   = 10'd11;
    geom.height_ctus = 8'd32;
  end

  pdl_pwr #(
      .Cfg      (CfgFormal),
      .SlotCount(LiveSlots)
  ) u_pwr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .geom_i          (geom),
      .wake_latency_i  (16'd0),
      .fill_rate_i     (9'd0),
      .wake_threshold_o(wake_threshold),
      .cfg_err_o       (cfg_err),
      .slot_alloc_i    (slot_alloc),
      .slot_complete_i (slot_complete),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_slot_i    (alloc_slot_i),
      .take_valid_i    (take_valid_i),
      .take_ready_o    (take_ready),
      .take_req_i      (take_req_i),
      .take_rsp_valid_o(take_rsp_valid),
      .take_rsp_o      (take_rsp),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .release_done_o  (release_done),
      .bank_idle_i     (bank_idle_i),
      .pwr_req_o       (pwr_req),
      .pwr_ack_i       (pwr_ack_i),
      .bank_on_o       (bank_on),
      .chain_bank_o    (chain_bank),
      .chain_len_o     (chain_len),
      .chain_cur_o     (chain_cur),
      .next_page_o     (next_page),
      .late_wake_o     (late_wake),
      .pool_empty_o    (pool_empty),
      .banks_powered_o (banks_powered)
  );

  logic [NumBanksF-1:0] req_q;
  logic [NumBanksF-1:0] ack_q;
  logic [NumBanksF-1:0] idle_q;
  logic [NumBanksF-1:0] live_q;
  logic [NumBanksF-1:0] live_chain_q;
  logic [NumBanksF-1:0] member_q;

  // RESET IN THE FIRST CLOCK
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // PICTURE TABLE MODEL
  logic [LiveSlots-1:0] allocated_q = '0;
  logic [LiveSlots-1:0] releasing_q = '0;
  logic                 rel_busy_q = 1'b0;
  logic [    SlotW-1:0] rel_slot_q = '0;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < LiveSlots; s++) begin
      if (alloc_valid_i && (alloc_slot_i == SlotW'(s))) begin
        allocated_q[s] <= 1'b1;
      end else if (drop_i[s] && allocated_q[s]) begin
        allocated_q[s] <= 1'b0;
        releasing_q[s] <= 1'b1;
      end
      if (release_done && rel_busy_q && (rel_slot_q == SlotW'(s))) begin
        releasing_q[s] <= 1'b0;
      end
    end
    if (release_valid_i) begin
      rel_busy_q <= 1'b1;
      rel_slot_q <= release_slot_i;
    end else if (release_done) begin
      rel_busy_q <= 1'b0;
    end
  end

  always_comb begin
    slot_alloc    = '0;
    slot_complete = '0;
    for (int s = 0; s < LiveSlots; s++) begin
      slot_alloc[s]    = allocated_q[s];
      slot_complete[s] = allocated_q[s] && complete_i[s];
    end
  end

  // TAKE ORDER
  // Slots of accepted takes, so each response can be matched to its slot.
  logic [TrackDepth-1:0][SlotW-1:0] track_slot_q = '0;
  logic [    TrackW-1:0]            track_count_q = '0;
  logic                             take_push;
  logic [     SlotW-1:0]            rsp_slot;

  assign take_push = take_valid_i && take_ready;
  assign rsp_slot  = track_slot_q[0];

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      track_count_q <= '0;
    end else begin
      if (take_rsp_valid) begin
        for (int i = 0; i < TrackDepth - 1; i++) begin
          track_slot_q[i] <= track_slot_q[i+1];
        end
      end
      if (take_push) begin
        track_slot_q[TrackW'(track_count_q)-TrackW'(take_rsp_valid)] <= take_req_i.slot;
      end
      track_count_q <= track_count_q + TrackW'(take_push) - TrackW'(take_rsp_valid);
    end
  end

  // BANK USE
  // A bank holds pages once a take names it, or as the first bank of a slot.
  // The mark is cleared when its request moves, after the gating check.
  logic [NumBanksF-1:0] used_q = '0;
  logic [NumBanksF-1:0][SlotW-1:0] used_slot_q = '0;
  logic [NumBanksF-1:0] live;
  logic [NumBanksF-1:0] live_chain;  // at or below the current index of an allocated slot
  logic [NumBanksF-1:0] member;
  logic [NumBanksF-1:0] twice;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanksF; b++) begin
      if (pwr_req[b] != req_q[b]) begin
        used_q[b] <= 1'b0;
      end
      if (take_rsp_valid && !take_rsp.cancel && (take_rsp.bank == BankW'(b))) begin
        used_q[b]      <= 1'b1;
        used_slot_q[b] <= rsp_slot;
      end
    end
  end

  always_comb begin
    member     = '0;
    twice      = '0;
    live_chain = '0;
    for (int b = 0; b < NumBanksF; b++) begin
      live[b] = used_q[b] && slot_alloc[used_slot_q[b]];
    end
    for (int s = 0; s < LiveSlots; s++) begin
      for (int i = 0; i < ChainLen; i++) begin
        if (i < int'(chain_len[s])) begin
          if (member[chain_bank[s][i]]) begin
            twice[chain_bank[s][i]] = 1'b1;
          end
          member[chain_bank[s][i]] = 1'b1;
          if (slot_alloc[s] && (ChainW'(i) <= chain_cur[s])) begin
            live_chain[chain_bank[s][i]] = 1'b1;
          end
        end
      end
      if (slot_alloc[s] && (chain_len[s] != '0)) begin
        live[chain_bank[s][0]] = 1'b1;
      end
    end
  end

  // PREVIOUS CLOCK
  always_ff @(posedge clk_i) begin
    req_q    <= pwr_req;
    ack_q    <= pwr_ack_i;
    idle_q   <= bank_idle_i;
    live_q   <= live;
    live_chain_q <= live_chain;
    member_q <= member;
  end

  // ENVIRONMENT
  // An acknowledge only moves towards the request of the clock before.
  m_ack_follows_req :
  assume property (@(posedge clk_i) init_q || (((pwr_ack_i ^ ack_q) & (pwr_ack_i ^ req_q)) == '0));
  m_alloc_free_slot :
  assume property (@(posedge clk_i)
      !alloc_valid_i || ((alloc_slot_i < SlotW'(LiveSlots)) &&
                         !allocated_q[alloc_slot_i[0]] && !releasing_q[alloc_slot_i[0]]));
  m_release_one :
  assume property (@(posedge clk_i)
      !release_valid_i || (!rel_busy_q && (release_slot_i < SlotW'(LiveSlots)) &&
                           releasing_q[release_slot_i[0]]));
  m_take_live_slot :
  assume property (@(posedge clk_i) !take_valid_i || (take_req_i.slot < SlotW'(LiveSlots)));
  m_quiet_reset :
  assume property (@(posedge clk_i)
      !init_q || (!alloc_valid_i && !release_valid_i && !take_valid_i));

  // PROPERTIES
  p_gating_rule :
  assert property (@(posedge clk_i)
      init_q || ((req_q & ~pwr_req & (live_chain_q | ~idle_q)) == '0));
  p_gating_pages_taken :
  assert property (@(posedge clk_i) init_q || ((req_q & ~pwr_req & live_q) == '0));
  p_used_in_live_chain :
  assert property (@(posedge clk_i) init_q || ((live & ~live_chain) == '0));
  p_rsp_from_chain :
  assert property (@(posedge clk_i)
      init_q || !take_rsp_valid || take_rsp.cancel ||
      ((chain_bank[rsp_slot[0]][take_rsp.chain] == take_rsp.bank) &&
       (chain_cur[rsp_slot[0]] == take_rsp.chain) && (take_rsp.chain < chain_len[rsp_slot[0]])));
  p_req_falls_after_ack :
  assert property (@(posedge clk_i) init_q || ((req_q & ~pwr_req & ~ack_q) == '0));
  p_req_rises_with_ack_low :
  assert property (@(posedge clk_i) init_q || ((~req_q & pwr_req & ack_q) == '0));
  p_one_chain_per_bank :
  assert property (@(posedge clk_i) init_q || (twice == '0));
  p_taken_from_pool :
  assert property (@(posedge clk_i) init_q || ((~req_q & pwr_req & member_q) == '0));
  p_returned_when_off :
  assert property (@(posedge clk_i) init_q || ((member_q & ~member & (pwr_req | pwr_ack_i)) == '0));
  p_rsp_after_req :
  assert property (@(posedge clk_i) init_q || !take_rsp_valid || (track_count_q != '0));

  // COVER
  c_used_bank_gated :
  cover property (@(posedge clk_i) !init_q && ((req_q & ~pwr_req & used_q) != '0));
  c_release_done :
  cover property (@(posedge clk_i) !init_q && release_done);
  c_unused_down :
  cover property (@(posedge clk_i) !init_q && ((member_q & ~member) != '0) && !release_done);
  c_late_wake :
  cover property (@(posedge clk_i) !init_q && late_wake);
  c_second_bank_page :
  cover property (@(posedge clk_i)
      !init_q && take_rsp_valid && !take_rsp.cancel && (take_rsp.chain == ChainW'(1)));

endmodule
