class pdl_mc_port_model;
  typedef struct {
    pdl_rd_req_t                          request;
    longint unsigned                      due;  // earliest rising edge that takes the answer
    bit                                   err;
    logic [BlockSamples-1:0][SampleW-1:0] samples;
  } answer_t;

  typedef struct {
    int unsigned     port;
    longint unsigned start;
    longint unsigned length;
  } hold_t;

  virtual pdl_mc_port_if vif;
  pdl_mc_ref_model       model;
  int unsigned           num_ports;
  int unsigned           pic_width = 0;
  int unsigned           pic_height = 0;

  // TIMING
  int unsigned min_latency = 8;
  int unsigned max_latency = 8;
  int unsigned ready_percent = 100;
  hold_t       holds[$];

  // PORT STATE
  answer_t         in_flight[8][$];
  bit              waiting[8];  // valid and not accepted at the last edge
  pdl_rd_req_t     waiting_request[8];
  longint unsigned cycle = 0;  // rising edges seen
  bit              reset_last = 1;  // reset at the previous rising edge

  // COUNTS
  longint unsigned requests[8];
  longint unsigned answers[8];
  longint unsigned held_clocks[8];  // request valid and ready low
  longint unsigned blocks_by_plane[3];
  longint unsigned error_answers = 0;
  int unsigned     most_in_flight[8];

  // Accepted requests in order per port, kept while log_requests is set
  bit              log_requests = 0;
  pdl_rd_req_t     request_log[8][$];

  // PROTOCOL VIOLATIONS
  longint unsigned violations = 0;
  longint unsigned too_many_in_flight = 0;
  longint unsigned response_not_ready = 0;
  longint unsigned valid_dropped = 0;
  longint unsigned request_changed = 0;
  longint unsigned outside_plane = 0;
  longint unsigned valid_in_reset = 0;  // also in the first clock after reset
  int unsigned     messages = 0;

  function new(virtual pdl_mc_port_if vif, int unsigned num_ports, pdl_mc_ref_model model);
    this.vif = vif;
    this.num_ports = num_ports;
    this.model = model;
    for (int p = 0; p < 8; p++) begin
      waiting[p] = 0;
      requests[p] = 0;
      answers[p] = 0;
      held_clocks[p] = 0;
      most_in_flight[p] = 0;
    end
    foreach (blocks_by_plane[plane]) blocks_by_plane[plane] = 0;
  endfunction

  // SETTINGS
  function void set_geometry(int unsigned pic_width, int unsigned pic_height);
    this.pic_width = pic_width;
    this.pic_height = pic_height;
  endfunction

  function void set_ideal();
    min_latency = 8;
    max_latency = 8;
    ready_percent = 100;
    holds.delete();
  endfunction

  function void set_fixed(int unsigned latency);
    min_latency = latency < 1 ? 1 : latency;
    max_latency = min_latency;
  endfunction

  function void set_random(int unsigned min_latency, int unsigned max_latency);
    this.min_latency = min_latency < 1 ? 1 : min_latency;
    this.max_latency = max_latency < this.min_latency ? this.min_latency : max_latency;
  endfunction

  function void set_stalls(int unsigned ready_percent);
    this.ready_percent = ready_percent > 100 ? 100 : ready_percent;
  endfunction

  function void add_hold(int unsigned port, longint unsigned start, longint unsigned length);
    hold_t hold;
    hold.port = port;
    hold.start = start;
    hold.length = length;
    holds.push_back(hold);
  endfunction

  // CHECKS
  function void violation(ref longint unsigned counter, input string message);
    counter++;
    violations++;
    messages++;
    if (messages <= 20) $display("ERROR: read port model, clock %0d: %s", cycle, message);
  endfunction

  function bit idle();
    for (int p = 0; p < int'(num_ports); p++)
      if (in_flight[p].size() != 0 || waiting[p]) return 0;
    return 1;
  endfunction

  function bit held(int unsigned port, longint unsigned edge_number);
    foreach (holds[n])
      if (holds[n].port == port && edge_number >= holds[n].start &&
          edge_number < holds[n].start + holds[n].length)
        return 1;
    return 0;
  endfunction

  function void accept(int unsigned port, pdl_rd_req_t request);
    answer_t item;
    int unsigned plane_width, plane_height;
    plane_width = request.plane == PlaneY ? pic_width : pic_width / 2;
    plane_height = request.plane == PlaneY ? pic_height : pic_height / 2;
    item.request = request;
    item.due = cycle + (min_latency == max_latency ? min_latency :
                        $urandom_range(max_latency, min_latency));
    if (pic_width == 0 || pic_height == 0)
      violation(outside_plane, "request before the picture geometry was set");
    if (request.plane > PlaneCr || request.x >= plane_width / 4 || request.y >= plane_height / 4) begin
      violation(outside_plane, $sformatf("port %0d: slot %0d plane %0d x %0d y %0d is outside the plane",
                                         port, request.slot, request.plane, request.x, request.y));
      item.err = 1;
      item.samples = '0;
    end else begin
      model.answer(request.slot, request.plane, request.x, request.y, item.err, item.samples);
      blocks_by_plane[request.plane]++;
    end
    if (item.err) error_answers++;
    requests[port]++;
    if (log_requests) request_log[port].push_back(request);
    in_flight[port].push_back(item);
    if (in_flight[port].size() > 32)
      violation(too_many_in_flight, $sformatf("port %0d: %0d requests in flight", port,
                                              in_flight[port].size()));
  endfunction

  // ONE CLOCK
  function void step();
    cycle++;
    // No port takes a transfer in reset or in the first clock after it
    if (!vif.rst_n_q || reset_last) begin
      for (int p = 0; p < int'(num_ports); p++) begin
        if (vif.req_valid_q[p])
          violation(valid_in_reset, $sformatf("port %0d: request valid in reset or the clock after it", p));
        in_flight[p].delete();
        waiting[p] = 0;
      end
    end else begin
      for (int p = 0; p < int'(num_ports); p++) begin
        if (vif.rsp_valid_q[p] && vif.rsp_ready_q[p]) begin
          void'(in_flight[p].pop_front());
          answers[p]++;
        end
        if (!vif.rsp_ready_q[p])
          violation(response_not_ready, $sformatf("port %0d: response ready low after reset", p));

        if (waiting[p] && !vif.req_valid_q[p])
          violation(valid_dropped, $sformatf("port %0d: request valid dropped before acceptance", p));
        else if (waiting[p] && vif.req_q[p] != waiting_request[p])
          violation(request_changed, $sformatf("port %0d: request changed before acceptance", p));

        if (vif.req_valid_q[p] && vif.req_ready_q[p]) accept(p, vif.req_q[p]);
        else if (vif.req_valid_q[p]) held_clocks[p]++;
        waiting[p] = vif.req_valid_q[p] && !vif.req_ready_q[p];
        waiting_request[p] = vif.req_q[p];

        if (in_flight[p].size() > most_in_flight[p]) most_in_flight[p] = in_flight[p].size();
      end
    end
    reset_last = !vif.rst_n_q;
    drive();
  endfunction

  // Outputs for the next rising edge
  function void drive();
    for (int p = 0; p < 8; p++) begin
      pdl_rd_rsp_t response;
      bit ready;
      for (int j = 0; j < BlockSamples; j++) response.samples[j] = SampleW'($urandom);
      response.err = 1'($urandom);
      ready = 0;
      vif.rsp_valid[p] = 0;
      if (vif.rst_n && p < int'(num_ports)) begin
        ready = !held(p, cycle + 1) && ($urandom_range(99, 0) < ready_percent);
        if (in_flight[p].size() != 0 && in_flight[p][0].due <= cycle + 1) begin
          vif.rsp_valid[p] = 1;
          response.err = in_flight[p][0].err;
          response.samples = in_flight[p][0].samples;
        end
      end
      vif.req_ready[p] = ready;
      vif.rsp[p] = response;
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  // REPORT
  function int unsigned report();
    longint unsigned total = 0;
    for (int p = 0; p < int'(num_ports); p++) begin
      total += requests[p];
      $display("read port %0d: %0d requests, %0d answers, %0d clocks held, at most %0d in flight, %0d left",
               p, requests[p], answers[p], held_clocks[p], most_in_flight[p], in_flight[p].size());
    end
    $display("read ports: %0d blocks (luma %0d, Cb %0d, Cr %0d), %0d error answers", total,
             blocks_by_plane[0], blocks_by_plane[1], blocks_by_plane[2], error_answers);
    $display(
        "read port violations: %0d (in flight over 32 %0d, response ready low %0d, valid dropped %0d, request changed %0d, outside plane %0d, valid in reset %0d)",
        violations, too_many_in_flight, response_not_ready, valid_dropped, request_changed,
        outside_plane, valid_in_reset);
    return int'(violations);
  endfunction
endclass
