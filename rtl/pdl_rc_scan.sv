// Delivery scan of one refill over the waiting reorder entries of every port.
module pdl_rc_scan #(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned Depth = 32,
    parameter int unsigned IdW = 3,
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic                                    valid_i,
    input logic [     IdW-1:0]                     id_i,
    input logic [NumPorts-1:0][Depth-1:0]          wait_i,
    input logic [NumPorts-1:0][Depth-1:0][IdW-1:0] wait_id_i,
    input logic [NumPorts-1:0]                     room_i,

    output logic [NumPorts-1:0]           take_o,
    output logic [NumPorts-1:0][IdxW-1:0] idx_o,
    output logic                          done_o
);

  // One entry per port per clock. The scan is done when no entry is left
  // after this clock's takes.
  always_comb begin
    logic all_done;
    all_done = 1'b1;
    take_o = '0;
    idx_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      logic [Depth-1:0] match;
      logic             any;
      logic             more;
      for (int i = 0; i < Depth; i++) begin
        match[i] = wait_i[p][i] && (wait_id_i[p][i] == id_i);
      end
      any  = (match != '0);
      more = ((match & (match - 1'b1)) != '0);
      for (int i = Depth - 1; i >= 0; i--) begin
        if (match[i]) begin
          idx_o[p] = IdxW'(i);
        end
      end
      take_o[p] = valid_i && any && room_i[p];
      if (any && (!take_o[p] || more)) begin
        all_done = 1'b0;
      end
    end
    done_o = valid_i && all_done;
  end

endmodule
