// One read port of a fetch pipe: request queue, answer credits and the answer queue.
module pdl_mc_fetch_port
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge,
    parameter type rd_req_t = pdl_pkg::pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_pkg::pdl_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Walker side
    output logic    can_push_o,
    input  logic    push_i,
    input  rd_req_t push_req_i,

    // Read port
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    output logic    rd_rsp_ready_o,
    input  rd_rsp_t rd_rsp_i,

    // Answer queue head
    output logic        head_valid_o,
    output pdl_mc_blk_t head_o,
    input  logic        pop_i,

    output logic requested_o,
    output logic read_error_o
);

  localparam int unsigned Depth = Cfg.PortFifoDepth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned MaxInFlight = 32;
  localparam int unsigned InFlightW = $clog2(MaxInFlight + 1);
  localparam int unsigned ReqDepth = 2;
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned BlkW = $bits(pdl_mc_blk_t);

  // No answer is taken in the first clock after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign rd_rsp_ready_o = live_q;

  // REQUEST QUEUE
  logic                 req_full;
  logic                 req_empty;
  logic [ReqCountW-1:0] req_count;
  logic [InFlightW-1:0] in_flight_q;
  logic                 req_taken;
  logic                 rsp_taken;

  pdl_fifo #(
      .Depth (ReqDepth),
      .data_t(rd_req_t)
  ) u_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (push_req_i),
      .full_o (req_full),
      .pop_i  (req_taken),
      .data_o (rd_req_o),
      .empty_o(req_empty),
      .count_o(req_count)
  );

  // In flight only grows by this port's own handshake, so a raised valid stays up
  assign rd_req_valid_o = !req_empty && (in_flight_q < InFlightW'(MaxInFlight));
  assign req_taken = rd_req_valid_o && rd_req_ready_i;
  assign rsp_taken = rd_rsp_valid_i && rd_rsp_ready_o;
  assign requested_o = req_taken;
  assign read_error_o = rsp_taken && rd_rsp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(req_taken) - InFlightW'(rsp_taken);
    end
  end

  // ANSWER CREDITS
  // Every queued request, request in flight and held answer owns one entry
  // of the answer queue, so an answer always finds room.
  logic [CountW-1:0] free_q;

  assign can_push_o = !req_full && (free_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= CountW'(Depth);
    end else begin
      free_q <= free_q - CountW'(push_i) + CountW'(pop_i);
    end
  end

  // ANSWER STORAGE
  pdl_mc_blk_t              answer;
  logic        [ AddrW-1:0] wr_ptr_q;
  logic        [ AddrW-1:0] rd_ptr_q;
  logic        [CountW-1:0] stored_q;
  logic                     ram_read;
  logic        [  BlkW-1:0] ram_rdata;

  always_comb begin
    answer = '0;
    answer.err = rd_rsp_i.err;
    if (!rd_rsp_i.err) begin
      answer.samples = rd_rsp_i.samples;
    end
  end

  pdl_ram_1r1w #(
      .Words(Depth),
      .Width(BlkW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (rsp_taken),
      .waddr_i(wr_ptr_q),
      .wdata_i(answer),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
    end else begin
      if (rsp_taken) begin
        wr_ptr_q <= (wr_ptr_q == AddrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == AddrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(rsp_taken) - CountW'(ram_read);
    end
  end

  // PREFETCH
  // Two registers hold the head and the next answer. A read is started
  // when, after this clock's pop, the registers and the read under way
  // leave room, which keeps one pop per clock going.
  localparam int unsigned PrefetchDepth = 2;

  pdl_mc_blk_t [PrefetchDepth-1:0] prefetch_q;
  logic        [              1:0] prefetch_count_q;
  logic                            reading_q;
  logic        [              1:0] after_pop;

  assign after_pop = prefetch_count_q - 2'(pop_i);
  assign ram_read = (stored_q != '0) && (after_pop + 2'(reading_q) < 2'(PrefetchDepth));
  assign head_valid_o = (prefetch_count_q != '0);
  assign head_o = prefetch_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_count_q <= '0;
      reading_q        <= 1'b0;
    end else begin
      prefetch_count_q <= after_pop + 2'(reading_q);
      reading_q        <= ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      prefetch_q[0] <= prefetch_q[1];
    end
    if (reading_q) begin
      prefetch_q[after_pop[0]] <= ram_rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= InFlightW'(MaxInFlight));
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_taken |-> in_flight_q != '0);
  a_push_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> can_push_o);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= CountW'(Depth));
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_q) + 32'(req_count) + 32'(in_flight_q) + 32'(stored_q) + 32'(reading_q)
      + 32'(prefetch_count_q) == 32'(Depth));
  a_storage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_taken |-> stored_q < CountW'(Depth));
  a_in_flight_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(in_flight_q) + 32'(stored_q) + 32'(reading_q) + 32'(prefetch_count_q) <= 32'(Depth));
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  a_prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(prefetch_count_q) + 32'(reading_q) <= PrefetchDepth);
  a_no_request_first_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q |-> !rd_req_valid_o);
  a_answer_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> rd_rsp_ready_o);
`endif

endmodule
