// One locator lane: block to table word, prefix-sum resolver and word reads.
module pdl_loc_lane
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type miss_t = pdl_miss_t,
    parameter type desc_t = pdl_dcmp_desc_t,
    parameter type brd_req_t = pdl_brd_req_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter int unsigned TableIdW = 2,
    parameter int unsigned LaneIdW = 1,
    localparam int unsigned NumLanes = Cfg.NumLookupBanks
) (
    input logic clk_i,
    input logic rst_ni,

    input pdl_ctu_e                                         ctu_size_i,
    input logic                                             bd10_i,
    input logic     [         9:0]                          row_words_i,
    input logic     [NumSlots-1:0][ChainLen-1:0][BankW-1:0] chain_bank_i,

    // Misses from the lookup bank
    input  logic  miss_valid_i,
    output logic  miss_ready_o,
    input  miss_t miss_i,

    // Address-word cache probe
    output logic                  probe_valid_o,
    output logic [     SlotW-1:0] probe_slot_o,
    output logic [TableWordW-1:0] probe_index_o,
    input  logic                  probe_done_i,
    input  logic                  probe_hit_i,
    input  logic                  probe_now_i,
    input  logic [   LaneIdW-1:0] probe_ref_lane_i,
    input  logic [  TableIdW-1:0] probe_ref_id_i,
    input  logic [  WordBits-1:0] now_data_i,
    input  logic [  WordBits-1:0] hit_data_i,

    // Table read responses of every lane
    input logic     [NumLanes-1:0] table_rsp_valid_i,
    input brd_rsp_t [NumLanes-1:0] table_rsp_i,

    // Data word reads
    output logic     data_valid_o,
    input  logic     data_ready_i,
    output brd_req_t data_o,

    // Block descriptors
    output logic  desc_valid_o,
    input  logic  desc_ready_i,
    output desc_t desc_o,

    // Work in flight, per slot
    output logic             accept_o,
    output logic [SlotW-1:0] accept_slot_o,
    output logic             done_o,
    output logic [SlotW-1:0] done_slot_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned MissIdW = $bits(miss_i.id);
  localparam int unsigned BlockIdxW = 5;
  localparam int unsigned OffsetBits = bank_offset_bits(Cfg);
  localparam int unsigned PageAddrW = OffsetBits - $clog2(PageBits);
  localparam int unsigned PageOffW = $clog2(PageBits);  // 15
  localparam int unsigned StreamW = PageOffW + 1;  // first page plus the spill
  localparam int unsigned VWordW = StreamW - $clog2(WordBits);
  localparam int unsigned PartialW = 7;
  localparam int unsigned PrefixW = 8;
  localparam int unsigned MaxWords = 3;

  // Waiting block, with its group word or the read that brings it
  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [MissIdW-1:0]    id;
    logic                  bd10;
    logic [BlockIdxW-1:0]  j;
    logic [TableWordW-1:0] index;
    logic                  have;
    logic [LaneIdW-1:0]    ref_lane;
    logic [TableIdW-1:0]   ref_id;
    logic [WordBits-1:0]   data;
  } entry_t;

  typedef struct packed {
    logic [SlotW-1:0]                   slot;
    logic [1:0]                         words;
    logic [MaxWords-1:0][BankW-1:0]     bank;
    logic [MaxWords-1:0][WordAddrW-1:0] addr;
  } reads_t;

  typedef enum logic [2:0] {
    SuccNone,
    SuccReq,
    SuccHit,
    SuccWait,
    SuccHave
  } succ_e;

  function automatic logic rsp_match(logic [NumLanes-1:0] valid, brd_rsp_t [NumLanes-1:0] rsp,
                                     logic [LaneIdW-1:0] lane, logic [TableIdW-1:0] id);
    return valid[lane] && (TableIdW'(rsp[lane].tag) == id);
  endfunction

  // FRONT END
  logic                  c_valid_q;
  logic [     SlotW-1:0] c_slot_q;
  logic [   MissIdW-1:0] c_id_q;
  logic [ BlockIdxW-1:0] c_j_q;
  logic [TableWordW-1:0] c_index_q;
  logic                  c_take;

  pdl_loc_map #(
      .miss_t(miss_t)
  ) u_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctu_size_i   (ctu_size_i),
      .row_words_i  (row_words_i),
      .miss_valid_i (miss_valid_i),
      .miss_ready_o (miss_ready_o),
      .miss_i       (miss_i),
      .key_valid_o  (c_valid_q),
      .key_take_i   (c_take),
      .key_slot_o   (c_slot_q),
      .key_id_o     (c_id_q),
      .key_j_o      (c_j_q),
      .key_index_o  (c_index_q),
      .accept_o     (accept_o),
      .accept_slot_o(accept_slot_o)
  );

  // PROBE
  logic                   r4_valid_q;
  logic  [     SlotW-1:0] r4_slot_q;
  logic  [TableWordW-1:0] r4_succ_index_q;
  succ_e                  r4_succ_q;
  logic                   queue_room;
  logic                   succ_req;

  assign succ_req      = r4_valid_q && (r4_succ_q == SuccReq);
  assign probe_valid_o = succ_req || (c_valid_q && queue_room);
  assign probe_slot_o  = succ_req ? r4_slot_q : c_slot_q;
  assign probe_index_o = succ_req ? r4_succ_index_q : c_index_q;
  assign c_take        = !succ_req && c_valid_q && queue_room && probe_done_i;

  // Probe result, one clock later
  logic   p_valid_q;
  logic   p_hit_q;
  entry_t p_entry_q;
  entry_t p_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= c_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_take) begin
      p_hit_q            <= probe_hit_i;
      p_entry_q.slot     <= c_slot_q;
      p_entry_q.id       <= c_id_q;
      p_entry_q.bd10     <= bd10_i;
      p_entry_q.j        <= c_j_q;
      p_entry_q.index    <= c_index_q;
      p_entry_q.have     <= probe_now_i;
      p_entry_q.ref_lane <= probe_ref_lane_i;
      p_entry_q.ref_id   <= probe_ref_id_i;
      p_entry_q.data     <= now_data_i;
    end
  end

  always_comb begin
    p_entry = p_entry_q;
    if (p_hit_q) begin
      p_entry.have = 1'b1;
      p_entry.data = hit_data_i;
    end else if (!p_entry_q.have && rsp_match(
            table_rsp_valid_i, table_rsp_i, p_entry_q.ref_lane, p_entry_q.ref_id
        )) begin
      p_entry.have = 1'b1;
      p_entry.data = table_rsp_i[p_entry_q.ref_lane].data;
    end
  end

  // WAITING BLOCKS
  entry_t [ QueueDepth-1:0] queue_q;
  logic   [  QueuePtrW-1:0] wr_ptr_q;
  logic   [  QueuePtrW-1:0] rd_ptr_q;
  logic   [QueueCountW-1:0] count_q;
  logic                     queue_pop;
  // The head leaves the queue only with its word, so its read reference is not read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                   head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     adv;

  assign head       = queue_q[rd_ptr_q];
  assign queue_room = (count_q + QueueCountW'(p_valid_q)) < QueueCountW'(QueueDepth);
  assign queue_pop  = adv && (count_q != '0) && head.have;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (p_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + QueueCountW'(p_valid_q) - QueueCountW'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < QueueDepth; e++) begin
      if (!queue_q[e].have && rsp_match(
              table_rsp_valid_i, table_rsp_i, queue_q[e].ref_lane, queue_q[e].ref_id
          )) begin
        queue_q[e].have <= 1'b1;
        queue_q[e].data <= table_rsp_i[queue_q[e].ref_lane].data;
      end
    end
    if (p_valid_q) begin
      queue_q[wr_ptr_q] <= p_entry;
    end
  end

  // RESOLVER STAGE 1: MASKED R AND BLOCK SIZE
  logic                                 r1_valid_q;
  logic [      SlotW-1:0]               r1_slot_q;
  logic [    MissIdW-1:0]               r1_id_q;
  logic                                 r1_bd10_q;
  logic [  BlockIdxW-1:0]               r1_j_q;
  logic [   BitAddrW-1:0]               r1_start_q;
  logic [GroupBlocks-1:0][      RW-1:0] r1_r_q;
  logic [ TableWordW-1:0]               r1_succ_index_q;
  logic [            3:0][PartialW-1:0] r1_partial;
  logic [         RW-1:0]               r1_rj;
  logic [   BlkSizeW-1:0]               r1_size;
  logic [            7:0]               r1_jbd;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      r1_partial[g] = '0;
      for (int k = 6 * g; k < 6 * g + 6; k++) begin
        if (BlockIdxW'(k) < r1_j_q) begin
          r1_partial[g] = r1_partial[g] + PartialW'(r1_r_q[k]);
        end
      end
    end
    r1_rj   = r1_r_q[r1_j_q];
    r1_size = (r1_bd10_q ? BlkSizeW'(10) : BlkSizeW'(8)) + {r1_rj, 4'b0000};
    r1_jbd  = {r1_j_q, 3'b000} + (r1_bd10_q ? {2'b00, r1_j_q, 1'b0} : 8'd0);
  end

  // RESOLVER STAGE 2: PREFIX SUM
  logic                                r2_valid_q;
  logic [     SlotW-1:0]               r2_slot_q;
  logic [   MissIdW-1:0]               r2_id_q;
  logic                                r2_bd10_q;
  logic [        RW-1:0]               r2_rj_q;
  logic [  BitAddrW-1:0]               r2_start_q;
  logic [TableWordW-1:0]               r2_succ_index_q;
  logic [           3:0][PartialW-1:0] r2_partial_q;
  logic [  BlkSizeW-1:0]               r2_size_q;
  logic [           7:0]               r2_jbd_q;
  logic [   PrefixW-1:0]               r2_prefix;
  logic [   StreamW-1:0]               r2_base;

  assign r2_prefix = PrefixW'(r2_partial_q[0]) + PrefixW'(r2_partial_q[1]) +
                     PrefixW'(r2_partial_q[2]) + PrefixW'(r2_partial_q[3]);
  assign r2_base = StreamW'(r2_start_q[PageOffW-1:0]) + StreamW'(r2_jbd_q);

  // RESOLVER STAGE 3: BLOCK START AND END IN THE STREAM
  logic                       r3_valid_q;
  logic [          SlotW-1:0] r3_slot_q;
  logic [        MissIdW-1:0] r3_id_q;
  logic                       r3_bd10_q;
  logic [             RW-1:0] r3_rj_q;
  logic [BitAddrW-1:PageOffW] r3_page_q;
  logic [     TableWordW-1:0] r3_succ_index_q;
  logic [        PrefixW-1:0] r3_prefix_q;
  logic [        StreamW-1:0] r3_base_q;
  logic [       BlkSizeW-1:0] r3_size_q;
  logic [        StreamW-1:0] r3_first;
  logic [        StreamW-1:0] r3_stop;
  logic                       r3_spill;

  assign r3_first = r3_base_q + StreamW'({r3_prefix_q, 4'b0000});
  assign r3_stop  = r3_base_q + StreamW'({r3_prefix_q, 4'b0000}) + StreamW'(r3_size_q);
  assign r3_spill = r3_stop > StreamW'(PageBits);

  // RESOLVER STAGE 4: WORDS AND PAGES
  logic   [        MissIdW-1:0] r4_id_q;
  logic                         r4_bd10_q;
  logic   [             RW-1:0] r4_rj_q;
  logic   [BitAddrW-1:PageOffW] r4_page_q;  // chain and page of the group start
  logic   [        StreamW-1:0] r4_first_q;
  logic   [        StreamW-1:0] r4_stop_q;
  logic                         r4_spill_q;
  logic   [BitAddrW-1:PageOffW] r4_succ_page_q;
  logic   [        LaneIdW-1:0] r4_ref_lane_q;
  logic   [       TableIdW-1:0] r4_ref_id_q;
  logic   [         VWordW-1:0] r4_word_first;
  logic   [                1:0] r4_words;
  reads_t                       r4_reads;

  always_comb begin
    logic [VWordW-1:0]    vword;
    logic [ChainW-1:0]    chain;
    logic [PageAddrW-1:0] page;
    r4_word_first = r4_first_q[StreamW-1:$clog2(WordBits)];
    r4_words = 2'(r4_stop_q[StreamW-1:$clog2(WordBits)] - r4_word_first) +
        2'(|r4_stop_q[$clog2(WordBits)-1:0]);
    r4_reads.slot = r4_slot_q;
    r4_reads.words = r4_words;
    for (int k = 0; k < MaxWords; k++) begin
      vword = r4_word_first + VWordW'(k);
      if (vword[VWordW-1]) begin
        chain = r4_succ_page_q[OffsetBits+:ChainW];
        page  = r4_succ_page_q[PageOffW+:PageAddrW];
      end else begin
        chain = r4_page_q[OffsetBits+:ChainW];
        page  = r4_page_q[PageOffW+:PageAddrW];
      end
      r4_reads.bank[k] = chain_bank_i[r4_slot_q][chain];
      r4_reads.addr[k] = WordAddrW'({page, vword[VWordW-2:0]});
    end
  end

  // RESOLVER OUTPUT
  logic   r5_valid_q;
  desc_t  r5_desc_q;
  reads_t r5_reads_q;
  logic   desc_fire;
  logic   rq_full;
  logic   rq_empty;
  reads_t rq_head;
  logic   data_last;

  assign desc_fire = desc_valid_o && desc_ready_i;
  assign adv = (!r5_valid_q || desc_fire) && !(r4_valid_q && r4_spill_q && r4_succ_q != SuccHave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r4_valid_q <= 1'b0;
      r5_valid_q <= 1'b0;
      r4_succ_q  <= SuccNone;
    end else begin
      if (adv) begin
        r1_valid_q <= queue_pop;
        r2_valid_q <= r1_valid_q;
        r3_valid_q <= r2_valid_q;
        r4_valid_q <= r3_valid_q;
        r5_valid_q <= r4_valid_q;
        r4_succ_q  <= (r3_valid_q && r3_spill) ? SuccReq : SuccNone;
      end else begin
        if (desc_fire) begin
          r5_valid_q <= 1'b0;
        end
        unique case (r4_succ_q)
          SuccReq: begin
            if (probe_done_i) begin
              r4_succ_q <= probe_hit_i ? SuccHit : (probe_now_i ? SuccHave : SuccWait);
            end
          end
          SuccHit: r4_succ_q <= SuccHave;
          SuccWait: begin
            if (rsp_match(table_rsp_valid_i, table_rsp_i, r4_ref_lane_q, r4_ref_id_q)) begin
              r4_succ_q <= SuccHave;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // The successor word is needed only for the few blocks that run past the
  // first page, so it is probed from stage 4 and the resolver waits for it.
  always_ff @(posedge clk_i) begin
    if (!adv) begin
      unique case (r4_succ_q)
        SuccReq: begin
          r4_ref_lane_q  <= probe_ref_lane_i;
          r4_ref_id_q    <= probe_ref_id_i;
          r4_succ_page_q <= now_data_i[BitAddrW-1:PageOffW];
        end
        SuccHit:  r4_succ_page_q <= hit_data_i[BitAddrW-1:PageOffW];
        SuccWait: r4_succ_page_q <= table_rsp_i[r4_ref_lane_q].data[BitAddrW-1:PageOffW];
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      r1_slot_q           <= head.slot;
      r1_id_q             <= head.id;
      r1_bd10_q           <= head.bd10;
      r1_j_q              <= head.j;
      r1_start_q          <= head.data[BitAddrW-1:0];
      r1_r_q              <= head.data[WordBits-1:BitAddrW];
      r1_succ_index_q     <= head.index + 1'b1;

      r2_slot_q           <= r1_slot_q;
      r2_id_q             <= r1_id_q;
      r2_bd10_q           <= r1_bd10_q;
      r2_rj_q             <= r1_rj;
      r2_start_q          <= r1_start_q;
      r2_succ_index_q     <= r1_succ_index_q;
      r2_partial_q        <= r1_partial;
      r2_size_q           <= r1_size;
      r2_jbd_q            <= r1_jbd;

      r3_slot_q           <= r2_slot_q;
      r3_id_q             <= r2_id_q;
      r3_bd10_q           <= r2_bd10_q;
      r3_rj_q             <= r2_rj_q;
      r3_page_q           <= r2_start_q[BitAddrW-1:PageOffW];
      r3_succ_index_q     <= r2_succ_index_q;
      r3_prefix_q         <= r2_prefix;
      r3_base_q           <= r2_base;
      r3_size_q           <= r2_size_q;

      r4_slot_q           <= r3_slot_q;
      r4_id_q             <= r3_id_q;
      r4_bd10_q           <= r3_bd10_q;
      r4_rj_q             <= r3_rj_q;
      r4_page_q           <= r3_page_q;
      r4_succ_index_q     <= r3_succ_index_q;
      r4_first_q          <= r3_first;
      r4_stop_q           <= r3_stop;
      r4_spill_q          <= r3_spill;

      r5_desc_q.id        <= r4_id_q;
      r5_desc_q.bd10      <= r4_bd10_q;
      r5_desc_q.r         <= r4_rj_q;
      r5_desc_q.first_bit <= r4_first_q[6:0];
      r5_desc_q.words     <= r4_words;
      r5_reads_q          <= r4_reads;
    end
  end

  // DESCRIPTORS
  assign desc_valid_o = r5_valid_q && !rq_full;
  assign desc_o       = r5_desc_q;

  // WORD READS
  logic [         1:0] word_q;
  logic [ReadTagW-1:0] tag_q;

  /* verilator lint_off PINCONNECTEMPTY */
  pdl_fifo #(
      .Depth (2),
      .data_t(reads_t)
  ) u_reads (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (desc_fire),
      .data_i (r5_reads_q),
      .full_o (rq_full),
      .pop_i  (data_valid_o && data_ready_i && data_last),
      .data_o (rq_head),
      .empty_o(rq_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign data_valid_o = !rq_empty;
  assign data_last    = (word_q == rq_head.words - 2'd1);
  assign data_o.bank  = rq_head.bank[word_q];
  assign data_o.addr  = rq_head.addr[word_q];
  assign data_o.tag   = tag_q;
  assign done_o       = data_valid_o && data_ready_i && data_last;
  assign done_slot_o  = rq_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      tag_q  <= '0;
    end else if (data_valid_o && data_ready_i) begin
      word_q <= data_last ? 2'd0 : word_q + 2'd1;
      tag_q  <= tag_q + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ));
  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ));
  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p_valid_q |-> count_q < QueueCountW'(QueueDepth));
  a_words_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r4_valid_q |-> r4_words != 2'd0);
  a_one_page_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r4_valid_q |-> r4_stop_q <= StreamW'(PageBits + GroupBlocks * MaxBlockBits));
  a_successor_next_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r4_valid_q && r4_spill_q && r4_succ_q == SuccHave |->
      r4_succ_page_q != r4_page_q);
`endif

endmodule
