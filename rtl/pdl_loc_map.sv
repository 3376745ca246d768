// Locator front end: a miss to its block index and table word.
module pdl_loc_map
  import pdl_pkg::*;
#(
    parameter type miss_t = pdl_miss_t,
    localparam int unsigned BlockIdxW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input pdl_ctu_e       ctu_size_i,
    input logic     [9:0] row_words_i,

    input  logic  miss_valid_i,
    output logic  miss_ready_o,
    input  miss_t miss_i,

    // Block and its table word, held until taken
    output logic                        key_valid_o,
    input  logic                        key_take_i,
    output logic [           SlotW-1:0] key_slot_o,
    output logic [$bits(miss_i.id)-1:0] key_id_o,
    output logic [       BlockIdxW-1:0] key_j_o,
    output logic [      TableWordW-1:0] key_index_o,

    output logic             accept_o,
    output logic [SlotW-1:0] accept_slot_o
);

  localparam int unsigned MissIdW = $bits(miss_i.id);
  localparam int unsigned ColUnitW = 12;

  // INPUT QUEUE
  logic  in_full;
  logic  in_empty;
  logic  in_pop;
  miss_t in_head;

  // Occupancy is not needed, only full and empty
  /* verilator lint_off PINCONNECTEMPTY */
  pdl_fifo #(
      .Depth (2),
      .data_t(miss_t)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (accept_o),
      .data_i (miss_i),
      .full_o (in_full),
      .pop_i  (in_pop),
      .data_o (in_head),
      .empty_o(in_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Misses are refused during reset and in the first clock after it
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign miss_ready_o  = run_q && !in_full;
  assign accept_o      = miss_valid_i && miss_ready_o;
  assign accept_slot_o = miss_i.slot;

  // GROUP AND BLOCK INDEX
  logic [     RowW-1:0] map_row;
  logic [          7:0] map_col;
  logic [          3:0] map_unit;
  logic [ ColUnitW-1:0] map_colunit;
  logic [BlockIdxW-1:0] map_j;
  logic [          1:0] unit_x;
  logic [          1:0] unit_y;

  always_comb begin
    logic luma;
    luma   = (in_head.plane == PlaneY);
    unit_x = luma ? in_head.x[3:2] : in_head.x[2:1];
    unit_y = luma ? in_head.y[3:2] : in_head.y[2:1];
    if (luma) begin
      map_j = {1'b0, in_head.y[1], in_head.x[1], in_head.y[0], in_head.x[0]};
    end else begin
      map_j = {1'b1, 1'b0, (in_head.plane == PlaneCr), in_head.y[0], in_head.x[0]};
    end
    unique case (ctu_size_i)
      Ctu32: begin
        map_col     = 8'(in_head.x >> (luma ? 3 : 2));
        map_row     = RowW'(in_head.y >> (luma ? 3 : 2));
        map_unit    = {2'b00, unit_y[0], unit_x[0]};
        map_colunit = ColUnitW'({map_col, map_unit[1:0]});
      end
      Ctu64: begin
        map_col     = 8'(in_head.x >> (luma ? 4 : 3));
        map_row     = RowW'(in_head.y >> (luma ? 4 : 3));
        map_unit    = {unit_y[1], unit_x[1], unit_y[0], unit_x[0]};
        map_colunit = {map_col, map_unit};
      end
      default: begin
        map_col     = 8'(in_head.x >> (luma ? 2 : 1));
        map_row     = RowW'(in_head.y >> (luma ? 2 : 1));
        map_unit    = '0;
        map_colunit = ColUnitW'(map_col);
      end
    endcase
  end

  // MAP PIPELINE
  logic                  a_valid_q;
  logic [     SlotW-1:0] a_slot_q;
  logic [   MissIdW-1:0] a_id_q;
  logic [ BlockIdxW-1:0] a_j_q;
  logic [      RowW-1:0] a_row_q;
  logic [  ColUnitW-1:0] a_colunit_q;
  logic                  b_valid_q;
  logic [     SlotW-1:0] b_slot_q;
  logic [   MissIdW-1:0] b_id_q;
  logic [ BlockIdxW-1:0] b_j_q;
  logic [TableWordW-1:0] b_prod_q;
  logic [  ColUnitW-1:0] b_colunit_q;
  logic                  c_valid_q;
  logic [     SlotW-1:0] c_slot_q;
  logic [   MissIdW-1:0] c_id_q;
  logic [ BlockIdxW-1:0] c_j_q;
  logic [TableWordW-1:0] c_index_q;
  logic                  a_en;
  logic                  b_en;
  logic                  c_en;

  assign c_en   = !c_valid_q || key_take_i;
  assign b_en   = !b_valid_q || c_en;
  assign a_en   = !a_valid_q || b_en;
  assign in_pop = a_en && !in_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      if (a_en) begin
        a_valid_q <= !in_empty;
      end
      if (b_en) begin
        b_valid_q <= a_valid_q;
      end
      if (c_en) begin
        c_valid_q <= b_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_en) begin
      a_slot_q    <= in_head.slot;
      a_id_q      <= in_head.id;
      a_j_q       <= map_j;
      a_row_q     <= map_row;
      a_colunit_q <= map_colunit;
    end
    if (b_en) begin
      b_slot_q    <= a_slot_q;
      b_id_q      <= a_id_q;
      b_j_q       <= a_j_q;
      b_prod_q    <= TableWordW'(a_row_q * row_words_i);
      b_colunit_q <= a_colunit_q;
    end
    if (c_en) begin
      c_slot_q  <= b_slot_q;
      c_id_q    <= b_id_q;
      c_j_q     <= b_j_q;
      c_index_q <= b_prod_q + TableWordW'(b_colunit_q);
    end
  end

  assign key_valid_o = c_valid_q;
  assign key_slot_o  = c_slot_q;
  assign key_id_o    = c_id_q;
  assign key_j_o     = c_j_q;
  assign key_index_o = c_index_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_miss_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_valid_i && !miss_ready_o |=> miss_valid_i && $stable(
      miss_i
  ));
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_take_i |-> key_valid_o);
`endif

endmodule
