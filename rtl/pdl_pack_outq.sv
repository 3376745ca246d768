// Word queue at the packer output, three words in and two out per clock.
module pdl_pack_outq #(
    parameter int unsigned Depth = 8,
    parameter int unsigned PushW = 3,
    parameter type entry_t = logic [7:0],
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PushCountW = $clog2(PushW + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   [PushCountW-1:0] push_count_i,
    input  entry_t [     PushW-1:0] push_i,
    output logic   [    CountW-1:0] free_o,

    output logic   [1:0] valid_o,
    input  logic         ready_i,
    output entry_t [1:0] head_o,

    output logic   [Depth-1:0] entry_valid_o,
    output entry_t [Depth-1:0] entries_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  entry_t [ Depth-1:0] mem_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [CountW-1:0] count_q;
  logic   [ Depth-1:0] occupied_q;
  logic   [       1:0] pop_count;

  function automatic logic [PtrW-1:0] wrap(input logic [PtrW:0] index);
    return (index >= (PtrW + 1)'(Depth)) ? PtrW'(index - (PtrW + 1)'(Depth)) : PtrW'(index);
  endfunction

  // HEAD
  assign valid_o[0] = (count_q != '0);
  assign valid_o[1] = (count_q > CountW'(1));
  assign head_o[0] = mem_q[rd_ptr_q];
  assign head_o[1] = mem_q[wrap({1'b0, rd_ptr_q}+1'b1)];
  assign pop_count = ready_i ? {valid_o[1], valid_o[0] && !valid_o[1]} : 2'd0;
  assign free_o = CountW'(Depth) - count_q;

  // POINTERS AND STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
      occupied_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(pop_count)) begin
          occupied_q[wrap({1'b0, rd_ptr_q}+(PtrW+1)'(k))] <= 1'b0;
        end
      end
      for (int k = 0; k < PushW; k++) begin
        if (k < 32'(push_count_i)) begin
          occupied_q[wrap({1'b0, wr_ptr_q}+(PtrW+1)'(k))] <= 1'b1;
        end
      end
      rd_ptr_q <= wrap({1'b0, rd_ptr_q} + (PtrW + 1)'(pop_count));
      wr_ptr_q <= wrap({1'b0, wr_ptr_q} + (PtrW + 1)'(push_count_i));
      count_q  <= count_q + CountW'(push_count_i) - CountW'(pop_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PushW; k++) begin
      if (k < 32'(push_count_i)) begin
        mem_q[wrap({1'b0, wr_ptr_q}+(PtrW+1)'(k))] <= push_i[k];
      end
    end
  end

  assign entry_valid_o = occupied_q;
  assign entries_o = mem_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountW'(push_count_i) <= free_o);
  a_push_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(push_count_i) <= PushW);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountW'($countones(
      occupied_q
  )) == count_q);
`endif

endmodule
