// Unit testbench of the read cache.
module tb_pdl_rc;

  import pdl_pkg::*;
  import pdl_rc_tb_pkg::*;

  parameter bit LargeBuild = 0;
  localparam pdl_cfg_t Cfg = LargeBuild ? CfgLarge : CfgSmall;
  localparam int unsigned Ports = Cfg.NumPorts;
  localparam int unsigned Lanes = Cfg.NumLookupBanks;
  localparam int unsigned Mshrs = Cfg.MshrsPerBank;
  localparam int unsigned RobDepth = Cfg.RobDepth;
  localparam int unsigned PortCountW = $clog2(Ports + 1);
  localparam int unsigned LaneCountW = $clog2(2 * Lanes + 1);
  localparam int unsigned HitLimit = 8;
  localparam int unsigned HitSettle = 16;  // clocks after a fill before a lookup counts as a hit
  localparam int unsigned DrainTimeout = 40000;
  localparam int unsigned LatencyBins = 64;
  localparam int unsigned ErrorWindow = 4096;

  // DUT SIGNALS
  logic                                          clk_i = 1'b0;
  logic                                          rst_ni = 1'b1;

  pdl_geom_t                                     geom;
  logic                                          cache_en;
  pdl_slot_e   [NumSlots-1:0]                    slot_state;
  logic        [NumSlots-1:0][      RowW-1:0]    watermark;

  logic        [   Ports-1:0]                    req_valid;
  logic        [   Ports-1:0]                    req_ready;
  pdl_rd_req_t [   Ports-1:0]                    req;
  logic        [   Ports-1:0]                    rsp_valid;
  logic        [   Ports-1:0]                    rsp_ready;
  pdl_rd_rsp_t [   Ports-1:0]                    rsp;

  logic        [   Lanes-1:0]                    miss_valid;
  logic        [   Lanes-1:0]                    miss_ready;
  pdl_miss_t   [   Lanes-1:0]                    miss;
  logic        [   Lanes-1:0]                    fill_valid;
  pdl_fill_t   [   Lanes-1:0]                    fill;

  logic                                          inval_valid;
  logic        [   SlotW-1:0]                    inval_slot;
  logic                                          inval_done;
  logic        [NumSlots-1:0]                    slot_idle;

  logic                                          err_valid;
  pdl_err_t                                      err;
  logic        [PortCountW-1:0]                  cnt_rd_reqs;
  logic        [LaneCountW-1:0]                  cnt_hits;
  logic        [LaneCountW-1:0]                  cnt_misses;
  logic        [PortCountW-1:0]                  cnt_held;

  always #5 clk_i = ~clk_i;

  pdl_rc #(
      .Cfg     (Cfg),
      .rd_req_t(pdl_rd_req_t),
      .rd_rsp_t(pdl_rd_rsp_t),
      .miss_t  (pdl_miss_t),
      .fill_t  (pdl_fill_t)
  ) u_rc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom),
      .cache_en_i   (cache_en),
      .slot_state_i (slot_state),
      .watermark_i  (watermark),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_ready_i  (rsp_ready),
      .rsp_o        (rsp),
      .miss_valid_o (miss_valid),
      .miss_ready_i (miss_ready),
      .miss_o       (miss),
      .fill_valid_i (fill_valid),
      .fill_i       (fill),
      .inval_valid_i(inval_valid),
      .inval_slot_i (inval_slot),
      .inval_done_o (inval_done),
      .slot_idle_o  (slot_idle),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .cnt_rd_reqs_o(cnt_rd_reqs),
      .cnt_hits_o   (cnt_hits),
      .cnt_misses_o (cnt_misses),
      .cnt_held_o   (cnt_held)
  );

  // TESTBENCH STATE
  string           test_name;
  longint          cycle = 0;
  longint          budget = 200000;
  int unsigned     errors = 0;
  int unsigned     since_reset = 0;
  int unsigned     response_percent = 100;
  bit              response_hold            [Ports];  // response ready held low

  rc_picture       picture;
  rc_port_driver   driver                   [Ports];
  rc_responder     responder;
  rc_expect_t      expected                 [Ports] [$];
  int unsigned     generation               [NumSlots];
  longint          last_fill                [longint unsigned];
  longint          last_miss                [longint unsigned];
  int unsigned     miss_count               [longint unsigned];
  rc_fill_t        driven                   [Lanes];
  bit              fill_driven              [Lanes];

  // Valid/ready stability
  bit              rsp_waiting              [Ports];
  pdl_rd_rsp_t     rsp_last                 [Ports];
  bit              miss_waiting             [Lanes];
  pdl_miss_t       miss_last                [Lanes];

  // Accept clocks of one probed block
  longint unsigned probe_key;
  longint          probe_accepts            [$];

  // STATISTICS
  longint          accepted_total;
  longint          accepted_bank            [4];
  longint          held_total;
  longint          dut_reqs;
  longint          dut_hits;
  longint          dut_misses;
  longint          dut_held;
  longint          head_hits;
  longint          latency_hist             [LatencyBins];
  longint          latency_max;
  int unsigned     in_flight_max            [Ports];
  int unsigned     lane_pending_max         [Lanes];
  int unsigned     inval_done_count;
  rc_error_t       error_reads              [$];  // error requests of the last clocks
  longint          error_reports;
  longint          error_accepts;
  longint          responses;

  function automatic void fail(string message);
    errors++;
    $display("ERROR @%0d %s: %s", cycle, test_name, message);
    if (errors >= 20) begin
      $display("FAIL tb_pdl_rc %s (error limit)", test_name);
      $finish;
    end
  endfunction

  function automatic string show(pdl_rd_req_t r);
    return $sformatf("slot %0d plane %0d x %0d y %0d", r.slot, r.plane, r.x, r.y);
  endfunction

  function automatic void clear_statistics();
    accepted_total = 0;
    held_total = 0;
    dut_reqs = 0;
    dut_hits = 0;
    dut_misses = 0;
    dut_held = 0;
    error_reports = 0;
    error_accepts = 0;
    foreach (accepted_bank[i]) accepted_bank[i] = 0;
  endfunction

  // RESPONSE CHECK
  function automatic void check_response(int unsigned port);
    rc_expect_t  e = expected[port].pop_front();
    pdl_rd_rsp_t got = rsp[port];
    bit          hit;
    longint      latency;

    responses++;
    if (e.err) begin
      if (!got.err || got.samples != '0)
        fail($sformatf("port %0d %s: error response expected, got err %0b", port, show(e.req),
                       got.err));
    end else if (got.err) begin
      fail($sformatf("port %0d %s: unexpected error response", port, show(e.req)));
    end else if (got.samples != e.samples) begin
      if (e.has_old && got.samples == e.old_samples)
        fail($sformatf("port %0d %s: samples of the slot's previous picture", port, show(e.req)));
      else
        fail($sformatf("port %0d %s: samples %h, expected %h", port, show(e.req), got.samples,
                       e.samples));
    end

    hit = e.hit_candidate && !(last_miss.exists(e.key) && last_miss[e.key] > e.fill_reference);
    if (hit && e.head) begin
      latency = e.first_valid - e.accept_cycle;
      head_hits++;
      latency_hist[(latency < LatencyBins) ? latency : LatencyBins-1]++;
      if (latency > latency_max) latency_max = latency;
      if (latency > HitLimit)
        fail($sformatf("port %0d %s: head hit answered after %0d clocks", port, show(e.req),
                       latency));
    end
  endfunction

  // ACCEPTANCE
  function automatic void accept(int unsigned port, bit head);
    rc_expect_t  e;
    pdl_rd_req_t r = req[port];
    bit          allocated = slot_state[r.slot] == SlotAllocated;

    e.req = r;
    e.accept_cycle = cycle;
    e.first_valid = -1;
    e.head = head;
    e.err = !(allocated && picture.in_picture(r));
    e.key = block_key(generation[r.slot], r);
    e.samples = e.err ? '0 : block_content(r.slot, generation[r.slot], r, picture.bd10);
    e.has_old = generation[r.slot] > 1;
    e.old_samples = e.has_old ? block_content(r.slot, generation[r.slot] - 1, r, picture.bd10) : '0;
    e.fill_reference = last_fill.exists(e.key) ? last_fill[e.key] : -1;
    e.hit_candidate = !e.err && cache_en && e.fill_reference >= 0 &&
        cycle - e.fill_reference >= HitSettle &&
        !(last_miss.exists(e.key) && last_miss[e.key] >= e.fill_reference);
    expected[port].push_back(e);
    if (e.err) begin
      error_reads.push_back('{req: r, port: port, cycle: cycle});
      error_accepts++;
    end

    if (e.key == probe_key) probe_accepts.push_back(cycle);
    accepted_total++;
    if (!e.err) accepted_bank[lookup_bank(r, Lanes)]++;
  endfunction

  // MONITOR AND DRIVERS
  // Everything below samples the values before the clock edge and drives with nonblocking
  // assignments, so the DUT sees the new inputs one clock later.
  always @(posedge clk_i) begin : step
    bit quiet;
    cycle++;
    if (cycle > budget) begin
      $display("FAIL tb_pdl_rc %s: watchdog, clock budget %0d spent", test_name, budget);
      $finish;
    end

    quiet = !rst_ni || since_reset == 0;
    if (!rst_ni) begin
      foreach (expected[p]) expected[p].delete();
      responder.flush();
      last_fill.delete();
      last_miss.delete();
      foreach (rsp_waiting[p]) rsp_waiting[p] = 1'b0;
      foreach (miss_waiting[l]) miss_waiting[l] = 1'b0;
      foreach (fill_driven[l]) fill_driven[l] = 1'b0;
      clear_statistics();
      error_reads.delete();
    end

    // Read ports
    for (int p = 0; p < Ports; p++) begin
      automatic int unsigned outstanding = expected[p].size();
      bit          held;
      automatic pdl_rd_req_t r = req[p];

      if (quiet) begin
        if (req_ready[p]) fail($sformatf("port %0d ready in reset or the clock after it", p));
        if (rsp_valid[p]) fail($sformatf("port %0d response valid in reset or the clock after it", p));
        continue;
      end

      if (rsp_waiting[p] && (!rsp_valid[p] || rsp[p] != rsp_last[p]))
        fail($sformatf("port %0d response withdrawn or changed before it was taken", p));
      rsp_waiting[p] = rsp_valid[p] && !rsp_ready[p];
      rsp_last[p] = rsp[p];

      if (rsp_valid[p]) begin
        if (outstanding == 0) begin
          fail($sformatf("port %0d response with nothing outstanding", p));
        end else begin
          if (expected[p][0].first_valid < 0) expected[p][0].first_valid = cycle;
          if (rsp_ready[p]) check_response(p);
        end
      end

      held = req_valid[p] && slot_state[r.slot] == SlotAllocated && picture.in_picture(r) &&
          picture.ctu_row(r) >= watermark[r.slot];
      if (req_valid[p] && req_ready[p]) begin
        if (held)
          fail($sformatf("port %0d accepted %s at row %0d with watermark %0d", p, show(r),
                         picture.ctu_row(r), watermark[r.slot]));
        if (expected[p].size() >= RobDepth)
          fail($sformatf("port %0d accepted a request with %0d in flight", p, expected[p].size()));
        accept(p, outstanding == 0);
        if (expected[p].size() > in_flight_max[p]) in_flight_max[p] = expected[p].size();
        driver[p].accepted();
      end else if (held) begin
        held_total++;
      end
    end

    // Misses and fills
    for (int l = 0; l < Lanes; l++) begin
      pdl_rd_req_t     r;
      longint unsigned key;

      if (fill_driven[l]) begin
        last_fill[driven[l].key] = cycle;
        fill_driven[l] = 1'b0;
      end

      if (!rst_ni) continue;
      if (miss_waiting[l] && (!miss_valid[l] || miss[l] != miss_last[l]))
        fail($sformatf("lane %0d miss withdrawn or changed before it was taken", l));
      miss_waiting[l] = miss_valid[l] && !miss_ready[l];
      miss_last[l] = miss[l];

      if (miss_valid[l] && miss_ready[l]) begin
        r.slot = miss[l].slot;
        r.plane = miss[l].plane;
        r.x = miss[l].x;
        r.y = miss[l].y;
        key = block_key(generation[r.slot], r);
        if (miss[l].id >= Mshrs) fail($sformatf("lane %0d miss id %0d", l, miss[l].id));
        if (responder.id_busy(l, miss[l].id))
          fail($sformatf("lane %0d miss id %0d reused before its fill", l, miss[l].id));
        if (lookup_bank(r, Lanes) != l) fail($sformatf("lane %0d miss for %s", l, show(r)));
        if (slot_state[r.slot] == SlotFree) fail($sformatf("miss for free %s", show(r)));
        if (!picture.in_picture(r)) fail($sformatf("miss outside the picture %s", show(r)));
        last_miss[key] = cycle;
        miss_count[key] = miss_count.exists(key) ? miss_count[key] + 1 : 1;
        responder.take(l, miss[l].id, r, key,
                       block_content(r.slot, generation[r.slot], r, picture.bd10), cycle);
        if (responder.lane_pending(l) > lane_pending_max[l])
          lane_pending_max[l] = responder.lane_pending(l);
      end
    end

    // Release handshake and idle reports
    if (rst_ni) begin
      if (inval_done && !inval_valid) fail("inval_done without a request");
      if (inval_done && inval_valid) inval_done_count++;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_state[s] == SlotReleasing && slot_idle[s] && responder.slot_pending(s))
          fail($sformatf("slot %0d reported idle with a miss outstanding", s));
      end
    end

    // Error reports must name an error request of the last ErrorWindow clocks
    while (error_reads.size() != 0 && error_reads[0].cycle + ErrorWindow < cycle)
      void'(error_reads.pop_front());
    if (rst_ni && err_valid) begin
      automatic bit known = 0;
      error_reports++;
      foreach (error_reads[i]) begin
        if (error_reads[i].req.slot == err.slot && error_reads[i].req.plane == err.plane &&
            error_reads[i].req.x == err.x && error_reads[i].req.y == err.y &&
            error_reads[i].port == err.source)
          known = 1;
      end
      if (err.code != IrqRdErr) fail($sformatf("err_o code %0d", err.code));
      if (!known)
        fail($sformatf("err_o slot %0d plane %0d x %0d y %0d port %0d matches no error request",
                       err.slot, err.plane, err.x, err.y, err.source));
    end

    // Counters
    if (rst_ni) begin
      dut_reqs += cnt_rd_reqs;
      dut_hits += cnt_hits;
      dut_misses += cnt_misses;
      dut_held += cnt_held;
    end

    since_reset = rst_ni ? since_reset + 1 : 0;

    // Drive the next clock
    for (int p = 0; p < Ports; p++) begin
      req_valid[p] <= driver[p].next_valid(cycle + 1);
      if (driver[p].items.size() != 0) req[p] <= driver[p].items[0].req;
      rsp_ready[p] <= !response_hold[p] && ($urandom % 100) < response_percent;
    end
    for (int l = 0; l < Lanes; l++) begin
      rc_fill_t f;
      miss_ready[l] <= rst_ni && ($urandom % 100) < responder.ready_percent;
      if (rst_ni && responder.pick(l, cycle + 1, f)) begin
        fill_valid[l] <= 1'b1;
        fill[l] <= '{id: MshrIdW'(f.id), samples: f.samples};
        driven[l] = f;
        fill_driven[l] = 1'b1;
      end else begin
        fill_valid[l] <= 1'b0;
      end
    end
  end

  // TEST HELPERS
  task automatic clocks(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic reset_pulse(int n);
    rst_ni = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_state[s] = SlotFree;
      watermark[s] = '0;
    end
    inval_valid = 1'b0;
    cache_en = 1'b1;
    clocks(n);
  endtask

  function automatic void allocate(int unsigned slot, int unsigned rows);
    if (slot_state[slot] != SlotFree) fail($sformatf("testbench allocated slot %0d while not free", slot));
    generation[slot]++;
    slot_state[slot] = SlotAllocated;
    watermark[slot] = RowW'(rows);
  endfunction

  function automatic bit drivers_empty();
    for (int p = 0; p < Ports; p++) if (driver[p].items.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit outstanding_empty();
    for (int p = 0; p < Ports; p++) if (expected[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Ports from the given one upwards have nothing queued or outstanding
  function automatic bit drivers_idle_from(int unsigned first);
    for (int p = first; p < Ports; p++)
      if (driver[p].items.size() != 0 || expected[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(string what);
    int waited = 0;
    while (!(drivers_empty() && outstanding_empty() && responder.pending.size() == 0)) begin
      clocks(1);
      if (++waited > DrainTimeout) begin
        $display("FAIL tb_pdl_rc %s: %s did not drain in %0d clocks", test_name, what, waited);
        for (int p = 0; p < Ports; p++)
          $display("  port %0d: %0d queued, %0d outstanding", p, driver[p].items.size(),
                   expected[p].size());
        $display("  responder: %0d pending", responder.pending.size());
        $finish;
      end
    end
    clocks(4);
  endtask

  // The testbench plays the register block: wait for the idle report, then one invalidation
  task automatic release_slot(int unsigned slot, output int walk);
    int waited = 0;
    slot_state[slot] = SlotReleasing;
    while (!(slot_idle[slot] && !responder.slot_pending(slot))) begin
      clocks(1);
      if (++waited > DrainTimeout) begin
        $display("FAIL tb_pdl_rc %s: slot %0d never idle after release", test_name, slot);
        $finish;
      end
    end
    clocks(1);
    inval_done_count = 0;
    inval_valid = 1'b1;
    inval_slot = SlotW'(slot);
    walk = 0;
    while (inval_done_count == 0) begin
      clocks(1);
      walk++;
      if (walk > DrainTimeout) begin
        $display("FAIL tb_pdl_rc %s: no inval_done for slot %0d", test_name, slot);
        $finish;
      end
    end
    inval_valid = 1'b0;
    clocks(3);
    if (inval_done_count != 1) fail($sformatf("%0d inval_done pulses for one request", inval_done_count));
    slot_state[slot] = SlotFree;
  endtask

  // A block inside the picture below the given CTU row, in the given lookup bank when bank >= 0
  function automatic pdl_rd_req_t random_block(int unsigned slot, int bank = -1, int rows = -1);
    pdl_rd_req_t r;
    int unsigned limit = (rows < 0) ? picture.rows() : rows;
    r.slot = SlotW'(slot);
    do begin
      r.plane = pdl_plane_e'(($urandom % 3 == 0) ? 1 + $urandom % 2 : 0);
      r.x = BlkXW'($urandom % picture.blocks_x(r.plane));
      r.y = BlkYW'($urandom % picture.blocks_y(r.plane));
    end while ((bank >= 0 && lookup_bank(r, Lanes) != bank) || picture.ctu_row(r) >= limit);
    return r;
  endfunction

  // Blocks never read before in this run, walking the picture in raster order
  int unsigned fresh_next = 0;
  function automatic pdl_rd_req_t fresh_block(int unsigned slot, int bank = -1);
    pdl_rd_req_t r;
    int unsigned across = picture.blocks_x(0);
    int unsigned total = across * picture.blocks_y(0);
    r.slot = SlotW'(slot);
    r.plane = PlaneY;
    do begin
      r.x = BlkXW'(fresh_next % across);
      r.y = BlkYW'((fresh_next / across) % picture.blocks_y(0));
      fresh_next++;
      if (fresh_next >= total) fresh_next = 0;
    end while (bank >= 0 && lookup_bank(r, Lanes) != bank);
    return r;
  endfunction

  // A request answered with an error: a free slot, a block outside the plane, or plane 3
  function automatic pdl_rd_req_t error_block(int unsigned free_slot);
    pdl_rd_req_t r = random_block(0);
    case ($urandom % 4)
      0: r.slot = SlotW'(free_slot);
      1: r.x = BlkXW'(picture.blocks_x(r.plane) + $urandom % 8);
      2: r.y = BlkYW'(picture.blocks_y(r.plane) + $urandom % 8);
      default: r.plane = pdl_plane_e'(3);
    endcase
    return r;
  endfunction

  // Read every block once and wait for all of them, so later reads of them hit
  task automatic warm(pdl_rd_req_t blocks[$]);
    foreach (blocks[i]) driver[i % Ports].push(blocks[i]);
    drain("warm-up");
    clocks(HitSettle + 4);
  endtask

  function automatic int unsigned misses_of(pdl_rd_req_t r);
    longint unsigned key = block_key(generation[r.slot], r);
    return miss_count.exists(key) ? miss_count[key] : 0;
  endfunction

  // Read blocks one at a time, so no lookup can merge into another
  task automatic read_alone(pdl_rd_req_t r, int port = 0);
    driver[port].push(r);
    drain("single read");
  endtask

  `include "pdl_rc_tests.svh"

  // MAIN
  initial begin
    int unsigned ctu;
    int unsigned width;
    int unsigned height;
    int unsigned bit_depth;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("budget=%d", budget)) budget = 200000;
    if (!$value$plusargs("ctu=%d", ctu)) ctu = 64;
    if (!$value$plusargs("width=%d", width)) width = LargeBuild ? 3840 : 1920;
    if (!$value$plusargs("height=%d", height)) height = LargeBuild ? 2160 : 1080;
    if (!$value$plusargs("bit_depth=%d", bit_depth)) bit_depth = LargeBuild ? 10 : 8;
    if (!$value$plusargs("response_percent=%d", response_percent)) response_percent = 100;

    picture = new(ctu, width, height, bit_depth == 10);
    responder = new(Lanes, Mshrs);
    void'($value$plusargs("fill_min=%d", responder.delay_min));
    void'($value$plusargs("fill_max=%d", responder.delay_max));
    void'($value$plusargs("miss_ready_percent=%d", responder.ready_percent));
    for (int p = 0; p < Ports; p++) driver[p] = new();
    foreach (generation[s]) generation[s] = 0;
    foreach (latency_hist[i]) latency_hist[i] = 0;
    foreach (in_flight_max[p]) in_flight_max[p] = 0;
    foreach (response_hold[p]) response_hold[p] = 1'b0;
    foreach (lane_pending_max[l]) lane_pending_max[l] = 0;
    latency_max = 0;
    head_hits = 0;
    responses = 0;
    probe_key = '1;
    clear_statistics();

    geom = picture.geom();
    inval_slot = '0;
    req_valid = '0;
    req = '0;
    rsp_ready = '0;
    miss_ready = '0;
    fill_valid = '0;
    fill = '0;

    // Lower the reset after time zero so that it is an edge
    #1;
    reset_pulse(4);
    rst_ni = 1'b1;
    clocks(2);

    case (test_name)
      "random_traffic": test_random_traffic();
      "head_latency": test_head_latency();
      "park_wake": test_park_wake();
      "mshr_full": test_mshr_full();
      "refill_window": test_refill_window();
      "back_to_back_merge": test_back_to_back_merge();
      "install_wait": test_install_wait();
      "one_port_all_banks": test_one_port_all_banks();
      "watermark_hold": test_watermark_hold();
      "release_in_flight": test_release_in_flight();
      "cache_disable": test_cache_disable();
      "lookup_rate": test_lookup_rate();
      "lookup_rate_hits": test_lookup_rate_hits();
      "reset_traffic": test_reset_traffic();
      "mixed_lifecycle": test_mixed_lifecycle();
      "stalled_port": test_stalled_port();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    clocks(8);
    finish_test();
  end

  // Counter totals, the head-hit histogram and the verdict
  task automatic finish_test();
    string line;
    if (dut_reqs != accepted_total)
      fail($sformatf("cnt_rd_reqs_o totals %0d, %0d requests accepted", dut_reqs, accepted_total));
    if (error_accepts != 0 && error_reports == 0)
      fail($sformatf("%0d error responses and no err_valid_o", error_accepts));
    if (dut_held != held_total)
      fail($sformatf("cnt_held_o totals %0d, %0d port-clocks held", dut_held, held_total));
    $display("INFO %s: %0d responses, %0d misses, counters hits %0d misses %0d, %0d error reads, %0d error reports",
             test_name, responses, responder.misses, dut_hits, dut_misses, error_accepts, error_reports);
    line = "";
    for (int p = 0; p < Ports; p++) line = {line, $sformatf(" %0d", in_flight_max[p])};
    $display("INFO %s: most in flight per port:%s", test_name, line);
    line = "";
    for (int l = 0; l < Lanes; l++) line = {line, $sformatf(" %0d", lane_pending_max[l])};
    $display("INFO %s: most misses outstanding per lookup bank:%s", test_name, line);
    if (head_hits != 0) begin
      line = "";
      for (int i = 0; i < LatencyBins; i++)
        if (latency_hist[i] != 0) line = {line, $sformatf(" %0d:%0d", i, latency_hist[i])};
      $display("INFO %s: head hits %0d, latency max %0d, histogram (clocks:count)%s", test_name,
               head_hits, latency_max, line);
    end
    $display("INFO %s: %0d clocks of a budget of %0d", test_name, cycle, budget);
    if (errors == 0) $display("PASS tb_pdl_rc %s", test_name);
    else $display("FAIL tb_pdl_rc %s (%0d errors)", test_name, errors);
    $finish;
  endtask

endmodule
