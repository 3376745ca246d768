// One decompressor lane: word gather, funnel shift and delta expansion.
module pdl_dcmp_lane
  import pdl_pkg::*;
#(
    parameter type desc_t = pdl_dcmp_desc_t,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter type fill_t = pdl_fill_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    input logic     data_valid_i,
    input brd_rsp_t data_i,

    output logic  fill_valid_o,
    output fill_t fill_o
);

  localparam int unsigned BufWords = 16;
  localparam int unsigned BufPtrW = $clog2(BufWords);
  localparam int unsigned BufCountW = $clog2(BufWords + 1);
  localparam int unsigned MaxWords = 3;
  localparam int unsigned WindowW = MaxWords * WordBits;  // 384
  localparam int unsigned CoarseStep = 16;
  localparam int unsigned CoarseW = MaxBlockBits + CoarseStep - 1;
  localparam int unsigned ShiftW = $clog2(WordBits);
  localparam int unsigned MaxR = 10;

  typedef struct packed {
    logic [$bits(desc_i.id)-1:0] id;
    logic                        bd10;
    logic [RW-1:0]               r;
  } expand_t;

  typedef struct packed {
    desc_t              desc;
    logic [BufPtrW-1:0] base;
  } pending_t;

  // WORD BUFFER
  logic     [ BufWords-1:0][WordBits-1:0] buf_q;
  logic     [ BufWords-1:0]               filled_q;
  logic     [ BufWords-1:0]               reserved_q;
  logic     [  BufPtrW-1:0]               alloc_ptr_q;
  logic     [BufCountW-1:0]               used_q;

  // PENDING BLOCKS
  logic                                   pq_full;
  logic                                   pq_empty;
  logic                                   pq_pop;
  pending_t                               pq_in;
  pending_t                               pq_head;
  logic                                   desc_fire;

  // Descriptors are refused during reset and in the first clock after it
  logic                                   run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign desc_ready_o = run_q && !pq_full && (used_q <= BufCountW'(BufWords - MaxWords));
  assign desc_fire    = desc_valid_i && desc_ready_o;
  assign pq_in.desc   = desc_i;
  assign pq_in.base   = alloc_ptr_q;

  // Occupancy is not needed, only full and empty
  /* verilator lint_off PINCONNECTEMPTY */
  pdl_fifo #(
      .Depth (8),
      .data_t(pending_t)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (desc_fire),
      .data_i (pq_in),
      .full_o (pq_full),
      .pop_i  (pq_pop),
      .data_o (pq_head),
      .empty_o(pq_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HEAD BLOCK READY
  logic [MaxWords-1:0][BufPtrW-1:0] head_slot;
  logic [MaxWords-1:0]              head_use;
  logic                             head_ready;

  always_comb begin
    head_ready = !pq_empty;
    for (int k = 0; k < MaxWords; k++) begin
      head_slot[k] = pq_head.base + BufPtrW'(k);
      head_use[k]  = (2'(k) < pq_head.desc.words);
      if (head_use[k] && !filled_q[head_slot[k]]) begin
        head_ready = 1'b0;
      end
    end
  end

  assign pq_pop = head_ready;

  always_ff @(posedge clk_i) begin
    if (data_valid_i) begin
      buf_q[BufPtrW'(data_i.tag)] <= data_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q    <= '0;
      reserved_q  <= '0;
      alloc_ptr_q <= '0;
      used_q      <= '0;
    end else begin
      if (pq_pop) begin
        for (int k = 0; k < MaxWords; k++) begin
          if (head_use[k]) begin
            filled_q[head_slot[k]]   <= 1'b0;
            reserved_q[head_slot[k]] <= 1'b0;
          end
        end
      end
      if (data_valid_i) begin
        filled_q[BufPtrW'(data_i.tag)] <= 1'b1;
      end
      if (desc_fire) begin
        for (int k = 0; k < MaxWords; k++) begin
          if (2'(k) < desc_i.words) begin
            reserved_q[alloc_ptr_q+BufPtrW'(k)] <= 1'b1;
          end
        end
        alloc_ptr_q <= alloc_ptr_q + BufPtrW'(desc_i.words);
      end
      used_q <= used_q + (desc_fire ? BufCountW'(desc_i.words) : '0) -
                (pq_pop ? BufCountW'(pq_head.desc.words) : '0);
    end
  end

  // STAGE 1: WORD WINDOW
  logic                  s1_valid_q;
  logic    [WindowW-1:0] s1_window_q;
  logic    [ ShiftW-1:0] s1_first_q;
  expand_t               s1_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pq_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pq_pop) begin
      for (int k = 0; k < MaxWords; k++) begin
        s1_window_q[k*WordBits+:WordBits] <= buf_q[head_slot[k]];
      end
      s1_first_q <= pq_head.desc.first_bit;
      s1_desc_q.id   <= pq_head.desc.id;
      s1_desc_q.bd10 <= pq_head.desc.bd10;
      s1_desc_q.r    <= pq_head.desc.r;
    end
  end

  // STAGE 2: COARSE SHIFT BY 16-BIT STEPS
  logic                  s2_valid_q;
  logic    [CoarseW-1:0] s2_bits_q;
  logic    [        3:0] s2_fine_q;
  expand_t               s2_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_bits_q <= CoarseW'(s1_window_q >> {s1_first_q[ShiftW-1:4], 4'b0000});
    s2_fine_q <= s1_first_q[3:0];
    s2_desc_q <= s1_desc_q;
  end

  // STAGE 3: FINE SHIFT
  logic                       s3_valid_q;
  logic    [MaxBlockBits-1:0] s3_bits_q;
  expand_t                    s3_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_bits_q <= MaxBlockBits'(s2_bits_q >> s2_fine_q);
    s3_desc_q <= s2_desc_q;
  end

  // STAGE 4: FIELD SELECT
  logic [     SampleW-1:0]              s3_min;
  logic [BlockSamples-1:0][SampleW-1:0] s3_delta;

  always_comb begin
    logic [SampleW-1:0] mask;
    mask     = SampleW'((11'd1 << s3_desc_q.r) - 11'd1);
    s3_min   = s3_desc_q.bd10 ? s3_bits_q[SampleW-1:0] : {2'b00, s3_bits_q[7:0]};
    s3_delta = '0;
    for (int rv = 0; rv <= MaxR; rv++) begin
      if (s3_desc_q.r == RW'(rv)) begin
        for (int k = 0; k < BlockSamples; k++) begin
          if (s3_desc_q.bd10) begin
            s3_delta[k] = s3_bits_q[10+k*rv+:SampleW] & mask;
          end else begin
            s3_delta[k] = s3_bits_q[8+k*rv+:SampleW] & mask;
          end
        end
      end
    end
  end

  logic                                        s4_valid_q;
  logic [            SampleW-1:0]              s4_min_q;
  logic [       BlockSamples-1:0][SampleW-1:0] s4_delta_q;
  logic [$bits(s3_desc_q.id)-1:0]              s4_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_min_q   <= s3_min;
    s4_delta_q <= s3_delta;
    s4_id_q    <= s3_desc_q.id;
  end

  // STAGE 5: SAMPLES
  logic  fill_valid_q;
  fill_t fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_q.id <= s4_id_q;
    for (int k = 0; k < BlockSamples; k++) begin
      fill_q.samples[k] <= s4_min_q + s4_delta_q[k];
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_o       = fill_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_o |=> desc_valid_i && $stable(
      desc_i
  ));
  a_desc_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_i.words != 2'd0);
  a_data_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid_i |-> reserved_q[BufPtrW'(data_i.tag)]);
  a_one_rsp_per_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid_i |-> !filled_q[BufPtrW'(data_i.tag)]);
  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= BufCountW'(BufWords));
  a_used_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == BufCountW'($countones(
      reserved_q
  )));
  a_r_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> s3_desc_q.r <= (s3_desc_q.bd10 ? RW'(10) : RW'(8)));
`endif

endmodule
