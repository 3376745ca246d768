// Round-robin lookup grant of one bank, port heads first.
module pdl_rc_arb #(
    parameter  int unsigned NumPorts = 4,
    localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] new_valid_i,
    input logic [NumPorts-1:0] new_head_i,
    input logic [NumPorts-1:0] rep_valid_i,
    input logic [NumPorts-1:0] rep_head_i,
    input logic [NumPorts-1:0] credit_ok_i,
    input logic                block_i,      // slot taken by a refill or the walk

    output logic                offered_o,
    output logic                grant_o,
    output logic [PortIdxW-1:0] grant_port_o,
    output logic                grant_rep_o,
    output logic [NumPorts-1:0] new_grant_o,
    output logic [NumPorts-1:0] rep_grant_o
);

  // Source p is the new request of port p, NumPorts + p its replay
  localparam int unsigned NumSrc = 2 * NumPorts;

  logic [NumSrc-1:0] src_valid;
  logic [NumSrc-1:0] src_head;
  logic [NumSrc-1:0] after_q;  // sources after the last winner
  logic [NumSrc-1:0] head_pick;
  logic [NumSrc-1:0] any_pick;
  logic [NumSrc-1:0] winner;

  // Bit i is set when any bit below i is set
  function automatic logic [NumSrc-1:0] below(logic [NumSrc-1:0] bits);
    logic [NumSrc-1:0] seen;
    seen = bits << 1;
    for (int span = 1; span < NumSrc; span = 2 * span) begin
      seen = seen | (seen << span);
    end
    return seen;
  endfunction

  // Lowest request after the last winner, else the lowest request
  function automatic logic [NumSrc-1:0] pick(logic [NumSrc-1:0] request, logic [NumSrc-1:0] after);
    logic [NumSrc-1:0] late;
    late = request & after;
    return (late != '0) ? (late & ~below(late)) : (request & ~below(request));
  endfunction

  // CANDIDATES
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      src_valid[p] = new_valid_i[p] && credit_ok_i[p];
      src_head[p] = new_head_i[p];
      src_valid[NumPorts+p] = rep_valid_i[p] && credit_ok_i[p];
      src_head[NumPorts+p] = rep_head_i[p];
    end
  end

  assign offered_o = (src_valid != '0);

  // ROUND ROBIN
  // Both picks run in parallel, and the heads decide between them last.
  assign head_pick = pick(src_valid & src_head, after_q);
  assign any_pick = pick(src_valid, after_q);
  assign winner = ((src_valid & src_head) != '0) ? head_pick : any_pick;

  assign grant_o = offered_o && !block_i;
  assign new_grant_o = winner[NumPorts-1:0] & {NumPorts{!block_i}};
  assign rep_grant_o = winner[NumSrc-1:NumPorts] & {NumPorts{!block_i}};

  // Winner index for the data mux
  always_comb begin
    grant_port_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (winner[p] || winner[NumPorts+p]) begin
        grant_port_o = grant_port_o | PortIdxW'(p);
      end
    end
  end

  assign grant_rep_o = (winner[NumSrc-1:NumPorts] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '1;
    end else if (grant_o) begin
      after_q <= below(winner);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Index search of the same grant, from the first source after the last winner
  localparam int unsigned SrcW = $clog2(NumSrc);
  logic [NumSrc-1:0] search_pick;

  always_comb begin
    int start;
    start = 0;
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (after_q[s]) begin
        start = s;
      end
    end
    search_pick = '0;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      logic [SrcW-1:0] s;
      s = SrcW'((start + k) % NumSrc);
      if (((src_valid & src_head) != '0) ? (src_valid[s] && src_head[s]) : src_valid[s]) begin
        search_pick = '0;
        search_pick[s] = 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rep_grant_o, new_grant_o}));
  a_grant_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o |-> $onehot(
      {rep_grant_o, new_grant_o}
  ) && (winner & ~src_valid) == '0);
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o && ((src_valid & src_head) != '0) |-> (winner & ~src_head) == '0);
  a_search_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner == search_pick);
  a_after_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((after_q << 1) & ~after_q) == '0);
`endif

endmodule
