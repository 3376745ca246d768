// Flop-based first-in first-out queue with registered status.
module pdl_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic [7:0],
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  data_t             data_i,
    output logic              full_o,
    input  logic              pop_i,
    output data_t             data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t [Depth-1:0] mem_q;
  logic  [PtrW-1:0]  wr_ptr_q;
  logic  [PtrW-1:0]  rd_ptr_q;
  logic  [CountW-1:0] count_q;

  logic push;
  logic pop;

  assign push    = push_i && !full_o;
  assign pop     = pop_i && !empty_o;
  assign full_o  = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = mem_q[rd_ptr_q];

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
`endif

endmodule
