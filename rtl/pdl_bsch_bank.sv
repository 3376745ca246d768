// Read queue and access register of one bank.
module pdl_bsch_bank
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter int unsigned NumRdLanes = 2 * Cfg.NumLookupBanks,
    parameter int unsigned RdAgeLimit = 16,
    localparam int unsigned LaneW = $clog2(NumRdLanes),
    localparam int unsigned RdAgeW = $clog2(RdAgeLimit + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic bank_on_i,

    // Read ingress, one lane per clock
    input  logic [NumRdLanes-1:0]                rd_lane_valid_i,
    input  logic [NumRdLanes-1:0][WordAddrW-1:0] rd_lane_addr_i,
    input  logic [NumRdLanes-1:0][ ReadTagW-1:0] rd_lane_tag_i,
    input  logic [NumRdLanes-1:0][   RdAgeW-1:0] rd_lane_age_i,
    output logic [NumRdLanes-1:0]                rd_lane_grant_o,

    // Issue
    output logic                 rd_want_o,
    output logic [    LaneW-1:0] rd_lane_o,
    output logic                 rd_old_o,    // a queued read has reached the age limit
    input  logic                 rd_grant_i,
    input  logic                 wr_grant_i,
    input  logic [WordAddrW-1:0] wr_addr_i,

    // Access on the bank port this clock
    output logic                 acc_en_o,
    output logic                 acc_we_o,
    output logic [WordAddrW-1:0] acc_addr_o,
    output logic [    LaneW-1:0] acc_lane_o,
    output logic [ ReadTagW-1:0] acc_tag_o,
    output logic                 busy_o
);

  typedef struct packed {
    logic [LaneW-1:0]     lane;
    logic [ReadTagW-1:0]  tag;
    logic [WordAddrW-1:0] addr;
  } rd_entry_t;

  localparam int unsigned RdCountW = $clog2(Cfg.RdQueueDepth + 1);

  // READ INGRESS
  logic      [NumRdLanes-1:0] rd_lane_req;
  logic                       rd_full;
  logic                       rd_empty;
  logic                       rd_push;
  rd_entry_t                  rd_push_entry;
  logic      [    RdAgeW-1:0] rd_push_age;
  rd_entry_t                  rd_head;
  logic      [  RdCountW-1:0] rd_count;

  assign rd_lane_req = rd_lane_valid_i & {NumRdLanes{!rd_full}};

  /* verilator lint_off PINCONNECTEMPTY */
  pdl_bsch_arb #(
      .Num(NumRdLanes)
  ) u_rd_in_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rd_lane_req),
      .grant_o      (rd_lane_grant_o),
      .trial_req_i  ('0),
      .trial_grant_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    rd_push       = |rd_lane_grant_o;
    rd_push_entry = '0;
    rd_push_age   = '0;
    for (int l = 0; l < NumRdLanes; l++) begin
      if (rd_lane_grant_o[l]) begin
        rd_push_entry.lane = LaneW'(l);
        rd_push_entry.tag  = rd_lane_tag_i[l];
        rd_push_entry.addr = rd_lane_addr_i[l];
        rd_push_age        = rd_lane_age_i[l];
      end
    end
  end

  pdl_fifo #(
      .Depth (Cfg.RdQueueDepth),
      .data_t(rd_entry_t)
  ) u_rd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_push),
      .data_i (rd_push_entry),
      .full_o (rd_full),
      .pop_i  (rd_grant_i),
      .data_o (rd_head),
      .empty_o(rd_empty),
      .count_o(rd_count)
  );

  assign rd_want_o = bank_on_i && !rd_empty;
  assign rd_lane_o = rd_head.lane;

  // READ AGES
  // Ages count from acceptance by the scheduler and saturate at the limit.
  // They sit beside the queue in the same order, with pointers of their own.
  localparam int unsigned RdPtrW = (Cfg.RdQueueDepth > 1) ? $clog2(Cfg.RdQueueDepth) : 1;

  logic [Cfg.RdQueueDepth-1:0][RdAgeW-1:0] rd_age_q;
  logic [Cfg.RdQueueDepth-1:0]             rd_age_valid_q;
  logic [          RdPtrW-1:0]             rd_age_wr_q;
  logic [          RdPtrW-1:0]             rd_age_rd_q;
  logic [Cfg.RdQueueDepth-1:0]             rd_entry_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_age_valid_q <= '0;
      rd_age_wr_q    <= '0;
      rd_age_rd_q    <= '0;
    end else begin
      if (rd_grant_i) begin
        rd_age_valid_q[rd_age_rd_q] <= 1'b0;
        rd_age_rd_q <= (rd_age_rd_q == RdPtrW'(Cfg.RdQueueDepth - 1)) ? '0 : rd_age_rd_q + 1'b1;
      end
      if (rd_push) begin
        rd_age_valid_q[rd_age_wr_q] <= 1'b1;
        rd_age_wr_q <= (rd_age_wr_q == RdPtrW'(Cfg.RdQueueDepth - 1)) ? '0 : rd_age_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Cfg.RdQueueDepth; e++) begin
      if (!rd_entry_old[e]) begin
        rd_age_q[e] <= rd_age_q[e] + 1'b1;
      end
    end
    if (rd_push) begin
      rd_age_q[rd_age_wr_q] <= (rd_push_age == RdAgeW'(RdAgeLimit)) ? rd_push_age
          : rd_push_age + 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < Cfg.RdQueueDepth; e++) begin
      rd_entry_old[e] = (rd_age_q[e] == RdAgeW'(RdAgeLimit));
    end
  end

  assign rd_old_o = |(rd_entry_old & rd_age_valid_q);

  // ACCESS REGISTER
  logic                 acc_en_q;
  logic                 acc_we_q;
  logic [WordAddrW-1:0] acc_addr_q;
  logic [    LaneW-1:0] acc_lane_q;
  logic [ ReadTagW-1:0] acc_tag_q;
  logic [          1:0] rd_flight_q;  // reads one and two clocks after issue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_en_q    <= 1'b0;
      acc_we_q    <= 1'b0;
      rd_flight_q <= '0;
    end else begin
      acc_en_q    <= rd_grant_i || wr_grant_i;
      acc_we_q    <= wr_grant_i;
      rd_flight_q <= {rd_flight_q[0], acc_en_q && !acc_we_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_grant_i) begin
      acc_addr_q <= wr_addr_i;
    end else if (rd_grant_i) begin
      acc_addr_q <= rd_head.addr;
      acc_lane_q <= rd_head.lane;
      acc_tag_q  <= rd_head.tag;
    end
  end

  assign acc_en_o   = acc_en_q;
  assign acc_we_o   = acc_we_q;
  assign acc_addr_o = acc_addr_q;
  assign acc_lane_o = acc_lane_q;
  assign acc_tag_o  = acc_tag_q;
  assign busy_o     = !rd_empty || acc_en_q || (|rd_flight_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic on_busy_q;  // bank was on and busy last clock

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_busy_q <= 1'b0;
    end else begin
      on_busy_q <= bank_on_i && busy_o;
    end
  end

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_grant_i && wr_grant_i));
  a_rd_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_want_o);
  a_wr_grant_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_grant_i |-> bank_on_i);
  a_access_bank_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_en_q |-> bank_on_i);
  a_off_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) on_busy_q |-> bank_on_i);
  a_rd_in_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_lane_grant_o));
  a_rd_age_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      rd_age_valid_q
  ) == 32'(rd_count));
  a_rd_age_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_empty || rd_age_valid_q[rd_age_rd_q]);
  a_rd_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count <= RdCountW'(Cfg.RdQueueDepth));
`endif

endmodule
