// RANDOM TRAFFIC
// Slots 0 to 2 are complete, slot 3 gains a committed row every 150 clocks, slot 9 is free.
task automatic test_random_traffic();
  int unsigned  count;
  pdl_rd_req_t  pool[4][$];

  if (!$value$plusargs("count=%d", count)) count = 1500;
  for (int s = 0; s < 3; s++) allocate(s, picture.rows());
  allocate(3, 0);
  for (int s = 0; s < 4; s++) repeat (192) pool[s].push_back(random_block(s));

  for (int p = 0; p < Ports; p++) begin
    driver[p].idle_percent = 10;
    for (int i = 0; i < count; i++) begin
      int unsigned choice = $urandom % 100;
      int unsigned s = $urandom % 4;
      if (choice < 6) driver[p].push(error_block(9));
      else if (choice < 40) driver[p].push(random_block(s));
      else driver[p].push(pool[s][$urandom % pool[s].size()]);
    end
  end

  fork
    begin
      for (int row = 1; row <= picture.rows(); row++) begin
        clocks(150);
        watermark[3] = RowW'(row);
      end
    end
    drain("random traffic");
  join

  for (int p = 0; p < Ports; p++)
    if (in_flight_max[p] != RobDepth)
      fail($sformatf("port %0d reached only %0d in flight", p, in_flight_max[p]));
endtask

