package pdl_mc_port_selftest_pkg;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_ref_pkg::*;

  `include "pdl_mc_port_model.svh"
endpackage

module pdl_mc_port_selftest;
  import pdl_pkg::*;
  import pdl_mc_ref_pkg::*;
  import pdl_mc_port_selftest_pkg::*;

  localparam int unsigned Width = 64;
  localparam int unsigned Height = 32;
  localparam int unsigned Ports = 4;

  typedef struct {
    pdl_rd_req_t     request;
    longint unsigned accepted;
  } sent_t;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  pdl_mc_port_if port (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pdl_mc_ref_model  model;
  pdl_mc_picture    picture;
  pdl_mc_port_model port_model;

  int unsigned     failures = 0;
  int unsigned     checks = 0;
  longint unsigned edges = 0;

  pdl_rd_req_t     to_send[Ports][$];
  sent_t           sent[Ports][$];
  longint unsigned answered = 0;
  int unsigned     latency_seen[int unsigned];
  bit              hold_valid = 0;  // keep valid without a payload change

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", message);
    end
  endfunction

  function automatic pdl_rd_req_t request_of(int unsigned plane, int unsigned x, int unsigned y);
    pdl_rd_req_t request;
    request.slot = 3;
    request.plane = pdl_plane_e'(plane);
    request.x = BlkXW'(x);
    request.y = BlkYW'(y);
    return request;
  endfunction

  // REQUESTER
  // Drives a moment after the rising edge and looks at the edge itself.
  // Answers are checked against the picture and the error blocks.
  always @(posedge clk) begin
    edges++;
    for (int p = 0; p < Ports; p++) begin
      if (rst_n && port.rsp_valid[p] && port.rsp_ready[p]) begin
        bit err;
        logic [BlockSamples-1:0][SampleW-1:0] samples;
        sent_t item;
        check(sent[p].size() != 0, $sformatf("port %0d: answer with nothing sent", p));
        if (sent[p].size() != 0) begin
          item = sent[p].pop_front();
          model.answer(item.request.slot, item.request.plane, item.request.x, item.request.y, err,
                       samples);
          check(port.rsp[p].err == err && port.rsp[p].samples == samples,
                $sformatf("port %0d: answer to plane %0d x %0d y %0d", p, item.request.plane,
                          item.request.x, item.request.y));
          if (latency_seen.exists(int'(edges - item.accepted)))
            latency_seen[int'(edges-item.accepted)]++;
          else latency_seen[int'(edges-item.accepted)] = 1;
          answered++;
        end
      end
      if (rst_n && port.req_valid[p] && port.req_ready[p]) begin
        sent_t item;
        item.request = port.req[p];
        item.accepted = edges;
        sent[p].push_back(item);
        void'(to_send[p].pop_front());
      end
    end
    #1;
    for (int p = 0; p < Ports; p++) begin
      if (!hold_valid) begin
        port.req_valid[p] = to_send[p].size() != 0 && sent[p].size() < 32;
        if (port.req_valid[p]) port.req[p] = to_send[p][0];
      end
    end
  end

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    while (waited < limit) begin
      bit busy = 0;
      for (int p = 0; p < Ports; p++) if (to_send[p].size() != 0 || sent[p].size() != 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "traffic finished");
  endtask

  task automatic queue_blocks(int unsigned count);
    for (int n = 0; n < int'(count); n++) begin
      int unsigned plane = $urandom_range(2, 0);
      to_send[n%Ports].push_back(request_of(plane, $urandom_range(plane == 0 ? 15 : 7, 0),
                                            $urandom_range(plane == 0 ? 7 : 3, 0)));
    end
  endtask

  initial begin
    longint unsigned accepted_before, start;
    model = new();
    picture = new(Width, Height, 10);
    picture.fill_random(21);
    model.set_picture(3, picture);
    model.add_error_block(3, 1, 2, 1);
    model.add_error_block(3, 0, 5, 5);
    port_model = new(port, Ports, model);
    port_model.set_geometry(Width, Height);
    port.req_valid = '0;
    port.rsp_ready = '0;
    port.req = '0;
    fork
      port_model.run();
    join_none

    repeat (4) @(posedge clk);
    #2 rst_n = 1;
    port.rsp_ready = '1;

    // Ideal: every answer exactly 8 clocks after its acceptance
    port_model.set_ideal();
    queue_blocks(400);
    wait_idle(2000);
    check(latency_seen.size() == 1 && latency_seen.exists(8), "ideal latency is 8 clocks");
    check(port_model.error_answers != 0, "error blocks were answered");

    // Random latency and stalls, still in order per port
    latency_seen.delete();
    port_model.set_random(1, 300);
    port_model.set_stalls(40);
    queue_blocks(2000);
    wait_idle(200000);
    check(latency_seen.size() > 50, "random latencies spread");
    foreach (latency_seen[l]) check(l >= 1 && l <= 300 + 32 * 300, "latency in range");

    // A hold on port 1 of 3000 clocks: nothing is accepted there meanwhile
    port_model.set_ideal();
    start = port_model.cycle + 10;
    port_model.add_hold(1, start, 3000);
    queue_blocks(200);
    repeat (20) @(posedge clk);
    accepted_before = port_model.requests[1];
    repeat (2900) @(posedge clk);
    check(port_model.requests[1] == accepted_before, "held port accepts nothing");
    check(port_model.requests[0] > 0, "other ports run during a hold");
    wait_idle(5000);
    port_model.holds.delete();

    check(port_model.violations == 0, $sformatf("%0d violations in legal traffic",
                                                port_model.violations));

    // VIOLATIONS
    // Each one below must be counted exactly once, eight in all
    $display("pdl_mc_port_selftest: the protocol errors reported next are made on purpose");
    port_model.set_fixed(2000);
    port_model.add_hold(0, port_model.cycle + 1, 100);
    to_send[0].push_back(request_of(0, 1, 1));
    @(posedge clk);
    @(posedge clk);
    #2;
    hold_valid = 1;
    port.req_valid[0] = 0;  // dropped while ready is low
    @(posedge clk);
    #2;
    port.req_valid[0] = 1;
    @(posedge clk);
    #2;
    port.req[0].x = 2;  // changed while ready is low
    repeat (2) @(posedge clk);
    @(negedge clk);
    check(port_model.valid_dropped == 1, $sformatf("valid dropped counted %0d times",
                                                   port_model.valid_dropped));
    check(port_model.request_changed == 1, $sformatf("request changed counted %0d times",
                                                     port_model.request_changed));
    // Released, the changed request is accepted and stays in flight
    port_model.holds.delete();
    repeat (2) @(posedge clk);
    #2;
    hold_valid = 0;
    to_send[0].delete();
    port.req_valid[0] = 0;
    @(posedge clk);

    // 33 in flight on port 2; the requester's own limit is bypassed here
    #2;
    hold_valid = 1;
    port.req_valid[2] = 1;
    port.req[2] = request_of(0, 0, 0);
    repeat (33) @(posedge clk);
    #2;
    port.req_valid[2] = 0;
    port.req[2] = request_of(3, 0, 0);  // plane 3
    port.req_valid[3] = 1;
    port.req[3] = request_of(3, 0, 0);
    @(posedge clk);
    #2;
    port.req[3] = request_of(1, 8, 0);  // outside the Cb plane
    @(posedge clk);
    #2;
    port.req_valid[3] = 0;
    port.rsp_ready[1] = 0;
    @(posedge clk);
    #2;
    port.rsp_ready[1] = 1;
    @(posedge clk);
    @(negedge clk);
    check(port_model.too_many_in_flight == 1, $sformatf("33 in flight counted %0d times",
                                                        port_model.too_many_in_flight));
    check(port_model.outside_plane == 2, $sformatf("outside the plane counted %0d times",
                                                   port_model.outside_plane));
    check(port_model.response_not_ready == 1, $sformatf("response ready low counted %0d times",
                                                        port_model.response_not_ready));

    // Reset forgets what is in flight; a request valid in reset is counted
    rst_n = 0;
    port.req_valid[0] = 1;
    @(posedge clk);
    #2;
    port.req_valid = '0;
    @(posedge clk);
    @(negedge clk);
    #2;
    rst_n = 1;
    port.req_valid[1] = 1;  // in the first clock after reset
    @(posedge clk);
    #2;
    port.req_valid = '0;
    @(posedge clk);
    @(negedge clk);
    check(port_model.valid_in_reset == 2, $sformatf("valid in reset counted %0d times",
                                                    port_model.valid_in_reset));
    check(port_model.idle(), "reset empties the ports");
    check(port_model.violations == 8, $sformatf("%0d violations, expected 8", port_model.violations));
    void'(port_model.report());

    $display("pdl_mc_port_selftest: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "pdl_mc_port_selftest failed");
    $finish;
  end
endmodule
