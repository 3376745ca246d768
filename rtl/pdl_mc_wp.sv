// Default and explicit weighted sample prediction for both pipes.
module pdl_mc_wp
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        bd10_i,
    input  logic          [McPipes-1:0] pred_valid_i,
    output logic          [McPipes-1:0] pred_ready_o,
    input  pdl_mc_pred_t  [McPipes-1:0] pred_i,
    output logic          [McPipes-1:0] obeat_valid_o,
    input  logic          [McPipes-1:0] obeat_ready_i,
    output pdl_mc_obeat_t [McPipes-1:0] obeat_o
);

  localparam bit HasBd10 = (Cfg.SampleW > 8);
  localparam int unsigned Stages = 4;
  localparam int unsigned Operands = 2;  // predictions summed by one lane
  localparam int unsigned ProdW = McPredW + McWeightW;
  localparam int unsigned OffsetSumW = McOffsetW + 1;
  localparam int unsigned AccW = ProdW + 2;
  localparam int unsigned ShiftW = McLog2WdW;

  typedef struct packed {
    pdl_pkg::pdl_plane_e plane;
    logic [McRowW-1:0]   row;
    logic [McColW-1:0]   col;
    logic [McCountW-1:0] count;
    logic                err;
    logic                pu_last;
  } meta_t;

  // Operands of one weighted beat. Default weighting is run as explicit
  // weighting with weights of 1, zero offsets and log2WD = 14 - BD, which
  // gives exactly its rounding for one list and for both.
  typedef struct packed {
    meta_t                           meta;
    logic                            bi;
    logic [McLanes-1:0][McPredW-1:0] pred;
    logic [McWeightW-1:0]            weight;
    logic signed [OffsetSumW-1:0]    offset;  // o, or o0 + o1 + 1
    logic [McLog2WdW-1:0]            log2wd;
  } operands_t;

  logic bd10;
  logic [McLog2WdW-1:0] default_log2wd;

  assign bd10 = HasBd10 && bd10_i;
  assign default_log2wd = bd10 ? McLog2WdW'(4) : McLog2WdW'(6);

  // EFFECTIVE WEIGHTING OF EACH PIPE
  logic        [McPipes-1:0][McWeightW-1:0] weight;
  logic signed [McPipes-1:0][McOffsetW-1:0] offset;
  logic        [McPipes-1:0][McLog2WdW-1:0] log2wd;
  meta_t       [McPipes-1:0]                meta;

  always_comb begin
    for (int p = 0; p < McPipes; p++) begin
      weight[p] = pred_i[p].info.explicit ? pred_i[p].info.weight : McWeightW'(1);
      offset[p] = pred_i[p].info.explicit ? pred_i[p].info.offset : '0;
      log2wd[p] = pred_i[p].info.explicit ? pred_i[p].info.log2wd : default_log2wd;
      meta[p] = '{
          plane: pred_i[p].info.plane,
          row: pred_i[p].row,
          col: pred_i[p].col,
          count: pred_i[p].count,
          err: pred_i[p].err,
          pu_last: pred_i[p].last && pred_i[p].info.pu_last
      };
    end
  end

  // INPUT SELECTION
  // Lane 0 weights pipe 0's uni preds and every bi pair, and lane 1 pipe 1's
  // uni preds, so a back-pressured output never holds the other pipe. A bi
  // pred waits until the other pipe also shows one, then both are taken.
  logic      [McPipes-1:0] advance;
  logic      [McPipes-1:0] lane_valid;
  operands_t [McPipes-1:0] lane_in;
  logic                    bi_pair;

  assign bi_pair = pred_valid_i[0] && pred_valid_i[1] && pred_i[0].info.bi && pred_i[1].info.bi;

  assign pred_ready_o[0] = advance[0] && (!pred_i[0].info.bi || (pred_valid_i[1] && pred_i[1].info.bi));
  assign pred_ready_o[1] = pred_i[1].info.bi ? (advance[0] && pred_valid_i[0] && pred_i[0].info.bi) :
      advance[1];

  assign lane_valid[0] = pred_valid_i[0] && (!pred_i[0].info.bi || bi_pair);
  assign lane_valid[1] = pred_valid_i[1] && !pred_i[1].info.bi;

  always_comb begin
    lane_in[0].meta   = meta[0];
    lane_in[0].bi     = pred_i[0].info.bi;
    lane_in[0].pred   = pred_i[0].pred;
    lane_in[0].weight = weight[0];
    lane_in[0].offset = OffsetSumW'($signed(offset[0]));
    lane_in[0].log2wd = log2wd[0];
    if (pred_i[0].info.bi) begin
      lane_in[0].meta.err = pred_i[0].err || pred_i[1].err;
      lane_in[0].offset = OffsetSumW'($signed(offset[0])) + OffsetSumW'($signed(offset[1])) +
          OffsetSumW'(1);
    end

    lane_in[1].meta   = meta[1];
    lane_in[1].bi     = 1'b0;
    lane_in[1].pred   = pred_i[1].pred;
    lane_in[1].weight = weight[1];
    lane_in[1].offset = OffsetSumW'($signed(offset[1]));
    lane_in[1].log2wd = log2wd[1];
  end

  // LANES
  logic [McPipes-1:0][Stages-1:0] valid_q;

  for (genvar lane = 0; lane < McPipes; lane++) begin : g_lane
    // Lane 1 never takes a pair, so its second product is not built.
    localparam int unsigned Products = (lane == 0) ? Operands : 1;

    operands_t                                               a_q;
    logic        [ Products-1:0][  McLanes-1:0][McPredW-1:0] a_pred;
    logic        [ Products-1:0][McWeightW-1:0]              a_weight;
    meta_t                                                   b_meta_q;
    logic signed [ Products-1:0][  McLanes-1:0][  ProdW-1:0] b_prod_q;
    logic signed [     AccW-1:0]                             b_bias_q;
    logic        [   ShiftW-1:0]                             b_shift_q;
    logic signed [  McLanes-1:0][     AccW-1:0]              c_value_q;
    meta_t                                                   c_meta_q;
    logic        [McSampleW-1:0]                             max_sample;
    logic signed [     AccW-1:0]                             limit;

    assign advance[lane] = !valid_q[lane][Stages-1] || obeat_ready_i[lane];
    assign max_sample = bd10 ? McSampleW'(1023) : McSampleW'(255);
    assign limit = $signed(AccW'(max_sample));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[lane] <= '0;
      end else if (advance[lane]) begin
        valid_q[lane] <= {valid_q[lane][Stages-2:0], lane_valid[lane]};
      end
    end

    // STAGE A: OPERANDS
    always_ff @(posedge clk_i) begin
      if (advance[lane] && lane_valid[lane]) begin
        a_q <= lane_in[lane];
      end
    end

    assign a_pred[0]   = a_q.pred;
    assign a_weight[0] = a_q.weight;

    // Second operand of a pair, with a zero weight for one list
    if (lane == 0) begin : g_pair
      logic [  McLanes-1:0][McPredW-1:0] pair_pred_q;
      logic [McWeightW-1:0]              pair_weight_q;

      always_ff @(posedge clk_i) begin
        if (advance[0] && lane_valid[0]) begin
          pair_pred_q   <= pred_i[0].info.bi ? pred_i[1].pred : '0;
          pair_weight_q <= pred_i[0].info.bi ? weight[1] : '0;
        end
      end

      assign a_pred[1]   = pair_pred_q;
      assign a_weight[1] = pair_weight_q;
    end

    // STAGE B: PRODUCTS AND BIAS
    // The offsets enter above log2WD, and the rounding bit sits below it for
    // one list. For a pair the +1 of the offset sum already rounds.
    logic signed [AccW-1:0] bias;

    assign bias = (AccW'(a_q.offset) <<< a_q.log2wd)
        | (a_q.bi ? '0 : (AccW'(1) << (a_q.log2wd - McLog2WdW'(1))));

    always_ff @(posedge clk_i) begin
      if (advance[lane] && valid_q[lane][0]) begin
        b_meta_q  <= a_q.meta;
        b_bias_q  <= bias;
        b_shift_q <= a_q.log2wd + ShiftW'(a_q.bi);
        for (int p = 0; p < Products; p++) begin
          for (int i = 0; i < McLanes; i++) begin
            b_prod_q[p][i] <= ProdW'($signed(a_pred[p][i]) * $signed(a_weight[p]));
          end
        end
      end
    end

    // STAGE C: SUM AND SHIFT
    always_ff @(posedge clk_i) begin
      if (advance[lane] && valid_q[lane][1]) begin
        c_meta_q <= b_meta_q;
        for (int i = 0; i < McLanes; i++) begin
          logic signed [AccW-1:0] sum;
          sum = b_bias_q;
          for (int p = 0; p < Products; p++) begin
            sum += AccW'($signed(b_prod_q[p][i]));
          end
          c_value_q[i] <= sum >>> b_shift_q;
        end
      end
    end

    // STAGE D: CLIP
    always_ff @(posedge clk_i) begin
      if (advance[lane] && valid_q[lane][2]) begin
        obeat_o[lane].plane   <= c_meta_q.plane;
        obeat_o[lane].row     <= c_meta_q.row;
        obeat_o[lane].col     <= c_meta_q.col;
        obeat_o[lane].count   <= c_meta_q.count;
        obeat_o[lane].err     <= c_meta_q.err;
        obeat_o[lane].pu_last <= c_meta_q.pu_last;
        for (int i = 0; i < McLanes; i++) begin
          logic signed [AccW-1:0] value;
          value = $signed(c_value_q[i]);
          if (McCountW'(i) >= c_meta_q.count || value < 0) begin
            obeat_o[lane].samples[i] <= '0;
          end else if (value > limit) begin
            obeat_o[lane].samples[i] <= max_sample;
          end else begin
            obeat_o[lane].samples[i] <= McSampleW'(value);
          end
        end
      end
    end

    assign obeat_valid_o[lane] = valid_q[lane][Stages-1];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [McPipes-1:0] pred_taken;
  logic [McPipes-1:0] obeat_taken;

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_check
    int unsigned in_flight_q;

    assign pred_taken[pipe]  = pred_valid_i[pipe] && pred_ready_o[pipe];
    assign obeat_taken[pipe] = obeat_valid_o[pipe] && obeat_ready_i[pipe];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight_q <= 0;
      end else begin
        in_flight_q <= in_flight_q + 32'(advance[pipe] && lane_valid[pipe])
            - 32'(obeat_taken[pipe]);
      end
    end

    a_pred_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pred_valid_i[pipe] && !pred_ready_o[pipe] |=> pred_valid_i[pipe] && $stable(
        pred_i[pipe]
    ));
    a_obeat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        obeat_valid_o[pipe] && !obeat_ready_i[pipe] |=> obeat_valid_o[pipe] && $stable(
        obeat_o[pipe]
    ));
    a_occupancy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q == 32'($countones(
        valid_q[pipe]
    )) && in_flight_q <= Stages);
  end

  a_bi_taken_in_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pred_taken[0] && pred_i[0].info.bi) == (pred_taken[1] && pred_i[1].info.bi));
  a_bi_pair_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_taken[0] && pred_i[0].info.bi |->
      pred_i[1].info.plane == pred_i[0].info.plane && pred_i[1].row == pred_i[0].row
      && pred_i[1].col == pred_i[0].col && pred_i[1].count == pred_i[0].count
      && pred_i[1].last == pred_i[0].last);
  a_bi_pair_same_weighting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_taken[0] && pred_i[0].info.bi |->
      pred_i[1].info.explicit == pred_i[0].info.explicit
      && (!pred_i[0].info.explicit || pred_i[1].info.log2wd == pred_i[0].info.log2wd));
`endif

endmodule