// HIT LATENCY AT THE PORT HEAD
// Every port offers one warm block in the same clock, first across the lookup banks, then all
// into one lookup bank, then in random traffic with misses.
task automatic test_head_latency();
  pdl_rd_req_t warm_set[4][$];
  pdl_rd_req_t all[$];
  int unsigned rounds;
  longint      start;

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 150;
  allocate(0, picture.rows());
  for (int b = 0; b < Lanes; b++)
    for (int i = 0; i < 24; i++) begin
      warm_set[b].push_back(fresh_block(0, b));
      all.push_back(warm_set[b][i]);
    end
  warm(all);

  for (int round = 0; round < rounds; round++) begin
    start = cycle + 2;
    for (int p = 0; p < Ports; p++) driver[p].push(all[$urandom % all.size()], start);
    drain("every port at once");
  end

  for (int round = 0; round < rounds; round++) begin
    int unsigned bank = round % Lanes;
    start = cycle + 2;
    for (int p = 0; p < Ports; p++) begin
      if (round % 3 == 0) driver[p].push(warm_set[bank][round % warm_set[bank].size()], start);
      else driver[p].push(warm_set[bank][$urandom % warm_set[bank].size()], start);
    end
    drain("every port into one lookup bank");
  end

  for (int p = 0; p < Ports; p++) begin
    driver[p].idle_percent = 60;
    for (int i = 0; i < 4 * rounds; i++) begin
      if ($urandom % 2 == 0) driver[p].push(all[$urandom % all.size()]);
      else driver[p].push(fresh_block(0));
    end
  end
  drain("mixed traffic");

  // Head hits on slot 0 while slot 1 is invalidated
  begin
    pdl_rd_req_t other[$];
    int          walk;
    bit          running = 1;
    longint      hits_before;

    allocate(1, picture.rows());
    for (int i = 0; i < 16 * Lanes; i++) other.push_back(random_block(1));
    warm(other);
    foreach (driver[p]) driver[p].idle_percent = 0;
    hits_before = head_hits;
    fork
      while (running) begin
        start = cycle + 2;
        for (int p = 0; p < Ports; p++) driver[p].push(all[$urandom % all.size()], start);
        drain("head hits during an invalidation");
      end
      begin
        release_slot(1, walk);
        running = 0;
      end
    join
    $display("INFO %s: %0d head hits during a %0d-clock invalidation", test_name,
             head_hits - hits_before, walk);
  end

  if (head_hits < longint'(rounds) * Ports)
    fail($sformatf("only %0d head hits measured", head_hits));
endtask

// PARKED MISS
// One lookup bank's refills are held until every MSHR is busy. A ninth miss must park while
// hits to the same bank go on, and complete after one refill.
task automatic test_park_wake();
  pdl_rd_req_t hits[$];
  pdl_rd_req_t parked;
  int          waited;
  int unsigned misses_earlier;

  allocate(0, picture.rows());
  for (int i = 0; i < 16; i++) hits.push_back(fresh_block(0, 0));
  warm(hits);

  responder.hold_lane[0] = 1'b1;
  for (int i = 0; i < Mshrs; i++) driver[0].push(fresh_block(0, 0));
  waited = 0;
  while (responder.lane_pending(0) < Mshrs && waited < 2000) begin
    clocks(1);
    waited++;
  end
  if (responder.lane_pending(0) != Mshrs)
    fail($sformatf("%0d misses outstanding on lookup bank 0, %0d expected",
                   responder.lane_pending(0), Mshrs));

  parked = fresh_block(0, 0);
  misses_earlier = responder.misses;
  driver[1].push(parked);
  clocks(60);
  if (responder.misses != misses_earlier) fail("a miss left lookup bank 0 with every MSHR busy");
  if (expected[1].size() != 1) fail("the request behind full MSHRs was not accepted");

  // The bank must keep serving hits while a miss is parked
  driver[2].push(hits[3]);
  clocks(HitLimit + 4);
  if (driver[2].items.size() != 0 || (expected[2].size() != 0 && expected[2][0].first_valid < 0))
    fail("a hit to lookup bank 0 waited behind the parked miss");

  void'(responder.release_one(0, cycle + 2));
  waited = 0;
  while (misses_of(parked) == 0 && waited < 500) begin
    clocks(1);
    waited++;
  end
  if (misses_of(parked) == 0) fail("the parked miss was not replayed after a refill");
  responder.hold_lane[0] = 1'b0;
  responder.release_all(cycle + 2);
  drain("parked miss");
endtask

// MSHRS FULL
// Every port sends distinct misses into one lookup bank, with a hit in every fifth request,
// against a responder that takes 100 to 200 clocks.
task automatic test_mshr_full();
  pdl_rd_req_t hits[$];
  int unsigned count;

  if (!$value$plusargs("count=%d", count)) count = 200;
  allocate(0, picture.rows());
  for (int i = 0; i < 16; i++) hits.push_back(fresh_block(0, 0));
  warm(hits);

  responder.delay_min = 100;
  responder.delay_max = 200;
  for (int p = 0; p < Ports; p++)
    for (int i = 0; i < count; i++) begin
      if (i % 5 == 4) driver[p].push(hits[$urandom % hits.size()]);
      else driver[p].push(fresh_block(0, 0));
    end
  drain("MSHR-bound traffic");
  if (lane_pending_max[0] != Mshrs)
    fail($sformatf("lookup bank 0 reached %0d outstanding misses", lane_pending_max[0]));
endtask

// LOOKUPS AROUND A REFILL
// A miss on X is held at the responder and its refill is placed at clock F. Port 1 offers X
// in every clock from F-4 to F+12 and the other ports once each in F-3..F+3. X must miss
// exactly once.
task automatic test_refill_window();
  bit          covered[7];
  int unsigned trials;
  string       line;

  if (!$value$plusargs("trials=%d", trials)) trials = 24;
  allocate(0, picture.rows());
  foreach (covered[i]) covered[i] = 0;

  for (int trial = 0; trial < trials; trial++) begin
    pdl_rd_req_t     x = fresh_block(0, trial % Lanes);
    longint unsigned key = block_key(generation[0], x);
    longint          refill;
    int              waited = 0;

    responder.hold_key[key] = 1'b1;
    probe_key = key;
    probe_accepts.delete();
    driver[0].push(x);
    while (!responder.has_key(key)) begin
      clocks(1);
      if (++waited > 1000) begin
        fail("no miss for the probed block");
        break;
      end
    end

    refill = cycle + 10;
    for (int i = 0; i <= 16; i++) driver[1].push(x, refill - 4 + i);
    for (int p = 2; p < Ports; p++) driver[p].push(x, refill + ((p + trial) % 7) - 3);
    responder.release_key(key, refill);
    responder.hold_key.delete(key);
    drain("lookups around a refill");

    if (last_fill.exists(key)) begin
      foreach (probe_accepts[i]) begin
        longint offset = probe_accepts[i] - last_fill[key];
        if (offset >= -3 && offset <= 3) covered[offset+3] = 1'b1;
      end
    end
    if (misses_of(x) != 1)
      fail($sformatf("%s missed %0d times around its refill", show(x), misses_of(x)));
  end

  line = "";
  foreach (covered[i]) begin
    line = {line, $sformatf(" %0d:%0b", i - 3, covered[i])};
    if (!covered[i]) fail($sformatf("no lookup accepted at refill offset %0d", i - 3));
  end
  $display("INFO %s: lookups accepted at refill offsets%s", test_name, line);

  probe_key = '1;
endtask

// BACK-TO-BACK LOOKUPS
// Two lookups of a block never read, from two ports in one clock and from one port in
// consecutive clocks. The later lookups merge, so the block misses once.
task automatic test_back_to_back_merge();
  int unsigned trials;

  if (!$value$plusargs("trials=%d", trials)) trials = 24;
  allocate(0, picture.rows());
  for (int trial = 0; trial < trials; trial++) begin
    pdl_rd_req_t x = fresh_block(0, trial % Lanes);
    longint      start = cycle + 2;
    driver[0].push(x, start);
    driver[0].push(x, start);
    driver[1].push(x, start);
    drain("back-to-back lookups");
    if (misses_of(x) != 1)
      fail($sformatf("%s missed %0d times for back-to-back lookups", show(x), misses_of(x)));
  end
endtask

// INSTALL HELD BY HITS
// Ports 2 and up hit in X's lookup bank every clock while X's refill arrives, so the install
// waits and lookups of X from port 1 meet a pending way with a closed MSHR.
task automatic test_install_wait();
  pdl_rd_req_t warm_set[4][$];
  pdl_rd_req_t all[$];
  int unsigned trials;

  if (!$value$plusargs("trials=%d", trials)) trials = 16;
  allocate(0, picture.rows());
  for (int b = 0; b < Lanes; b++)
    for (int i = 0; i < 16; i++) begin
      warm_set[b].push_back(fresh_block(0, b));
      all.push_back(warm_set[b][i]);
    end
  warm(all);

  for (int trial = 0; trial < trials; trial++) begin
    int unsigned     bank = trial % Lanes;
    pdl_rd_req_t     x = fresh_block(0, bank);
    longint unsigned key = block_key(generation[0], x);
    longint          refill;
    int              waited = 0;

    responder.hold_key[key] = 1'b1;
    driver[0].push(x);
    while (!responder.has_key(key)) begin
      clocks(1);
      if (++waited > 1000) begin
        fail("no miss for the probed block");
        break;
      end
    end

    refill = cycle + 12;
    for (int p = 2; p < Ports; p++)
      for (int i = 0; i < 40; i++)
        driver[p].push(warm_set[bank][(i + p) % warm_set[bank].size()], refill - 10 + i);
    for (int i = 0; i < 20; i++) driver[1].push(x, refill - 2 + i);
    responder.release_key(key, refill);
    responder.hold_key.delete(key);
    drain("lookups during a held install");
    if (misses_of(x) != 1)
      fail($sformatf("%s missed %0d times while its install waited", show(x), misses_of(x)));

    read_alone(x, 1);
    if (misses_of(x) != 1) fail($sformatf("%s was not installed", show(x)));
  end
endtask

// ONE PORT ACROSS EVERY LOOKUP BANK
// Port 0 sends hits to every lookup bank in turn with a miss in every fourth request, so hits
// and refill deliveries for port 0 meet at its reorder buffer. Then every port does the same.
task automatic test_one_port_all_banks();
  pdl_rd_req_t warm_set[4][$];
  pdl_rd_req_t all[$];
  int unsigned count;

  if (!$value$plusargs("count=%d", count)) count = 1200;
  allocate(0, picture.rows());
  for (int b = 0; b < Lanes; b++)
    for (int i = 0; i < 32; i++) begin
      warm_set[b].push_back(fresh_block(0, b));
      all.push_back(warm_set[b][i]);
    end
  warm(all);

  for (int phase = 0; phase < 2; phase++) begin
    for (int p = 0; p < (phase == 0 ? 1 : Ports); p++)
      for (int i = 0; i < count; i++) begin
        int unsigned bank = (i + p) % Lanes;
        if (i % 4 == 3) driver[p].push(fresh_block(0, bank));
        else driver[p].push(warm_set[bank][$urandom % warm_set[bank].size()]);
      end
    fork
      begin
        // Stop the port now and then so that the per-bank queues fill
        while (!drivers_empty()) begin
          response_percent = ($urandom % 3 == 0) ? 10 : 100;
          clocks(20 + $urandom % 60);
        end
        response_percent = 100;
      end
      drain("one port across every lookup bank");
    join
  end
endtask

// ONE PORT STALLED
// Port 0 stops taking responses with its reorder buffer full of hits and misses in every
// lookup bank. The other ports must go on, and their head hits must keep the latency.
task automatic test_stalled_port();
  pdl_rd_req_t warm_set[$];
  longint      hits_before;
  bit          running = 1;

  allocate(0, picture.rows());
  for (int i = 0; i < 16 * Lanes; i++) warm_set.push_back(fresh_block(0));
  warm(warm_set);

  response_hold[0] = 1'b1;
  for (int i = 0; i < 3 * RobDepth; i++)
    driver[0].push((i % 2 == 0) ? fresh_block(0) : warm_set[$urandom % warm_set.size()]);
  clocks(200);
  if (expected[0].size() != RobDepth)
    fail($sformatf("port 0 holds %0d requests, %0d expected", expected[0].size(), RobDepth));

  hits_before = head_hits;
  fork
    for (int round = 0; round < 200; round++) begin
      longint start = cycle + 2;
      for (int p = 1; p < Ports; p++) begin
        if ($urandom % 4 == 0) driver[p].push(fresh_block(0), start);
        else driver[p].push(warm_set[$urandom % warm_set.size()], start);
      end
      while (!drivers_idle_from(1)) clocks(1);
    end
  join
  if (head_hits - hits_before < 100)
    fail($sformatf("only %0d head hits beside the stalled port", head_hits - hits_before));

  response_hold[0] = 1'b0;
  drain("stalled port");
endtask

// READS HELD AT THE WATERMARK
task automatic test_watermark_hold();
  pdl_rd_req_t held_read;
  int          walk;
  int          waited;

  allocate(0, 0);
  allocate(1, picture.rows());
  for (int p = 0; p < Ports; p++)
    for (int i = 0; i < 300; i++)
      driver[p].push(random_block(($urandom % 2 == 0) ? 0 : 1));

  // The held head must keep every later request of its port waiting
  clocks(200);
  for (int p = 0; p < Ports; p++)
    foreach (expected[p][i])
      if (expected[p][i].req.slot == 0) fail($sformatf("port %0d read slot 0 ahead of any commit", p));

  fork
    begin
      for (int row = 1; row <= picture.rows(); row++) begin
        clocks(60 + $urandom % 80);
        watermark[0] = RowW'(row);
      end
    end
    drain("reads held at the watermark");
  join

  // A held read whose slot is released is answered with an error
  allocate(2, 2);
  held_read = random_block(2);
  while (picture.ctu_row(held_read) < 3) held_read = random_block(2);
  driver[0].push(held_read);
  driver[0].push(random_block(1));
  clocks(100);
  if (driver[0].items.size() != 2) fail("read above the watermark was accepted");
  slot_state[2] = SlotReleasing;
  waited = 0;
  while (driver[0].items.size() == 2 && waited < 200) begin
    clocks(1);
    waited++;
  end
  if (driver[0].items.size() == 2) fail("held read of a released slot was not accepted");
  drain("held read of a released slot");
  release_slot(2, walk);
endtask

// RELEASE WITH READS IN FLIGHT
// Ports read slots 0 to 2 with a slow responder. Slots 0 and 2 are released together under
// traffic, so both are RELEASING while slot 0 is invalidated, then left free and allocated
// again with new contents, three times over.
task automatic test_release_in_flight();
  pdl_rd_req_t pool[3][$];
  int          walk;
  bit          running = 1;

  responder.delay_min = 20;
  responder.delay_max = 60;
  for (int s = 0; s < 3; s++) begin
    allocate(s, picture.rows());
    repeat (96) pool[s].push_back(random_block(s));
  end

  fork
    begin
      while (running) begin
        for (int p = 0; p < Ports; p++) begin
          if (driver[p].items.size() < 8) begin
            int unsigned s = $urandom % 3;
            driver[p].push(pool[s][$urandom % pool[s].size()]);
          end
        end
        clocks(1);
      end
    end
    begin
      for (int round = 0; round < 3; round++) begin
        clocks(600);
        slot_state[2] = SlotReleasing;
        release_slot(0, walk);
        $display("INFO %s: slot 0 invalidated in %0d clocks under traffic", test_name, walk);
        release_slot(2, walk);
        clocks(100);
        allocate(0, picture.rows());
        allocate(2, picture.rows());
      end
      clocks(600);
      running = 0;
    end
  join
  drain("release under traffic");

  // A release with nothing in flight
  release_slot(1, walk);
  $display("INFO %s: slot 1 invalidated in %0d clocks when idle", test_name, walk);
endtask

// CACHE DISABLED
task automatic test_cache_disable();
  pdl_rd_req_t cached[$];
  pdl_rd_req_t uncached[$];
  longint      hits_before;
  bit          running = 1;

  allocate(0, picture.rows());
  for (int i = 0; i < 8 * Lanes; i++) cached.push_back(fresh_block(0));
  warm(cached);

  // Every lookup misses and nothing is installed
  cache_en = 1'b0;
  clocks(2);
  hits_before = dut_hits;
  foreach (cached[i]) begin
    int unsigned misses_earlier = misses_of(cached[i]);
    read_alone(cached[i], i % Ports);
    if (misses_of(cached[i]) != misses_earlier + 1) fail($sformatf("%s hit with the cache disabled", show(cached[i])));
  end
  for (int i = 0; i < 8 * Lanes; i++) begin
    uncached.push_back(fresh_block(0));
    read_alone(uncached[i], i % Ports);
  end
  if (dut_hits != hits_before) fail($sformatf("cnt_hits_o counted %0d hits with the cache disabled", dut_hits - hits_before));

  // Lines stay valid across the change, and nothing read while disabled was installed
  cache_en = 1'b1;
  clocks(2);
  foreach (uncached[i]) begin
    int unsigned misses_earlier = misses_of(uncached[i]);
    read_alone(uncached[i], i % Ports);
    if (misses_of(uncached[i]) != misses_earlier + 1) fail($sformatf("%s was installed with the cache disabled", show(uncached[i])));
  end
  foreach (cached[i]) begin
    int unsigned misses_earlier = misses_of(cached[i]);
    read_alone(cached[i], i % Ports);
    if (misses_of(cached[i]) != misses_earlier) fail($sformatf("%s lost its line across the change", show(cached[i])));
  end

  // Toggled under traffic
  for (int p = 0; p < Ports; p++) begin
    driver[p].idle_percent = 20;
    for (int i = 0; i < 800; i++) driver[p].push(($urandom % 2) ? cached[$urandom % cached.size()] : random_block(0));
  end
  fork
    while (running) begin
      clocks(20 + $urandom % 180);
      cache_en = !cache_en;
    end
    begin
      drain("cache enable toggled under traffic");
      running = 0;
    end
  join
  cache_en = 1'b1;
endtask

// LOOKUP RATE
// Every port always offers a request and takes every response. Half the requests go to warm
// blocks and half to blocks never read, spread over the lookup banks. A second phase reads
// warm blocks only.
task automatic test_lookup_rate();
  pdl_rd_req_t warm_set[$];
  int unsigned count;

  if (!$value$plusargs("count=%d", count)) count = 1500;
  allocate(0, picture.rows());
  for (int i = 0; i < 64 * Lanes; i++) warm_set.push_back(fresh_block(0));
  warm(warm_set);

  for (int phase = 0; phase < 2; phase++) begin
    longint start;
    longint stop;
    longint accepted[4];
    longint misses;
    longint lookups;
    longint occupancy;  // outstanding misses summed over lookup banks and clocks
    string  line;

    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < count; i++) begin
        if (phase == 0 && $urandom % 2 == 0) driver[p].push(fresh_block(0));
        else driver[p].push(warm_set[$urandom % warm_set.size()]);
      end

    // Measure while every port still has requests waiting
    clocks(100);
    start = cycle;
    foreach (accepted[b]) accepted[b] = accepted_bank[b];
    misses = responder.misses;
    lookups = dut_hits + dut_misses;
    occupancy = 0;
    for (;;) begin
      bit low = 0;
      for (int p = 0; p < Ports; p++) if (driver[p].items.size() < 50) low = 1;
      if (low) break;
      for (int l = 0; l < Lanes; l++) occupancy += responder.lane_pending(l);
      clocks(1);
    end
    stop = cycle;
    line = "";
    misses = responder.misses - misses;
    lookups = dut_hits + dut_misses - lookups;
    begin
      longint total = 0;
      for (int b = 0; b < Lanes; b++) begin
        longint n = accepted_bank[b] - accepted[b];
        total += n;
        line = {line, $sformatf(" bank %0d %.2f", b, real'(n) / real'(stop - start))};
      end
      $display("INFO %s: %s, %0d clocks, requests per clock:%s, total %.2f (requirement %0d), miss rate %.2f, counter lookups per clock %.2f",
               test_name, phase == 0 ? "half misses" : "all hits", stop - start, line,
               real'(total) / real'(stop - start), Lanes, real'(misses) / real'(total),
               real'(lookups) / real'(stop - start));
      $display("INFO %s: %0d MSHRs per lookup bank, %.1f misses outstanding at the responder on average",
               test_name, Mshrs, real'(occupancy) / real'((stop - start) * Lanes));
    end
    drain("lookup rate");
  end
