// Two-port RAM wrapper, one read and one write port, registered read data.
module pdl_ram_1r1w #(
    parameter  int unsigned Words = 32,
    parameter  int unsigned Width = 64,
    parameter  bit          Macro = 1'b0,  // a macro at any size
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef PDL_ASAP7_MACROS
  localparam int unsigned FlopBits = 4096;  // largest array kept in flops
  localparam bit UseMacro = Macro || (Words * Width > FlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // BEHAVIOURAL ARRAY
  // A read of the address written in the same clock returns the old
  // contents, as the register-file macros do.
  if (!UseMacro) begin : g_array
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`ifdef PDL_ASAP7_MACROS
  // ASAP7 MACRO TILING
  // The register file is chosen by its placed footprint, halo included. Read
  // data relies on the macro holding its output while its read enable is low.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } macro_t;

  localparam int unsigned NumKinds = 3;
  localparam int unsigned HaloNm = 2000;  // MACRO_PLACE_HALO on each side
  localparam macro_t Kinds[NumKinds] = '{
      '{depth: 128, width: 64, x_nm: 8360, y_nm: 33600},  // fakeregfile_128x64
      '{depth: 64, width: 64, x_nm: 8360, y_nm: 28000},  // fakeregfile_64x64
      '{depth: 32, width: 46, x_nm: 6080, y_nm: 16800}  // fakeregfile_32x46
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

    logic [ MacroAddrW-1:0]                  macro_waddr;
    logic [ MacroAddrW-1:0]                  macro_raddr;
    logic [       RowW-1:0]                  wrow;
    logic [       RowW-1:0]                  rrow;
    logic [       RowW-1:0]                  rrow_q;  // row of the last read
    logic [Cols*MacroW-1:0]                  wdata_wide;
    logic [       Rows-1:0][Cols*MacroW-1:0] rdata_rows;

    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign wrow        = (Rows > 1) ? RowW'(waddr_i >> MacroAddrW) : '0;
    assign rrow        = (Rows > 1) ? RowW'(raddr_i >> MacroAddrW) : '0;
    assign wdata_wide  = (Cols * MacroW)'(wdata_i);
    assign rdata_o     = Width'(rdata_rows[rrow_q]);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we_i && (wrow == RowW'(r));
      assign ren = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroW-1:0] wd;
        logic [MacroW-1:0] rd;

        assign wd = wdata_wide[c*MacroW+:MacroW];
        assign rdata_rows[r][c*MacroW+:MacroW] = rd;

        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> int'(waddr_i) < Words);
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> int'(raddr_i) < Words);
`endif

endmodule
