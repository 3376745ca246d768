// Wake threshold, chain bound and configuration check, three register stages.
module pdl_pwr_thresh
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    localparam int unsigned BankPages = bank_pages(Cfg),
    localparam int unsigned PageCountW = $clog2(BankPages + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [          15:0] wake_latency_i,
    input  logic [           8:0] fill_rate_i,
    input  logic [           7:0] table_pages_i,
    input  logic                  bd10_i,
    input  logic [           9:0] row_words_i,
    input  logic [      RowW-1:0] height_ctus_i,
    input  logic                  geom_err_i,
    output logic [          15:0] threshold_o,
    output logic [PageCountW-1:0] prefetch_page_o,  // first page at or past the threshold
    output logic [      ChainW:0] chain_limit_o,    // most banks a picture can need
    output logic                  cfg_err_o
);

  localparam int unsigned ProductW = 25;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned PagesW = SumW - 15;
  localparam int unsigned ThresholdW = PagesW + 1;
  localparam int unsigned CompareW = ThresholdW + 1;
  localparam logic [SumW-1:0] RunAheadBits = SumW'(run_ahead_words(Cfg) * WordBits);
  localparam logic [SumW-1:0] RoundUp = SumW'(PageBits - 1);
  localparam logic [ThresholdW-1:0] ExtraPages = ThresholdW'(Cfg.NumCtx + 1);
  localparam int unsigned RowBitsW = 23;
  localparam int unsigned RowPagesW = 8;
  localparam int unsigned PicturePagesW = 17;
  localparam int unsigned BankShift = $clog2(BankPages);
  localparam logic [PicturePagesW-1:0] ChainPages = PicturePagesW'(ChainLen * BankPages);
  // Full-range group: 24 blocks of BD + 16 BD bits
  localparam logic [RowBitsW-1:0] GroupBits8 = RowBitsW'(GroupBlocks * 17 * 8);
  localparam logic [RowBitsW-1:0] GroupBits10 = RowBitsW'(GroupBlocks * 17 * 10);

  logic [     ProductW-1:0] product_q;
  // The low bits fall away in the shift by the page size.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         SumW-1:0] bits_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   ThresholdW-1:0] threshold_q;
  logic [   PageCountW-1:0] prefetch_page_q;
  logic                     cfg_err_q;
  logic [     CompareW-1:0] threshold_wide;
  logic [     CompareW-1:0] first_data_page;

  logic [              9:0] row_groups;
  logic [     RowBitsW-1:0] row_bits;
  logic [    RowPagesW-1:0] row_pages_q;
  logic [         RowW-1:0] rows_q;
  logic [              7:0] table_pages_q;
  logic [PicturePagesW-1:0] picture_pages_q;
  logic [         ChainW:0] picture_banks;  // valid when not over the chain
  logic                     chain_over;
  logic [         ChainW:0] chain_limit_q;

  // WAKE LATENCY TIMES FILL RATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else begin
      product_q <= wake_latency_i * fill_rate_i;
    end
  end

  // PAGES FILLED WHILE WAKING, ROUNDED UP
  assign bits_ahead = SumW'(product_q) + RunAheadBits + RoundUp;

  // Reset to a zero threshold, so a legal configuration shows no error while
  // the stages fill after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
    end else begin
      threshold_q <= ThresholdW'(bits_ahead[SumW-1:15]) + ExtraPages;
    end
  end

  // PREFETCH PAGE AND CONFIGURATION ERROR
  assign threshold_wide  = CompareW'(threshold_q);
  assign first_data_page = CompareW'(table_pages_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_page_q <= '0;
      cfg_err_q       <= 1'b0;
    end else begin
      if (threshold_wide >= CompareW'(BankPages)) begin
        prefetch_page_q <= '0;
      end else begin
        prefetch_page_q <= PageCountW'(CompareW'(BankPages) - threshold_wide);
      end
      cfg_err_q <= (threshold_wide + first_data_page >= CompareW'(BankPages)) || geom_err_i ||
          chain_over;
    end
  end

  // CHAIN BOUND
  // Every CTU row is started once per picture and starts at most one fresh page, so a
  // picture of full-range blocks needs at most a row's pages, rounded up, per CTU row.
  // The row count and table pages move with the row pages, so that a geometry change
  // never mixes two geometries and raises a false configuration error.
  assign row_groups = row_words_i - 1'b1;
  assign row_bits = bd10_i ? RowBitsW'(row_groups) * GroupBits10 :
      RowBitsW'(row_groups) * GroupBits8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pages_q     <= '0;
      rows_q          <= '0;
      table_pages_q   <= '0;
      picture_pages_q <= '0;
    end else begin
      row_pages_q <= RowPagesW'((row_bits + RowBitsW'(PageBits - 1)) >> 15);
      rows_q <= height_ctus_i;
      table_pages_q <= table_pages_i;
      picture_pages_q <= PicturePagesW'(row_pages_q) * PicturePagesW'(rows_q) +
          PicturePagesW'(table_pages_q);
    end
  end

  assign picture_banks =
      (ChainW + 1)'((picture_pages_q + PicturePagesW'(BankPages - 1)) >> BankShift);
  assign chain_over = (picture_pages_q > ChainPages);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_limit_q <= (ChainW + 1)'(ChainLen);
    end else begin
      chain_limit_q <= chain_over ? (ChainW + 1)'(ChainLen) : picture_banks;
    end
  end

  assign threshold_o     = 16'(threshold_q);
  assign prefetch_page_o = prefetch_page_q;
  assign chain_limit_o   = chain_limit_q;
  assign cfg_err_o       = cfg_err_q;

endmodule