endtask

// EVERYTHING AT ONCE
// Random reads over slots 0 to 7 while slots are committed row by row, released in pairs and
// allocated again, the cache enable toggles and refills come back slowly and out of order.
task automatic test_mixed_lifecycle();
  int unsigned rounds;
  bit          running = 1;
  pdl_rd_req_t pool[8][$];

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  responder.delay_min = 10;
  responder.delay_max = 80;
  for (int s = 0; s < 6; s++) allocate(s, $urandom % (picture.rows() + 1));
  for (int s = 0; s < 8; s++) repeat (48) pool[s].push_back(random_block(s));

  fork
    // Reads
    while (running) begin
      for (int p = 0; p < Ports; p++) begin
        if (driver[p].items.size() < 4) begin
          int unsigned s = $urandom % 8;
          if ($urandom % 20 == 0) driver[p].push(error_block(7));
          else if ($urandom % 2 == 0) driver[p].push(pool[s][$urandom % pool[s].size()]);
          else driver[p].push(random_block(s));
        end
      end
      clocks(1);
    end

    // Commits
    while (running) begin
      clocks(10 + $urandom % 40);
      for (int s = 0; s < 8; s++)
        if (slot_state[s] == SlotAllocated && watermark[s] < picture.rows()) watermark[s]++;
    end

    // Cache enable
    while (running) begin
      clocks(50 + $urandom % 400);
      cache_en = !cache_en;
    end

    // Releases and allocations
    begin
      for (int round = 0; round < rounds; round++) begin
        int unsigned first = $urandom % 8;
        int unsigned second = (first + 1 + $urandom % 7) % 8;
        int          walk;
        clocks(300 + $urandom % 900);
        if (slot_state[first] == SlotAllocated) slot_state[first] = SlotReleasing;
        if (slot_state[second] == SlotAllocated) slot_state[second] = SlotReleasing;
        if (slot_state[first] == SlotReleasing) release_slot(first, walk);
        if (slot_state[second] == SlotReleasing) release_slot(second, walk);
        clocks($urandom % 200);
        for (int s = 0; s < 8; s++)
          if (slot_state[s] == SlotFree && $urandom % 2 == 0) allocate(s, $urandom % 3);
      end
      running = 0;
    end
  join

  // Let every held read through before the drain
  for (int s = 0; s < 8; s++) if (slot_state[s] == SlotAllocated) watermark[s] = RowW'(picture.rows());
  drain("mixed lifecycle");
  cache_en = 1'b1;
