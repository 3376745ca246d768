// Read return from the banks to the requesting lanes, two mux stages.
module pdl_bsch_ret
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type brd_rsp_t = pdl_brd_rsp_t,
    parameter int unsigned NumRdLanes = 2 * Cfg.NumLookupBanks,
    parameter int unsigned GroupBanks = 8,
    localparam int unsigned LaneW = $clog2(NumRdLanes)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads on the bank ports this clock
    input logic [Cfg.NumBanks-1:0]               acc_rd_i,
    input logic [Cfg.NumBanks-1:0][   LaneW-1:0] acc_lane_i,
    input logic [Cfg.NumBanks-1:0][ReadTagW-1:0] acc_tag_i,

    input logic [Cfg.NumBanks-1:0][WordBits-1:0] bank_rdata_i,

    output logic     [NumRdLanes-1:0] lane_issue_o,
    output logic     [NumRdLanes-1:0] rsp_valid_o,
    output brd_rsp_t [NumRdLanes-1:0] rsp_o,
    output logic                      busy_o
);

  localparam int unsigned BankIdxW = $clog2(Cfg.NumBanks);
  localparam int unsigned GroupW = $clog2(GroupBanks);
  localparam int unsigned NumGroups = (Cfg.NumBanks + GroupBanks - 1) / GroupBanks;
  localparam int unsigned GroupSelW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned SelW = GroupSelW + GroupW;  // bank index wide enough to shift

  typedef struct packed {
    logic [BankIdxW-1:0] bank;
    logic [ReadTagW-1:0] tag;
  } lane_info_t;

  // LANE OF EACH ISSUED READ
  logic       [NumRdLanes-1:0] issue_valid;
  lane_info_t [NumRdLanes-1:0] issue;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      issue_valid[l] = 1'b0;
      issue[l]       = '0;
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        if (acc_rd_i[b] && (acc_lane_i[b] == LaneW'(l))) begin
          issue_valid[l] = 1'b1;
          issue[l].bank  = issue[l].bank | BankIdxW'(b);
          issue[l].tag   = issue[l].tag | acc_tag_i[b];
        end
      end
    end
  end

  assign lane_issue_o = issue_valid;

  // LANE PIPELINE
  // Stages 1 and 2 wait for the bank, stage 3 holds the group result.
  logic       [NumRdLanes-1:0] valid1_q;
  logic       [NumRdLanes-1:0] valid2_q;
  logic       [NumRdLanes-1:0] valid3_q;
  logic       [NumRdLanes-1:0] rsp_valid_q;
  lane_info_t [NumRdLanes-1:0] info1_q;
  lane_info_t [NumRdLanes-1:0] info2_q;
  lane_info_t [NumRdLanes-1:0] info3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q    <= '0;
      valid2_q    <= '0;
      valid3_q    <= '0;
      rsp_valid_q <= '0;
    end else begin
      valid1_q    <= issue_valid;
      valid2_q    <= valid1_q;
      valid3_q    <= valid2_q;
      rsp_valid_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    info1_q <= issue;
    info2_q <= info1_q;
    info3_q <= info2_q;
  end

  // GROUP MUX
  logic [NumGroups-1:0][NumRdLanes-1:0][WordBits-1:0] group_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int l = 0; l < NumRdLanes; l++) begin
        if (valid2_q[l]) begin
          for (int m = 0; m < GroupBanks; m++) begin
            if ((g * GroupBanks + m < Cfg.NumBanks)
                && (info2_q[l].bank[GroupW-1:0] == GroupW'(m))) begin
              group_q[g][l] <= bank_rdata_i[g*GroupBanks+m];
            end
          end
        end
      end
    end
  end

  // LANE MUX
  brd_rsp_t [NumRdLanes-1:0] rsp_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumRdLanes; l++) begin
      if (valid3_q[l]) begin
        rsp_q[l].tag  <= info3_q[l].tag;
        rsp_q[l].data <= group_q[GroupSelW'(SelW'(info3_q[l].bank)>>GroupW)][l];
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  assign busy_o      = |{valid1_q, valid2_q, valid3_q, rsp_valid_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumRdLanes-1:0][Cfg.NumBanks-1:0] lane_hits;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        lane_hits[l][b] = acc_rd_i[b] && (acc_lane_i[b] == LaneW'(l));
      end
    end
  end

  logic [NumRdLanes-1:0] lane_once;

  always_comb begin
    for (int l = 0; l < NumRdLanes; l++) begin
      lane_once[l] = $onehot0(lane_hits[l]);
    end
  end

  a_one_read_per_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lane_once);
  a_reads_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(acc_rd_i) <= NumRdLanes);
`endif

endmodule
