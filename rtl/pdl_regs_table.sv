// Picture table with committed rows, watermarks and the release sequencer.
module pdl_regs_table
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [RowW-1:0] height_ctus_i,

    // Commands from the register block
    input logic             alloc_cmd_i,
    input logic             release_cmd_i,
    input logic [SlotW-1:0] cmd_slot_i,

    // Slot status
    output pdl_slot_e [NumSlots-1:0]           slot_state_o,
    output logic      [NumSlots-1:0]           slot_alloc_o,
    output logic      [NumSlots-1:0][RowW-1:0] watermark_o,
    output logic      [NumSlots-1:0]           slot_complete_o,

    // Row commits and queries
    input  logic             commit_valid_i,
    input  logic [SlotW-1:0] commit_slot_i,
    input  logic [ RowW-1:0] commit_row_i,
    input  logic [SlotW-1:0] row_query_slot_i,
    input  logic [ RowW-1:0] row_query_row_i,
    output logic             row_query_committed_o,

    // Allocation
    output logic             alloc_valid_o,
    output logic [SlotW-1:0] alloc_slot_o,

    // Release sequence
    input  logic [NumSlots-1:0] pack_idle_i,
    input  logic [NumSlots-1:0] rc_idle_i,
    input  logic [NumSlots-1:0] loc_idle_i,
    output logic                inval_valid_o,
    output logic [   SlotW-1:0] inval_slot_o,
    input  logic                rc_inval_done_i,
    input  logic                loc_inval_done_i,
    output logic                pwr_release_valid_o,
    output logic [   SlotW-1:0] pwr_release_slot_o,
    input  logic                pwr_release_done_i,
    output logic                release_done_o,
    output logic [   SlotW-1:0] release_done_slot_o
);

  // Rows of the tallest picture at the smallest CTU
  localparam int unsigned NumRows = (Cfg.MaxHeight + 15) / 16;
  localparam int unsigned RowIndexW = $clog2(NumRows);
  localparam int unsigned QueueCountW = $clog2(NumSlots + 1);

  typedef enum logic [1:0] {
    SeqIdle  = 2'd0,
    SeqDrain = 2'd1,
    SeqInval = 2'd2,
    SeqPower = 2'd3
  } seq_state_e;

  pdl_slot_e  [   NumSlots-1:0]              state_q;
  logic       [   NumSlots-1:0][NumRows-1:0] committed_q;
  logic       [   NumSlots-1:0][   RowW-1:0] watermark_q;
  logic       [   NumSlots-1:0]              advance;

  seq_state_e                                seq_q;
  logic                                      rc_done_q;
  logic                                      loc_done_q;
  logic                                      queue_empty;
  logic                                      queue_full;
  logic       [QueueCountW-1:0]              unused_queue_count;
  logic       [      SlotW-1:0]              head_slot;
  logic                                      head_idle;
  logic                                      inval_done;
  logic                                      seq_finish;

  logic                                      alloc_valid_q;
  logic       [      SlotW-1:0]              alloc_slot_q;

  // ROW BITMAP READS
  function automatic logic row_bit(logic [NumRows-1:0] rows, logic [RowW-1:0] row);
    return (32'(row) < NumRows) ? rows[row[RowIndexW-1:0]] : 1'b0;
  endfunction

  assign row_query_committed_o = row_bit(committed_q[row_query_slot_i], row_query_row_i);

  // PER-SLOT STATE
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    logic alloc_hit;
    logic release_hit;
    logic free_hit;
    logic commit_hit;

    assign alloc_hit = alloc_cmd_i && (cmd_slot_i == SlotW'(slot));
    assign release_hit = release_cmd_i && (cmd_slot_i == SlotW'(slot));
    assign free_hit = seq_finish && (head_slot == SlotW'(slot));
    assign commit_hit = commit_valid_i && (commit_slot_i == SlotW'(slot)) &&
        (state_q[slot] == SlotAllocated) && (32'(commit_row_i) < NumRows);

    // One row per clock is enough, because a row takes far longer than a clock to write.
    assign advance[slot] = (state_q[slot] == SlotAllocated) &&
        (watermark_q[slot] < height_ctus_i) && row_bit(
        committed_q[slot], watermark_q[slot]
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[slot]     <= SlotFree;
        committed_q[slot] <= '0;
        watermark_q[slot] <= '0;
      end else if (alloc_hit) begin
        state_q[slot]     <= SlotAllocated;
        committed_q[slot] <= '0;
        watermark_q[slot] <= '0;
      end else if (free_hit) begin
        state_q[slot]     <= SlotFree;
        committed_q[slot] <= '0;
        watermark_q[slot] <= '0;
      end else begin
        if (release_hit) begin
          state_q[slot] <= SlotReleasing;
        end
        if (commit_hit) begin
          committed_q[slot][commit_row_i[RowIndexW-1:0]] <= 1'b1;
        end
        if (advance[slot]) begin
          watermark_q[slot] <= watermark_q[slot] + 1'b1;
        end
      end
    end

    assign slot_state_o[slot]    = state_q[slot];
    assign slot_alloc_o[slot]    = (state_q[slot] == SlotAllocated);
    assign watermark_o[slot]     = watermark_q[slot];
    assign slot_complete_o[slot] = (watermark_q[slot] == height_ctus_i);
  end

  // ALLOCATION PULSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_slot_q  <= '0;
    end else begin
      alloc_valid_q <= alloc_cmd_i;
      if (alloc_cmd_i) begin
        alloc_slot_q <= cmd_slot_i;
      end
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_slot_o  = alloc_slot_q;

  // RELEASE QUEUE
  // Sixteen entries cannot overflow, because a slot is queued only once between its
  // release command and its return to FREE.
  pdl_fifo #(
      .Depth (NumSlots),
      .data_t(logic [SlotW-1:0])
  ) u_release_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (release_cmd_i),
      .data_i (cmd_slot_i),
      .full_o (queue_full),
      .pop_i  (seq_finish),
      .data_o (head_slot),
      .empty_o(queue_empty),
      .count_o(unused_queue_count)
  );

  // RELEASE SEQUENCER
  assign head_idle  = pack_idle_i[head_slot] && rc_idle_i[head_slot] && loc_idle_i[head_slot];
  assign inval_done = (rc_done_q || rc_inval_done_i) && (loc_done_q || loc_inval_done_i);
  assign seq_finish = (seq_q == SeqPower) && pwr_release_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= SeqIdle;
      rc_done_q  <= 1'b0;
      loc_done_q <= 1'b0;
    end else begin
      unique case (seq_q)
        SeqIdle: begin
          if (!queue_empty) begin
            seq_q <= SeqDrain;
          end
        end
        SeqDrain: begin
          if (head_idle) begin
            seq_q      <= SeqInval;
            rc_done_q  <= 1'b0;
            loc_done_q <= 1'b0;
          end
        end
        SeqInval: begin
          if (inval_done) begin
            seq_q <= SeqPower;
          end else begin
            rc_done_q  <= rc_done_q || rc_inval_done_i;
            loc_done_q <= loc_done_q || loc_inval_done_i;
          end
        end
        SeqPower: begin
          if (pwr_release_done_i) begin
            seq_q <= SeqIdle;
          end
        end
        default: seq_q <= SeqIdle;
      endcase
    end
  end

  assign inval_valid_o       = (seq_q == SeqInval);
  assign inval_slot_o        = head_slot;
  assign pwr_release_valid_o = (seq_q == SeqPower);
  assign pwr_release_slot_o  = head_slot;

  // RELEASE COMPLETION
  assign release_done_o      = seq_finish;
  assign release_done_slot_o = head_slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks that compare an input with local state are registered first, so both sides come
  // from the same clock edge whatever order the simulator evaluates assertions in.
  logic alloc_bad_q;
  logic release_bad_q;
  logic queue_bad_q;
  logic inval_done_bad_q;
  logic power_done_bad_q;
  logic watermark_bad_q;
  logic watermark_past_height;

  always_comb begin
    watermark_past_height = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if ((state_q[slot] == SlotAllocated) && (watermark_q[slot] > height_ctus_i)) begin
        watermark_past_height = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_bad_q      <= 1'b0;
      release_bad_q    <= 1'b0;
      queue_bad_q      <= 1'b0;
      inval_done_bad_q <= 1'b0;
      power_done_bad_q <= 1'b0;
      watermark_bad_q  <= 1'b0;
    end else begin
      alloc_bad_q      <= alloc_cmd_i && (state_q[cmd_slot_i] != SlotFree);
      release_bad_q    <= release_cmd_i && (state_q[cmd_slot_i] != SlotAllocated);
      queue_bad_q      <= release_cmd_i && queue_full;
      inval_done_bad_q <= (rc_inval_done_i || loc_inval_done_i) && (seq_q != SeqInval);
      power_done_bad_q <= pwr_release_done_i && (seq_q != SeqPower);
      watermark_bad_q  <= watermark_past_height;
    end
  end

  a_alloc_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_bad_q);
  a_release_needs_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_bad_q);
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_cmd_i && release_cmd_i));
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_bad_q);
  a_inval_done_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inval_done_bad_q);
  a_release_done_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !power_done_bad_q);
  a_watermark_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watermark_bad_q);
  a_head_releasing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q != SeqIdle |-> state_q[head_slot] == SlotReleasing);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_check
    a_state_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[slot] inside {SlotFree, SlotAllocated, SlotReleasing});
    a_free_to_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[slot] == SlotFree |=> state_q[slot] inside {SlotFree, SlotAllocated});
    a_allocated_to_releasing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[slot] == SlotAllocated |=> state_q[slot] inside {SlotAllocated, SlotReleasing});
    a_releasing_to_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[slot] == SlotReleasing |=> state_q[slot] inside {SlotReleasing, SlotFree});
    a_watermark_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[slot] == SlotAllocated |=> watermark_q[slot] >= $past(
        watermark_q[slot]
    ));
  end
`endif

endmodule