endtask

// RESET UNDER TRAFFIC
// Reset comes at a random clock under traffic, with refills held and outstanding. Every port
// offers a request through reset and in the first clock after it.
task automatic test_reset_traffic();
  for (int round = 0; round < 4; round++) begin
    pdl_rd_req_t pool[$];
    if (round == 0) allocate(0, picture.rows());
    allocate(1, picture.rows() / 2);
    repeat (64) pool.push_back(random_block(0));
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 400; i++)
        driver[p].push(($urandom % 2) ? pool[$urandom % pool.size()] : random_block($urandom % 2));
    if (round == 2) responder.hold_lane[0] = 1'b1;
    clocks(300 + $urandom % 700);

    // Round 1 resets in the middle of an invalidation of slot 1
    if (round == 1) begin
      int waited = 0;
      foreach (driver[p]) driver[p].flush();
      slot_state[1] = SlotReleasing;
      while (!(slot_idle[1] && !responder.slot_pending(1)) && waited < DrainTimeout) begin
        clocks(1);
        waited++;
      end
      clocks(1);
      inval_done_count = 0;
      inval_valid = 1'b1;
      inval_slot = SlotW'(1);
      clocks(20 + $urandom % 100);
      if (inval_done_count != 0) fail("invalidation ended before the reset, so it was not interrupted");
    end

    reset_pulse(1 + $urandom % 4);
    for (int p = 0; p < Ports; p++) begin
      driver[p].flush();
      driver[p].push(random_block(0));
    end
    allocate(0, picture.rows());
    rst_ni = 1'b1;
    clocks(1);
    for (int p = 0; p < Ports; p++)
      if (expected[p].size() != 0) fail($sformatf("port %0d accepted in the first clock after reset", p));
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 100; i++) driver[p].push(random_block(0));
    drain("traffic after reset");
  end
