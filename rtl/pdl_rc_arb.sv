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
  localparam int unsigned SrcW = $clog2(NumSrc);

  logic [NumSrc-1:0] src_valid;
  logic [NumSrc-1:0] src_head;
  logic [NumSrc-1:0] src_mask;
  logic [  SrcW-1:0] rr_q;
  logic              found;
  logic [  SrcW-1:0] grant_src;

  // CANDIDATES
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      src_valid[p] = new_valid_i[p] && credit_ok_i[p];
      src_head[p] = new_head_i[p];
      src_valid[NumPorts+p] = rep_valid_i[p] && credit_ok_i[p];
      src_head[NumPorts+p] = rep_head_i[p];
    end
    src_mask = ((src_valid & src_head) != '0) ? (src_valid & src_head) : src_valid;
  end

  assign offered_o = (src_valid != '0);

  // ROUND ROBIN
  always_comb begin
    found = 1'b0;
    grant_src = '0;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      logic [SrcW-1:0] s;
      s = SrcW'((int'(rr_q) + k) % NumSrc);
      if (src_mask[s]) begin
        found = 1'b1;
        grant_src = s;
      end
    end
  end

  assign grant_o = found && !block_i;
  assign grant_port_o = PortIdxW'(int'(grant_src) % NumPorts);
  assign grant_rep_o = (int'(grant_src) >= NumPorts);

  always_comb begin
    new_grant_o = '0;
    rep_grant_o = '0;
    if (grant_o) begin
      if (grant_rep_o) begin
        rep_grant_o[grant_port_o] = 1'b1;
      end else begin
        new_grant_o[grant_port_o] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (grant_o) begin
      rr_q <= (int'(grant_src) == NumSrc - 1) ? '0 : grant_src + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({new_grant_o, rep_grant_o}));
  a_grant_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o |-> src_valid[grant_src]);
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o && ((src_valid & src_head) != '0) |-> src_head[grant_src]);
`endif

endmodule
