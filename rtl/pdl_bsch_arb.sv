// Round-robin arbiter with a one-hot grant, restarting after the last winner.
module pdl_bsch_arb #(
    parameter int unsigned Num = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [Num-1:0] req_i,
    output logic [Num-1:0] grant_o
);

  logic [Num-1:0] mask_q;  // requesters after the last winner
  logic [Num-1:0] masked;
  logic [Num-1:0] pick;
  logic [Num-1:0] mask_next;

  assign masked = req_i & mask_q;
  assign pick   = (|masked) ? masked : req_i;

  // LOWEST REQUEST WINS
  always_comb begin
    logic found;
    found = 1'b0;
    for (int i = 0; i < Num; i++) begin
      grant_o[i] = pick[i] && !found;
      found      = found || pick[i];
    end
  end

  // NEXT MASK
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < Num; i++) begin
      mask_next[i] = seen;
      seen         = seen || grant_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (|req_i) begin
      mask_q <= mask_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|grant_o));
`endif

endmodule
