// Round-robin arbiter with a one-hot grant, restarting after the last winner.
module pdl_bsch_arb #(
    parameter int unsigned Num = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [Num-1:0] req_i,
    output logic [Num-1:0] grant_o,

    // Grant a second request vector would get this clock, state unchanged
    input  logic [Num-1:0] trial_req_i,
    output logic [Num-1:0] trial_grant_o
);

  logic [Num-1:0] mask_q;  // requesters after the last winner
  logic [Num-1:0] mask_next;

  // Set below each bit, as a log-depth prefix OR. A linear chain over all
  // banks sits on the critical path of the scheduler, so it must stay a tree.
  function automatic logic [Num-1:0] below(input logic [Num-1:0] set);
    logic [Num-1:0] prefix;
    prefix = set;
    for (int shift = 1; shift < Num; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix << 1;
  endfunction

  // Lowest request after the last winner, else the lowest request. The masked
  // and the plain vectors are resolved side by side and chosen at the end.
  function automatic logic [Num-1:0] lowest(input logic [Num-1:0] request,
                                            input logic [Num-1:0] after);
    logic [Num-1:0] masked;
    masked = request & after;
    return (|masked) ? (masked & ~below(masked)) : (request & ~below(request));
  endfunction

  // GRANTS
  // The trial grant uses the same round-robin state and leaves it unchanged.
  assign grant_o       = lowest(req_i, mask_q);
  assign trial_grant_o = lowest(trial_req_i, mask_q);
  assign mask_next     = (|(req_i & mask_q)) ? below(req_i & mask_q) : below(req_i);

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
  a_trial_same_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trial_req_i == req_i) |-> (trial_grant_o == grant_o));
`endif

endmodule
