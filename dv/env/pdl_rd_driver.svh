class pdl_rd_expect;
  pdl_rd_req_t      request;
  bit               err;
  logic [15:0][9:0] samples;
  longint unsigned  accepted_cycle;
  longint unsigned  valid_cycle;  // first edge with the response valid, 0 before
  bit               head;  // oldest outstanding request of its port when accepted
  bit               probe;  // expected to hit, held to the hit latency
endclass

typedef struct {
  pdl_rd_req_t request;
  bit          probe;
} pdl_rd_item_t;

`include "pdl_rd_trace.svh"

// Read requests per port and the in-order response check. The expected
// samples are the model's last write at the position, taken when the request
// is accepted, and the model's own read back must agree with them.
class pdl_rd_driver;
  virtual pdl_rd_if   vif;
  virtual pdl_bank_if bank_vif;
  pdl_ref_model       model;
  int unsigned        num_ports;

  pdl_rd_item_t pending [][$];
  pdl_rd_expect expected[][$];

  // TRAFFIC SHAPE
  int unsigned rsp_ready_percent = 80;
  int unsigned max_in_flight = 32;

  // TOTALS
  longint unsigned requests = 0;
  longint unsigned responses = 0;
  longint unsigned error_responses = 0;
  int unsigned     most_in_flight[];

  // LATENCY AT THE PORT HEAD
  int unsigned     probe_latency[int unsigned];
  int unsigned     head_latency[int unsigned];
  longint unsigned probes_answered = 0;
  longint unsigned probes_not_head = 0;
  int unsigned     probe_max = 0;
  int unsigned     hit_limit = 8;

  // RELEASE ORDER
  // A RELEASE takes effect at the edge that ends its APB access, and a read
  // accepted at that same edge is still checked against the old state. The
  // model release is therefore applied by step() between those acceptances
  // and the next ones, whichever order the threads wake in.
  int          release_slots[$];
  realtime     release_time = 0;

  // BANK READ MONITOR
  bit              count_banks = 0;
  bit              table_bank[int unsigned];  // first chain bank of a read picture
  int unsigned     table_words = 0;  // words below this in a first bank are table words
  longint unsigned table_reads = 0;
  longint unsigned data_reads = 0;

  function new(virtual pdl_rd_if vif, pdl_ref_model model, int unsigned num_ports);
    this.vif = vif;
    this.model = model;
    this.num_ports = num_ports;
    pending = new[num_ports];
    expected = new[num_ports];
    most_in_flight = new[num_ports];
    foreach (most_in_flight[p]) most_in_flight[p] = 0;
  endfunction

  function void idle();
    vif.req_valid = '0;
    vif.rsp_ready = '0;
    for (int p = 0; p < int'(num_ports); p++) vif.req[p] = pdl_rd_req_t'($urandom);
  endfunction

  function void add(int unsigned port, pdl_rd_req_t request, bit probe = 0);
    pdl_rd_item_t item;
    item.request = request;
    item.probe = probe;
    pending[port].push_back(item);
  endfunction

  function pdl_rd_req_t request_of(int unsigned slot, int unsigned plane, int unsigned x,
                                   int unsigned y);
    pdl_rd_req_t request;
    request.slot = SlotW'(slot);
    request.plane = pdl_plane_e'(plane);
    request.x = BlkXW'(x);
    request.y = BlkYW'(y);
    return request;
  endfunction

  // Forgets every request, as a reset of the block does
  function void flush();
    foreach (pending[p]) pending[p].delete();
    foreach (expected[p]) expected[p].delete();
  endfunction

  function bit busy();
    for (int p = 0; p < int'(num_ports); p++) if (port_busy(p)) return 1;
    return 0;
  endfunction

  function bit port_busy(int unsigned port);
    return pending[port].size() != 0 || expected[port].size() != 0;
  endfunction

  function int unsigned outstanding();
    int unsigned total = 0;
    for (int p = 0; p < int'(num_ports); p++) total += pending[p].size() + expected[p].size();
    return total;
  endfunction

  function int unsigned in_flight();
    int unsigned total = 0;
    for (int p = 0; p < int'(num_ports); p++) total += expected[p].size();
    return total;
  endfunction

  // CTU row of a block, for the watermark rule
  function int unsigned row_of(pdl_rd_req_t request);
    int unsigned row, group, member;
    model.locate(request.plane, request.x, request.y, row, group, member);
    return row;
  endfunction

  function pdl_rd_expect expect_for(int unsigned port, pdl_rd_item_t queued);
    pdl_rd_expect item = new();
    pdl_rd_req_t request = queued.request;
    logic [15:0][9:0] read_back;
    item.request = request;
    item.accepted_cycle = pdl_log::cycle;
    item.valid_cycle = 0;
    item.probe = queued.probe;
    item.head = expected[port].size() == 0;
    item.err = !model.allocated[request.slot] ||
               !model.inside_picture(request.plane, request.x, request.y);
    item.samples = '0;
    if (!item.err) begin
      if (row_of(request) >= model.watermark(request.slot))
        pdl_log::error($sformatf(
                       "port %0d: slot %0d plane %0d x %0d y %0d accepted in row %0d with %0d rows committed",
                       port, request.slot, request.plane, request.x, request.y, row_of(request),
                       model.watermark(request.slot)));
      item.samples = model.last_written(request.slot, request.plane, request.x, request.y);
      void'(model.read_block(request.slot, request.plane, request.x, request.y, read_back));
      if (read_back !== item.samples)
        pdl_log::error($sformatf("model read back of slot %0d plane %0d x %0d y %0d disagrees",
                                 request.slot, request.plane, request.x, request.y));
    end
    return item;
  endfunction

  function void record_latency(int unsigned port, pdl_rd_expect item);
    int unsigned latency = int'(item.valid_cycle - item.accepted_cycle);
    if (item.head) begin
      if (head_latency.exists(latency)) head_latency[latency]++;
      else head_latency[latency] = 1;
    end
    if (!item.probe) return;
    if (!item.head) begin
      probes_not_head++;
      return;
    end
    probes_answered++;
    if (probe_latency.exists(latency)) probe_latency[latency]++;
    else probe_latency[latency] = 1;
    if (latency > probe_max) probe_max = latency;
    if (latency > hit_limit)
      pdl_log::error($sformatf(
                     "port %0d: head hit slot %0d plane %0d x %0d y %0d answered %0d clocks after acceptance",
                     port, item.request.slot, item.request.plane, item.request.x,
                     item.request.y, latency));
  endfunction

  function void check_response(int unsigned port);
    pdl_rd_expect item;
    if (expected[port].size() == 0) begin
      pdl_log::error($sformatf("port %0d: response with nothing outstanding", port));
      return;
    end
    item = expected[port].pop_front();
    responses++;
    if (vif.rsp_q[port].err) error_responses++;
    if (item.valid_cycle == 0) item.valid_cycle = pdl_log::cycle;
    record_latency(port, item);
    if (vif.rsp_q[port].err != item.err || vif.rsp_q[port].samples !== item.samples)
      pdl_log::error($sformatf(
                     "port %0d slot %0d plane %0d x %0d y %0d: err %0b %h, expected %0b %h",
                     port, item.request.slot, item.request.plane, item.request.x,
                     item.request.y, vif.rsp_q[port].err, vif.rsp_q[port].samples, item.err,
                     item.samples));
  endfunction

  function void clear_bank_counts();
    table_reads = 0;
    data_reads = 0;
  endfunction

  function void count_bank_reads();
    pdl_bank_req_t request;
    for (int b = 0; b < int'(NumBanks); b++) begin
      request = bank_vif.req_q[b];
      if (!request.en || request.we) continue;
      if (table_bank.exists(b) && int'(request.addr) < int'(table_words)) table_reads++;
      else data_reads++;
    end
  endfunction

  // One falling edge: record what the rising edge transferred, then drive.
  // Responses go first, so a request accepted at the edge that took the last
  // response counts as its port's head.
  // Called at the falling edge that follows the RELEASE access
  function void release_later(int unsigned slot);
    release_slots.push_back(slot);
    release_time = $realtime;
  endfunction

  function void apply_releases();
    foreach (release_slots[i]) model.release_slot(release_slots[i]);
    release_slots.delete();
  endfunction

  function void step();
    if (release_slots.size() != 0 && $realtime > release_time) apply_releases();
    for (int p = 0; p < int'(num_ports); p++) begin
      if (vif.rsp_fire_q[p]) check_response(p);
      if (vif.req_fire_q[p]) begin
        if (pending[p].size() == 0) begin
          pdl_log::error($sformatf("port %0d: request taken with none presented", p));
        end else begin
          expected[p].push_back(expect_for(p, pending[p].pop_front()));
          requests++;
          if (expected[p].size() > most_in_flight[p]) most_in_flight[p] = expected[p].size();
          if (expected[p].size() > max_in_flight)
            pdl_log::error($sformatf("port %0d: %0d requests in flight", p, expected[p].size()));
        end
      end

      // The response now on the port is taken at the next edge at the earliest
      if (expected[p].size() != 0 && vif.rsp_valid[p] && expected[p][0].valid_cycle == 0)
        expected[p][0].valid_cycle = pdl_log::cycle + 1;

      vif.req_valid[p] = pending[p].size() != 0;
      if (vif.req_valid[p]) vif.req[p] = pending[p][0].request;
      vif.rsp_ready[p] = $urandom_range(99, 0) < rsp_ready_percent;
    end
    if (release_slots.size() != 0) apply_releases();
    if (count_banks && bank_vif != null) count_bank_reads();
  endfunction

  function string histogram(int unsigned counts[int unsigned]);
    string text = "";
    foreach (counts[latency]) text = {text, $sformatf(" %0d:%0d", latency, counts[latency])};
    return text;
  endfunction
endclass
