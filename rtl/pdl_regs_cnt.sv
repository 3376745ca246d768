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
  typedef struct packed {
    logic                  wr_beat;
    logic [PortCountW-1:0] rd_reqs;
    logic [LaneCountW-1:0] hits;
    logic [LaneCountW-1:0] misses;
    logic [LaneCountW-1:0] table_reads;
    logic [LaneCountW-1:0] data_reads;
    logic [BankCountW-1:0] word_writes;
    logic                  late_wake;
    logic [PortCountW-1:0] held;
  } events_t;

  events_t events;
  events_t events_q;

  assign events = '{
          wr_beat: wr_beat_i,
          rd_reqs: rd_reqs_i,
          hits: hits_i,
          misses: misses_i,
          table_reads: table_reads_i,
          data_reads: data_reads_i,
          word_writes: word_writes_i,
          late_wake: late_wake_i,
          held: held_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= clear_i ? '0 : events;
    end
  end

  // INCREMENTS IN REGISTER ORDER
  assign increment[0] = ApbDataW'(events_q.wr_beat);
  assign increment[1] = ApbDataW'(events_q.rd_reqs);
  assign increment[2] = ApbDataW'(events_q.hits);
  assign increment[3] = ApbDataW'(events_q.misses);
  assign increment[4] = ApbDataW'(events_q.table_reads);
  assign increment[5] = ApbDataW'(events_q.data_reads);
  assign increment[6] = ApbDataW'(events_q.word_writes);
  assign increment[7] = ApbDataW'(events_q.late_wake);
  assign increment[8] = ApbDataW'(events_q.held);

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
