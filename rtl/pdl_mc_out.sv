// Output queues and command-order beat selection of the motion-compensation engine.
module pdl_mc_out
  import pdl_pkg::PlaneY;
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge,
    parameter type beat_t = pdl_mc_beat10_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Weighted beats, per pipe
    input  logic          [McPipes-1:0] obeat_valid_i,
    output logic          [McPipes-1:0] obeat_ready_o,
    input  pdl_mc_obeat_t [McPipes-1:0] obeat_i,

    // Order queue head
    input  logic          order_valid_i,
    output logic          order_ready_o,
    input  pdl_mc_order_t order_i,

    // Predicted samples
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output beat_t out_o,

    // Events
    output logic                       done_o,
    output logic           [McIdW-1:0] done_id_o,
    output pdl_mc_status_e             done_status_o,
    output logic                       held_o
);

  localparam int unsigned OutSampleW = Cfg.SampleW;

  if ($bits(out_o.samples) != McLanes * OutSampleW) begin : g_beat_width_check
    $error("beat_t samples do not match the configured sample width");
  end

  if (Cfg.OutFifoDepth < 8) begin : g_depth_check
    $error("OutFifoDepth must be at least 8");
  end

  // OUTPUT QUEUES
  logic          [McPipes-1:0] queue_full;
  logic          [McPipes-1:0] queue_empty;
  logic          [McPipes-1:0] queue_pop;
  pdl_mc_obeat_t [McPipes-1:0] queue_head;

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_queue
    // Occupancy is not needed, only full and empty
    /* verilator lint_off PINCONNECTEMPTY */
    pdl_fifo #(
        .Depth (Cfg.OutFifoDepth),
        .data_t(pdl_mc_obeat_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (obeat_valid_i[pipe] && obeat_ready_o[pipe]),
        .data_i (obeat_i[pipe]),
        .full_o (queue_full[pipe]),
        .pop_i  (queue_pop[pipe]),
        .data_o (queue_head[pipe]),
        .empty_o(queue_empty[pipe]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign obeat_ready_o[pipe] = !queue_full[pipe];
  end

  // BEAT SELECTION
  logic          illegal;
  logic          pipe;
  logic          head_ready;
  pdl_mc_obeat_t head;
  logic          err_seen_q;  // a beat of the current command carried err
  logic          take;
  beat_t         beat;

  assign illegal     = (order_i.src == McFromNone);
  assign pipe        = (order_i.src == McFromPipe1);
  assign head        = queue_head[pipe];
  assign head_ready  = !queue_empty[pipe];

  assign out_valid_o = order_valid_i && (illegal || head_ready);
  assign take        = out_valid_o && out_ready_i;

  always_comb begin
    beat    = '0;
    beat.id = order_i.id;
    if (illegal) begin
      beat.plane  = PlaneY;
      beat.err    = 1'b1;
      beat.last   = 1'b1;
      beat.status = McIllegal;
    end else begin
      beat.plane = head.plane;
      beat.row   = head.row;
      beat.col   = head.col;
      beat.count = head.count;
      beat.err   = head.err;
      beat.last  = head.pu_last;
      if (head.pu_last) begin
        beat.status = (err_seen_q || head.err) ? McReadErr : McDone;
      end
      for (int unsigned lane = 0; lane < McLanes; lane++) begin
        beat.samples[lane] = head.samples[lane][OutSampleW-1:0];
      end
    end
  end

  assign out_o = beat;

  for (genvar index = 0; index < McPipes; index++) begin : g_pop
    assign queue_pop[index] = take && !illegal && (pipe == 1'(index));
  end

  assign order_ready_o = take && beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= 1'b0;
    end else if (take) begin
      err_seen_q <= !beat.last && (err_seen_q || beat.err);
    end
  end

  // EVENTS
  assign done_o        = take && beat.last;
  assign done_id_o     = order_i.id;
  assign done_status_o = beat.status;
  assign held_o        = out_valid_o && !out_ready_i;

  // The upper bits of the engine's samples are zero on an 8-bit build
  logic unused_bits;
  if (OutSampleW < McSampleW) begin : g_unused
    always_comb begin
      unused_bits = 1'b0;
      for (int unsigned lane = 0; lane < McLanes; lane++) begin
        unused_bits = unused_bits ^ (^head.samples[lane][McSampleW-1:OutSampleW]);
      end
    end
  end else begin : g_no_unused
    assign unused_bits = 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Position of the last beat taken, to check the order of the next one
  logic                             in_command_q;
  pdl_pkg::pdl_plane_e              last_plane_q;
  logic                [McRowW-1:0] last_row_q;
  logic                [McColW-1:0] last_col_q;
  logic                             next_in_row;
  logic                             next_row;
  logic                             next_plane;
  logic                             first_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_command_q <= 1'b0;
      last_plane_q <= PlaneY;
      last_row_q   <= '0;
      last_col_q   <= '0;
    end else if (take) begin
      in_command_q <= !beat.last;
      last_plane_q <= beat.plane;
      last_row_q   <= beat.row;
      last_col_q   <= beat.col;
    end
  end

  assign next_in_row = (beat.plane == last_plane_q) && (beat.row == last_row_q) &&
      (beat.col == last_col_q + McColW'(McLanes));
  assign next_row = (beat.plane == last_plane_q) && (beat.row == last_row_q + 1'b1) &&
      (beat.col == '0);
  assign next_plane = (beat.plane == pdl_pkg::pdl_plane_e'(last_plane_q + 1'b1)) &&
      (beat.row == '0) && (beat.col == '0);
  assign first_beat = (beat.plane == PlaneY) && (beat.row == '0) && (beat.col == '0);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
  a_order_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_valid_i && !order_ready_o |=> order_valid_i && $stable(
      order_i
  ));
  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (in_command_q ? (next_in_row || next_row || next_plane) : first_beat));
  a_illegal_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && illegal |-> !in_command_q);
  a_status_on_last_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !beat.last |-> beat.status == McDone);
  a_illegal_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> ((beat.status == McIllegal) == illegal));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !illegal |-> beat.count inside {[1 : McLanes]});
  a_last_ends_cr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !illegal && beat.last |-> beat.plane == pdl_pkg::PlaneCr);
  a_pop_only_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ready_o |-> take && beat.last);

  for (genvar lane = 0; lane < McLanes; lane++) begin : g_lane_checks
    a_samples_past_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && (lane >= int'(beat.count)) |-> beat.samples[lane] == '0);
  end

  for (genvar index = 0; index < McPipes; index++) begin : g_pipe_checks
    a_obeat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        obeat_valid_i[index] && !obeat_ready_o[index] |=>
        obeat_valid_i[index] && $stable(
        obeat_i[index]
    ));
  end
`endif

endmodule
