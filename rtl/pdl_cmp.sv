// Compresses one 4x4 block per clock into its minimum and packed deltas.
module pdl_cmp
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type wr_beat_t = pdl_wr_beat_t,
    parameter type cblk_t = pdl_cblk_t
) (
    input  logic     clk_i,
    // Waived because the assertions' disable clause samples the reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     bd10_i,
    input  logic     hold_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  wr_beat_t in_beat_i,
    output logic     beat_accepted_o,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output cblk_t    out_blk_o,

    // Beats of a slot that leaves ALLOCATED are discarded here, so a release
    // never waits behind a stalled packer.
    input logic [NumSlots-1:0] slot_alloc_i
);

  localparam int unsigned NumStages = 5;
  localparam int unsigned DeltaBits = BlockSamples * SampleW;  // 160
  localparam int unsigned MaxR = SampleW;
  localparam bit HasBd10 = (Cfg.MaxBitDepth > 8);

  typedef logic [BlockSamples-1:0][SampleW-1:0] samples_t;

  typedef struct packed {
    logic             commit;
    logic [CtxW-1:0]  ctx;
    logic [SlotW-1:0] slot;
    pdl_plane_e       plane;
    logic [BlkXW-1:0] x;
    logic [BlkYW-1:0] y;
    logic             bd10;
  } tag_t;

  // PIPELINE CONTROL
  logic                                run_q;
  logic     [NumStages-1:0]            valid_q;
  logic     [NumStages-1:0]            load;
  logic                                accept;
  logic     [NumStages-1:0]            live_q;  // the beat's slot was ALLOCATED while it was here
  logic     [NumStages-1:0]            kill;
  logic     [NumStages-1:0]            keep;
  logic     [NumStages-1:0][SlotW-1:0] stage_slot;

  // SKID REGISTER
  // The port's ready comes from flops only, so a beat accepted in a clock where stage A
  // cannot load waits here, and the port closes until it has moved on.
  logic                                skid_valid_q;
  logic                                skid_live_q;
  wr_beat_t                            skid_beat_q;
  logic                                skid_kill;
  logic                                src_valid;
  logic                                src_live;
  wr_beat_t                            src_beat;

  assign skid_kill = skid_valid_q && skid_live_q && !slot_alloc_i[skid_beat_q.slot];
  assign src_valid = skid_valid_q ? !skid_kill : accept;
  assign src_live = skid_valid_q ? (skid_live_q || slot_alloc_i[skid_beat_q.slot]) :
      slot_alloc_i[in_beat_i.slot];
  assign src_beat = skid_valid_q ? skid_beat_q : in_beat_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_live_q  <= 1'b0;
    end else if (skid_valid_q) begin
      if (load[0] || skid_kill) begin
        skid_valid_q <= 1'b0;
      end else begin
        skid_live_q <= src_live;
      end
    end else if (accept && !load[0]) begin
      skid_valid_q <= 1'b1;
      skid_live_q  <= src_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !load[0]) begin
      skid_beat_q <= in_beat_i;
    end
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      kill[s] = valid_q[s] && live_q[s] && !slot_alloc_i[stage_slot[s]];
      keep[s] = valid_q[s] && !kill[s];
    end
  end

  always_comb begin
    load[NumStages-1] = !valid_q[NumStages-1] || out_ready_i;
    for (int s = NumStages - 2; s >= 0; s--) begin
      load[s] = !valid_q[s] || load[s+1];
    end
  end

  assign in_ready_o      = run_q && !hold_i && !skid_valid_q;
  assign accept          = in_valid_i && in_ready_o;
  assign beat_accepted_o = accept;

  // The write port stays closed in the first clock after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      valid_q <= '0;
      live_q  <= '0;
    end else begin
      run_q <= 1'b1;
      if (load[0]) begin
        valid_q[0] <= src_valid;
        live_q[0]  <= src_live;
      end else begin
        valid_q[0] <= keep[0];
        live_q[0]  <= live_q[0] || slot_alloc_i[stage_slot[0]];
      end
      for (int s = 1; s < NumStages; s++) begin
        if (load[s]) begin
          valid_q[s] <= keep[s-1];
          live_q[s]  <= live_q[s-1] || slot_alloc_i[stage_slot[s-1]];
        end else begin
          valid_q[s] <= keep[s];
          live_q[s]  <= live_q[s] || slot_alloc_i[stage_slot[s]];
        end
      end
    end
  end

  // STAGE A: INPUT AND MASK
  tag_t     tag_a_q;
  samples_t samples_a_q;
  logic     bd10_in;

  assign bd10_in = HasBd10 && bd10_i;

  always_ff @(posedge clk_i) begin
    if (load[0] && src_valid) begin
      tag_a_q <= '{
          commit: src_beat.commit,
          ctx: src_beat.ctx,
          slot: src_beat.slot,
          plane: src_beat.plane,
          x: src_beat.x,
          y: src_beat.y,
          bd10: bd10_in
      };
      for (int i = 0; i < BlockSamples; i++) begin
        samples_a_q[i] <= bd10_in ? src_beat.samples[i] : {2'b00, src_beat.samples[i][7:0]};
      end
    end
  end

  // STAGE B: MIN AND MAX TREES
  logic     [SampleW-1:0] min_b;
  logic     [SampleW-1:0] max_b;
  tag_t                   tag_b_q;
  samples_t               samples_b_q;
  logic     [SampleW-1:0] min_b_q;
  logic     [SampleW-1:0] max_b_q;

  always_comb begin
    logic [7:0][SampleW-1:0] min_l1, max_l1;
    logic [3:0][SampleW-1:0] min_l2, max_l2;
    logic [1:0][SampleW-1:0] min_l3, max_l3;
    for (int i = 0; i < 8; i++) begin
      min_l1[i] = (samples_a_q[2*i] < samples_a_q[2*i+1]) ? samples_a_q[2*i] : samples_a_q[2*i+1];
      max_l1[i] = (samples_a_q[2*i] < samples_a_q[2*i+1]) ? samples_a_q[2*i+1] : samples_a_q[2*i];
    end
    for (int i = 0; i < 4; i++) begin
      min_l2[i] = (min_l1[2*i] < min_l1[2*i+1]) ? min_l1[2*i] : min_l1[2*i+1];
      max_l2[i] = (max_l1[2*i] > max_l1[2*i+1]) ? max_l1[2*i] : max_l1[2*i+1];
    end
    for (int i = 0; i < 2; i++) begin
      min_l3[i] = (min_l2[2*i] < min_l2[2*i+1]) ? min_l2[2*i] : min_l2[2*i+1];
      max_l3[i] = (max_l2[2*i] > max_l2[2*i+1]) ? max_l2[2*i] : max_l2[2*i+1];
    end
    min_b = (min_l3[0] < min_l3[1]) ? min_l3[0] : min_l3[1];
    max_b = (max_l3[0] > max_l3[1]) ? max_l3[0] : max_l3[1];
  end

  always_ff @(posedge clk_i) begin
    if (load[1] && valid_q[0]) begin
      tag_b_q     <= tag_a_q;
      samples_b_q <= samples_a_q;
      min_b_q     <= min_b;
      max_b_q     <= max_b;
    end
  end

  // STAGE C: RANGE WIDTH AND DELTAS
  logic     [SampleW-1:0] range_c;
  logic     [     RW-1:0] r_c;
  samples_t               deltas_c;
  tag_t                   tag_c_q;
  samples_t               deltas_c_q;
  logic     [SampleW-1:0] min_c_q;
  logic     [     RW-1:0] r_c_q;

  assign range_c = max_b_q - min_b_q;

  always_comb begin
    r_c = '0;
    for (int b = 0; b < SampleW; b++) begin
      if (range_c[b]) begin
        r_c = RW'(b + 1);
      end
    end
    for (int i = 0; i < BlockSamples; i++) begin
      deltas_c[i] = samples_b_q[i] - min_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[2] && valid_q[1]) begin
      tag_c_q    <= tag_b_q;
      deltas_c_q <= deltas_c;
      min_c_q    <= min_b_q;
      r_c_q      <= tag_b_q.commit ? '0 : r_c;
    end
  end

  // STAGE D: DELTA LAYOUT PER R
  logic [       MaxR:0][DeltaBits-1:0] layout_d;
  logic [DeltaBits-1:0]                packed_d;
  tag_t                                tag_d_q;
  logic [DeltaBits-1:0]                packed_d_q;
  logic [  SampleW-1:0]                min_d_q;
  logic [       RW-1:0]                r_d_q;

  always_comb begin
    layout_d = '0;
    for (int w = 1; w <= MaxR; w++) begin
      for (int j = 0; j < BlockSamples; j++) begin
        for (int k = 0; k < w; k++) begin
          layout_d[w][j*w+k] = deltas_c_q[j][k];
        end
      end
    end
    packed_d = layout_d[r_c_q];
  end

  always_ff @(posedge clk_i) begin
    if (load[3] && valid_q[2]) begin
      tag_d_q    <= tag_c_q;
      packed_d_q <= tag_c_q.commit ? '0 : packed_d;
      min_d_q    <= tag_c_q.commit ? '0 : min_c_q;
      r_d_q      <= r_c_q;
    end
  end

  // STAGE E: PLACE M AND DELTAS
  logic  [MaxBlockBits-1:0] bits_e;
  logic  [    BlkSizeW-1:0] size_e;
  cblk_t                    blk_e_q;

  always_comb begin
    if (tag_d_q.bd10) begin
      bits_e = {packed_d_q, min_d_q};
    end else begin
      bits_e = MaxBlockBits'({packed_d_q, min_d_q[7:0]});
    end
    size_e = BlkSizeW'(tag_d_q.bd10 ? 10 : 8) + {r_d_q, 4'b0000};
    if (tag_d_q.commit) begin
      size_e = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[4] && valid_q[3]) begin
      blk_e_q.commit <= tag_d_q.commit;
      blk_e_q.ctx    <= tag_d_q.ctx;
      blk_e_q.slot   <= tag_d_q.slot;
      blk_e_q.plane  <= tag_d_q.plane;
      blk_e_q.x      <= tag_d_q.x;
      blk_e_q.y      <= tag_d_q.y;
      blk_e_q.r      <= r_d_q;
      blk_e_q.size   <= size_e;
      blk_e_q.bits   <= bits_e;
    end
  end

  assign out_valid_o = valid_q[NumStages-1];
  assign out_blk_o = blk_e_q;

  // STAGE SLOTS
  assign stage_slot[0] = tag_a_q.slot;
  assign stage_slot[1] = tag_b_q.slot;
  assign stage_slot[2] = tag_c_q.slot;
  assign stage_slot[3] = tag_d_q.slot;
  assign stage_slot[4] = blk_e_q.slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_closed_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o);
  a_hold_closes_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !in_ready_o);
  a_skid_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !skid_valid_q);
  a_skid_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q && load[0] |=> !skid_valid_q);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !kill[NumStages-1] |=> out_valid_o && $stable(
      out_blk_o
  ));
  a_size_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_blk_o.size <= BlkSizeW'(MaxBlockBits));
  a_r_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_blk_o.r <= RW'(HasBd10 ? 10 : 8));
  a_bits_above_size_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_blk_o.bits >> out_blk_o.size) == '0);
`endif

endmodule
