// One-port RAM wrapper, registered read data.
module pdl_ram_1rw #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef PDL_ASAP7_MACROS
  localparam int unsigned FlopBits = 4096;  // largest array kept in flops
  localparam bit UseMacro = (Words * Width > FlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // BEHAVIOURAL ARRAY
  if (!UseMacro) begin : g_array
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

`ifdef PDL_ASAP7_MACROS
  // ASAP7 MACRO TILING
  // The macro is chosen by its placed footprint, halo included, so a shape
  // that fits the array exactly can lose to fewer, larger macros. Read data
  // relies on the macro holding its output while it is not read, and on a
  // write leaving the output unchanged.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } macro_t;

  localparam int unsigned NumKinds = 5;
  localparam int unsigned HaloNm = 2000;  // MACRO_PLACE_HALO on each side
  localparam macro_t Kinds[NumKinds] = '{
      '{depth: 256, width: 32, x_nm: 8360, y_nm: 42000},  // fakeram7_256x32
      '{depth: 2048, width: 39, x_nm: 20330, y_nm: 166600},  // fakeram7_2048x39
      '{depth: 256, width: 256, x_nm: 33250, y_nm: 84000},  // fakeram7_256x256
      '{depth: 256, width: 64, x_nm: 16720, y_nm: 42000},  // fakeram_256x64
      '{depth: 128, width: 64, x_nm: 16720, y_nm: 21600}  // fakeram7_128x64
  };

  function automatic int unsigned best_kind();
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     tiles;
    int unsigned     best;
    best_cost = '1;
    best = 0;
    for (int k = 0; k < NumKinds; k++) begin
      tiles = ((Words + Kinds[k].depth - 1) / Kinds[k].depth)
          * ((Width + Kinds[k].width - 1) / Kinds[k].width);
      cost = 64'(tiles) * 64'(Kinds[k].x_nm + 2 * HaloNm) * 64'(Kinds[k].y_nm + 2 * HaloNm);
      if (cost < best_cost) begin
        best_cost = cost;
        best = k;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = best_kind();
    localparam int unsigned Depth = Kinds[Kind].depth;
    localparam int unsigned MacroW = Kinds[Kind].width;
    localparam int unsigned MacroAddrW = $clog2(Depth);
    localparam int unsigned Rows = (Words + Depth - 1) / Depth;
    localparam int unsigned Cols = (Width + MacroW - 1) / MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [ MacroAddrW-1:0]                  macro_addr;
    logic [       RowW-1:0]                  row;
    logic [       RowW-1:0]                  row_q;  // row of the last read
    logic [Cols*MacroW-1:0]                  wdata_wide;
    logic [       Rows-1:0][Cols*MacroW-1:0] rdata_rows;

    assign macro_addr = MacroAddrW'(addr_i);
    assign row        = (Rows > 1) ? RowW'(addr_i >> MacroAddrW) : '0;
    assign wdata_wide = (Cols * MacroW)'(wdata_i);
    assign rdata_o    = Width'(rdata_rows[row_q]);

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = en_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroW-1:0] wd;
        logic [MacroW-1:0] rd;

        assign wd = wdata_wide[c*MacroW+:MacroW];
        assign rdata_rows[r][c*MacroW+:MacroW] = rd;

        case (Kind)
          0: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> int'(addr_i) < Words);
`endif

endmodule
