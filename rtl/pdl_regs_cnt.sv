// Event counters of the register block.
module pdl_regs_cnt
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    localparam int unsigned NumCounters = 9,
    localparam int unsigned BankCountW = $clog2(Cfg.NumBanks + 1),
    localparam int unsigned PortCountW = $clog2(Cfg.NumPorts + 1),
    localparam int unsigned LaneCountW = $clog2(2 * Cfg.NumLookupBanks + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic snapshot_i, // bank-on LO read

    input logic                  wr_beat_i,
    input logic [PortCountW-1:0] rd_reqs_i,
    input logic [LaneCountW-1:0] hits_i,
    input logic [LaneCountW-1:0] misses_i,
    input logic [LaneCountW-1:0] table_reads_i,
    input logic [LaneCountW-1:0] data_reads_i,
    input logic [BankCountW-1:0] word_writes_i,
    input logic                  late_wake_i,
    input logic [PortCountW-1:0] held_i,
    input logic [BankCountW-1:0] banks_powered_i,

    output logic [NumCounters-1:0][ApbDataW-1:0] count_o,       // in register order
    output logic [   ApbDataW-1:0]               bank_on_lo_o,
    output logic [   ApbDataW-1:0]               bank_on_hi_o
);

  localparam int unsigned BankOnW = 2 * ApbDataW;

  logic [NumCounters-1:0][ApbDataW-1:0] increment;
  logic [NumCounters-1:0][ApbDataW-1:0] count_q;
  logic [    BankOnW-1:0]               bank_on_q;
  logic [   ApbDataW-1:0]               bank_on_hi_q;

  // EVENT REGISTERS
  // Every event is counted one clock after it happens, which takes the
  // accepted-request sum off the read port's ready path. The clear also
  // empties this stage, so events in the clock of a clear are still dropped.
  logic                                 wr_beat_q;
  logic [ PortCountW-1:0]               rd_reqs_q;
  logic [ LaneCountW-1:0]               hits_q;
  logic [ LaneCountW-1:0]               misses_q;
  logic [ LaneCountW-1:0]               table_reads_q;
  logic [ LaneCountW-1:0]               data_reads_q;
  logic [ BankCountW-1:0]               word_writes_q;
  logic                                 late_wake_q;
  logic [ PortCountW-1:0]               held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_beat_q     <= 1'b0;
      rd_reqs_q     <= '0;
      hits_q        <= '0;
      misses_q      <= '0;
      table_reads_q <= '0;
      data_reads_q  <= '0;
      word_writes_q <= '0;
      late_wake_q   <= 1'b0;
      held_q        <= '0;
    end else if (clear_i) begin
      wr_beat_q     <= 1'b0;
      rd_reqs_q     <= '0;
      hits_q        <= '0;
      misses_q      <= '0;
      table_reads_q <= '0;
      data_reads_q  <= '0;
      word_writes_q <= '0;
      late_wake_q   <= 1'b0;
      held_q        <= '0;
    end else begin
      wr_beat_q     <= wr_beat_i;
      rd_reqs_q     <= rd_reqs_i;
      hits_q        <= hits_i;
      misses_q      <= misses_i;
      table_reads_q <= table_reads_i;
      data_reads_q  <= data_reads_i;
      word_writes_q <= word_writes_i;
      late_wake_q   <= late_wake_i;
      held_q        <= held_i;
    end
  end

  // INCREMENTS IN REGISTER ORDER
  assign increment[0] = ApbDataW'(wr_beat_q);
  assign increment[1] = ApbDataW'(rd_reqs_q);
  assign increment[2] = ApbDataW'(hits_q);
  assign increment[3] = ApbDataW'(misses_q);
  assign increment[4] = ApbDataW'(table_reads_q);
  assign increment[5] = ApbDataW'(data_reads_q);
  assign increment[6] = ApbDataW'(word_writes_q);
  assign increment[7] = ApbDataW'(late_wake_q);
  assign increment[8] = ApbDataW'(held_q);

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      bank_on_q <= '0;
    end else if (clear_i) begin
      count_q   <= '0;
      bank_on_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        count_q[index] <= count_q[index] + increment[index];
      end
      bank_on_q <= bank_on_q + BankOnW'(banks_powered_i);
    end
  end

  // BANK-ON UPPER HALF SNAPSHOT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_on_hi_q <= '0;
    end else if (snapshot_i) begin
      bank_on_hi_q <= bank_on_q[BankOnW-1:ApbDataW];
    end
  end

  assign count_o      = count_q;
  assign bank_on_lo_o = bank_on_q[ApbDataW-1:0];
  assign bank_on_hi_o = bank_on_hi_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_banks_powered_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(banks_powered_i) <= Cfg.NumBanks);
  a_rd_reqs_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(rd_reqs_i) <= Cfg.NumPorts) && (32'(held_i) <= Cfg.NumPorts));
`endif

endmodule
