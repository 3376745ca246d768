// Every answer of the frame store's read ports against its own reference model: the
// samples last written at the position, or an error for a slot that is not ALLOCATED
// when the request is accepted.
class pdl_int_port_monitor;
  virtual pdl_int_tap_if vif;
  pdl_ref_model          model;
  int unsigned           num_ports;

  pdl_rd_expect expected[][$];

  // TOTALS PER PORT
  longint unsigned requests[];
  longint unsigned answers[];
  longint unsigned error_answers[];
  longint unsigned held_clocks[];  // request valid and ready low
  longint unsigned watermark_clocks[NumSlots];  // a request waiting in a row not committed
  int unsigned     most_in_flight[];
  int unsigned     mismatches = 0;
  pdl_rd_req_t     error_log[$];  // blocks answered with an error, in order of answer

  // RELEASE ORDER
  // A read accepted at the edge that ends a RELEASE access is still checked against the
  // old slot state, so the model release is applied after the acceptances of that edge.
  int unsigned release_slots[$];
  realtime     release_time = 0;

  function new(virtual pdl_int_tap_if vif, pdl_ref_model model, int unsigned num_ports);
    this.vif = vif;
    this.model = model;
    this.num_ports = num_ports;
    expected = new[num_ports];
    requests = new[num_ports];
    answers = new[num_ports];
    error_answers = new[num_ports];
    held_clocks = new[num_ports];
    most_in_flight = new[num_ports];
    clear();
  endfunction

  function void clear();
    foreach (requests[p]) begin
      requests[p] = 0;
      answers[p] = 0;
      error_answers[p] = 0;
      held_clocks[p] = 0;
      most_in_flight[p] = 0;
    end
    foreach (watermark_clocks[s]) watermark_clocks[s] = 0;
    error_log.delete();
  endfunction

  function void release_later(int unsigned slot);
    release_slots.push_back(slot);
    release_time = $realtime;
  endfunction

  function void apply_releases();
    foreach (release_slots[i]) model.release_slot(release_slots[i]);
    release_slots.delete();
  endfunction

  function longint unsigned sum(ref longint unsigned counts[], input int unsigned first,
                                int unsigned count);
    longint unsigned total = 0;
    for (int p = first; p < int'(first + count); p++) total += counts[p];
    return total;
  endfunction

  function bit idle();
    foreach (expected[p]) if (expected[p].size() != 0) return 0;
    return 1;
  endfunction

  function int unsigned row_of(pdl_rd_req_t request);
    int unsigned row, group, member;
    model.locate(request.plane, request.x, request.y, row, group, member);
    return row;
  endfunction

  function void mismatch(string text);
    mismatches++;
    if (mismatches <= 12) pdl_log::error(text);
    else pdl_log::errors++;
  endfunction

  function void accept(int unsigned port, pdl_rd_req_t request);
    pdl_rd_expect item = new();
    item.request = request;
    item.accepted_cycle = pdl_log::cycle;
    item.err = !model.allocated[request.slot] ||
               !model.inside_picture(request.plane, request.x, request.y);
    item.samples = '0;
    if (!item.err) begin
      if (row_of(request) >= model.watermark(request.slot))
        mismatch($sformatf(
                 "port %0d: slot %0d plane %0d x %0d y %0d accepted in row %0d with %0d rows committed",
                 port, request.slot, request.plane, request.x, request.y, row_of(request),
                 model.watermark(request.slot)));
      item.samples = model.last_written(request.slot, request.plane, request.x, request.y);
    end
    expected[port].push_back(item);
    requests[port]++;
    if (expected[port].size() > most_in_flight[port]) most_in_flight[port] = expected[port].size();
    if (expected[port].size() > 32)
      mismatch($sformatf("port %0d: %0d requests in flight", port, expected[port].size()));
  endfunction

  function void answer(int unsigned port);
    pdl_rd_expect item;
    if (expected[port].size() == 0) begin
      mismatch($sformatf("port %0d: answer with nothing outstanding", port));
      return;
    end
    item = expected[port].pop_front();
    answers[port]++;
    if (vif.rsp_q[port].err) begin
      error_answers[port]++;
      error_log.push_back(item.request);
    end
    if (vif.rsp_q[port].err != item.err || vif.rsp_q[port].samples !== item.samples)
      mismatch($sformatf("port %0d slot %0d plane %0d x %0d y %0d: err %0b %h, expected %0b %h",
                         port, item.request.slot, item.request.plane, item.request.x,
                         item.request.y, vif.rsp_q[port].err, vif.rsp_q[port].samples, item.err,
                         item.samples));
  endfunction

  // Called on every falling edge
  function void step();
    if (release_slots.size() != 0 && $realtime > release_time) apply_releases();
    for (int p = 0; p < int'(num_ports); p++) begin
      if (vif.rsp_fire_q[p]) answer(p);
      if (vif.req_fire_q[p]) accept(p, vif.req_q[p]);
      if (vif.req_wait_q[p]) begin
        held_clocks[p]++;
        if (model.allocated[vif.req_q[p].slot] &&
            model.inside_picture(vif.req_q[p].plane, vif.req_q[p].x, vif.req_q[p].y) &&
            row_of(vif.req_q[p]) >= model.watermark(vif.req_q[p].slot))
          watermark_clocks[vif.req_q[p].slot]++;
      end
    end
    if (release_slots.size() != 0) apply_releases();
  endfunction
endclass
