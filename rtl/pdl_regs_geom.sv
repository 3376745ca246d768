// Picture geometry derived from the sequence register inputs in two register stages.
module pdl_regs_geom
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  pdl_ctu_e             ctu_size_i,
    input  logic                 bd10_i,
    input  logic      [PelW-1:0] width_i,
    input  logic      [PelW-1:0] height_i,
    output pdl_geom_t            geom_o,

    // Geometry of the inputs one clock earlier, ahead of geom_o
    output logic [     7:0] width_ctus_now_o,
    output logic [RowW-1:0] height_ctus_now_o,
    output logic [     7:0] table_pages_now_o,
    output logic            err_now_o
);

  localparam int unsigned ExtW = PelW + 1;

  // FIRST STAGE: CTU GRID AND ROW LENGTH
  function automatic pdl_geom_t grid(pdl_ctu_e ctu_size, logic bd10, logic [PelW-1:0] width,
                                     logic [PelW-1:0] height);
    pdl_geom_t            geom;
    logic      [     2:0] shift;
    logic      [ExtW-1:0] round_up;
    logic      [ExtW-1:0] width_ctus;
    logic      [ExtW-1:0] height_ctus;
    logic      [     3:0] group_shift;
    logic                 bad_size;
    logic                 bad_depth;
    logic                 bad_ctu;
    logic                 bad_grid;

    shift = 3'd4 + {1'b0, ctu_size};
    round_up = (ExtW'(1) << shift) - ExtW'(1);
    width_ctus = (ExtW'(width) + round_up) >> shift;
    height_ctus = (ExtW'(height) + round_up) >> shift;
    group_shift = {1'b0, ctu_size, 1'b0};

    bad_size = (width == '0) || (height == '0) || (width[2:0] != '0) || (height[2:0] != '0) ||
        (32'(width) > Cfg.MaxWidth) || (32'(height) > Cfg.MaxHeight);
    bad_depth = bd10 && (Cfg.MaxBitDepth < 10);
    bad_ctu = (ctu_size != Ctu16) && (ctu_size != Ctu32) && (ctu_size != Ctu64);
    bad_grid = (width_ctus[ExtW-1:8] != '0) || (height_ctus[ExtW-1:RowW] != '0);

    geom = '0;
    geom.ctu_size = ctu_size;
    geom.bd10 = bd10;
    geom.width = width;
    geom.height = height;
    geom.width_ctus = width_ctus[7:0];
    geom.height_ctus = height_ctus[RowW-1:0];
    geom.groups_per_ctu = 5'd1 << group_shift;
    geom.row_words = (10'(width_ctus) << group_shift) + 10'd1;
    geom.err = bad_size || bad_depth || bad_ctu || bad_grid;
    return geom;
  endfunction

  // SECOND STAGE: TABLE SIZE
  function automatic pdl_geom_t table_size(pdl_geom_t geom_in);
    pdl_geom_t geom;
    geom             = geom_in;
    geom.table_words = TableWordW'(geom_in.height_ctus * geom_in.row_words);
    geom.table_pages = geom.table_words[15:8] + 8'(geom.table_words[7:0] != '0);
    return geom;
  endfunction

  localparam pdl_geom_t ResetGrid = grid(Ctu64, 1'b0, PelW'(Cfg.MaxWidth), PelW'(Cfg.MaxHeight));
  localparam pdl_geom_t ResetGeom = table_size(ResetGrid);

  if (ResetGeom.err) begin : g_bad_build
    $error("build maximum picture is not a valid geometry");
  end

  pdl_geom_t grid_q;
  pdl_geom_t grid_sized;
  pdl_geom_t geom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_q <= ResetGrid;
      geom_q <= ResetGeom;
    end else begin
      grid_q <= grid(ctu_size_i, bd10_i, width_i, height_i);
      geom_q <= grid_sized;
    end
  end

  assign grid_sized        = table_size(grid_q);
  assign geom_o            = geom_q;
  assign width_ctus_now_o  = grid_q.width_ctus;
  assign height_ctus_now_o = grid_q.height_ctus;
  assign table_pages_now_o = grid_sized.table_pages;
  assign err_now_o         = grid_q.err;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_rows_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !geom_q.err |->
      (32'(geom_q.height_ctus) <= MaxRows) && (geom_q.width_ctus != '0));
`endif

endmodule