endtask

// LOOKUP RATE, ALL HITS
// Every port always offers a warm block and takes every response. Each port walks the warm
// blocks in raster order from its own start, so its requests go to the lookup banks in turn,
// as the windows of a motion-compensation fetch do. After a warm-up the lookups are counted
// over a long window, from the hit and miss counter outputs and as requests accepted at the
// ports, and every lookup bank must serve one lookup in every clock. With +random_blocks each
// request picks a warm block at random and the figure is only reported, because a run of
// requests to one lookup bank fills the in-order reorder buffers and leaves the others idle.
task automatic test_lookup_rate_hits();
  pdl_rd_req_t warm_set[$];
  int unsigned window;
  int unsigned warmup;
  bit          running = 1;
  bit          random_blocks;
  int unsigned next[Ports];

  random_blocks = $test$plusargs("random_blocks");
  if (!$value$plusargs("window=%d", window)) window = 20000;
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 200;
  allocate(0, picture.rows());
  for (int i = 0; i < 64 * Lanes; i++) warm_set.push_back(fresh_block(0));
  warm(warm_set);
  foreach (driver[p]) driver[p].idle_percent = 0;
  foreach (next[p]) next[p] = p * 97;
  response_percent = 100;

  fork
    // Keep every port offering
    while (running) begin
      for (int p = 0; p < Ports; p++)
        while (driver[p].items.size() < 2 * RobDepth) begin
          if (random_blocks) driver[p].push(warm_set[$urandom % warm_set.size()]);
          else driver[p].push(warm_set[next[p]++ % warm_set.size()]);
        end
      clocks(1);
    end

    begin
      longint lookups_start;
      longint accepted_start;
      longint responses_start;
      longint misses_start;
      longint lookups;
      longint accepted;
      longint answered;
      longint previous;
      longint short_clocks = 0;
      longint fewest = Lanes;
      longint slack = longint'(Ports) * RobDepth;  // requests accepted and not yet looked up
      longint required = longint'(Lanes) * window;
      string  shape = random_blocks ? "random" : "raster-order";

      clocks(warmup);
      lookups_start = dut_hits + dut_misses;
      accepted_start = accepted_total;
      responses_start = responses;
      misses_start = responder.misses;
      previous = lookups_start;
      for (int i = 0; i < window; i++) begin
        longint now;
        clocks(1);
        now = dut_hits + dut_misses;
        if (now - previous < Lanes) short_clocks++;
        if (now - previous < fewest) fewest = now - previous;
        previous = now;
      end
      lookups = previous - lookups_start;
      accepted = accepted_total - accepted_start;
      answered = responses - responses_start;

      $display("INFO %s: %s blocks, %0d clocks after %0d of warm-up, lookups per clock %.3f (counters), %.3f accepted, %.3f answered (requirement %0d)",
               test_name, shape, window, warmup,
               real'(lookups) / real'(window), real'(accepted) / real'(window),
               real'(answered) / real'(window), Lanes);
      $display("INFO %s: %0d clocks with fewer than %0d lookups, fewest %0d", test_name,
               short_clocks, Lanes, fewest);
      if (responder.misses != misses_start)
        fail($sformatf("%0d misses in a window of warm blocks", responder.misses - misses_start));
      if (lookups > required)
        fail($sformatf("%0d lookups counted in %0d clocks, more than one per lookup bank and clock",
                       lookups, window));
      if (accepted < lookups - slack || accepted > lookups + slack)
        fail($sformatf("%0d requests accepted in %0d clocks, %0d lookups counted", accepted,
                       window, lookups));
      if (answered < lookups - slack || answered > lookups + slack)
        fail($sformatf("%0d responses in %0d clocks, %0d lookups counted", answered, window,
                       lookups));
      if (!random_blocks && lookups < required)
        fail($sformatf("%0d lookups in %0d clocks, %0d required", lookups, window, required));
      if (!random_blocks && short_clocks != 0)
        fail($sformatf("%0d clocks of the window with fewer than %0d lookups", short_clocks, Lanes));
      if (!random_blocks && accepted < required - slack)
        fail($sformatf("%0d requests accepted in %0d clocks, %0d required", accepted, window,
                       required));
      running = 0;
    end
  join

  drain("lookup rate with all hits");
endtask
