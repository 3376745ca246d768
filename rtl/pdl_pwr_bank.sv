// Power request and acknowledge handshake of one bank.
module pdl_pwr_bank (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic take_i,    // bank leaves the pool, raise the request
    input  logic down_i,    // lower the request once acknowledged and idle
    input  logic return_i,  // bank rejoins the pool
    input  logic idle_i,
    input  logic ack_i,
    output logic req_o,
    output logic awake_o,   // request and acknowledge high, not draining
    output logic on_o,
    output logic free_o,
    output logic off_o      // owned, request and acknowledge both low
);

  // STATES
  // Bit 1 is the request, so the pin comes straight from a flop.
  typedef enum logic [1:0] {
    BankFree  = 2'b00,
    BankOff   = 2'b01,
    BankOn    = 2'b10,
    BankDrain = 2'b11
  } bank_state_e;

  bank_state_e state_q;
  bank_state_e state_d;
  logic        ack_q;

  // ACKNOWLEDGE SAMPLE
  // Reset assumes the acknowledge is high, so a bank still powering down
  // after reset stays out of the pool until it is seen low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b1;
    end else begin
      ack_q <= ack_i;
    end
  end

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BankFree: begin
        if (take_i) begin
          state_d = BankOn;
        end
      end
      BankOn: begin
        if (down_i) begin
          state_d = BankDrain;
        end
      end
      BankDrain: begin
        if (ack_q && idle_i) begin
          state_d = BankOff;
        end
      end
      BankOff: begin
        if (return_i) begin
          state_d = BankFree;
        end
      end
      default: state_d = BankFree;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BankFree;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  assign req_o   = state_q[1];
  assign on_o    = req_o && ack_q;
  assign awake_o = (state_q == BankOn) && ack_q;
  assign free_o  = (state_q == BankFree) && !ack_q;
  assign off_o   = (state_q == BankOff) && !ack_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_falls_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(req_o) |-> $past(ack_i));
  a_req_rises_with_ack_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(req_o) |-> !$past(ack_i));
  a_req_falls_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(req_o) |-> $past(idle_i));
  a_take_from_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> free_o);
  a_return_when_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_i |-> off_o);
`endif

endmodule
