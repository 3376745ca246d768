-- Cycle model of one pdl_rc lookup bank: every rule firing is one clock.

const
  NumPorts: 2;
  RobDepth: 2;
  NumWays: 2;
  NumMshrs: 2;
  NumBlocks: 2;
  QueueDepth: 1;     -- bank-to-port write queue
  FillUrgent: 2;     -- install age that takes a lookup slot
  InstDepth: 1;      -- lines waiting for the data port
  SeqMod: 4;

type
  port_t: 0..NumPorts-1;
  rob_t: 0..RobDepth-1;
  count_t: 0..RobDepth;
  way_t: 0..NumWays-1;
  mshr_t: 0..NumMshrs-1;
  block_t: 0..NumBlocks-1;
  value_t: 0..NumBlocks;  -- block b holds value b + 1, 0 is no data
  seq_t: 0..SeqMod-1;
  queue_t: 0..QueueDepth;
  age_t: 0..FillUrgent;
  source_t: 0..2*NumPorts-1;  -- new request of port p is p, replay of port p is NumPorts + p
  req_choice_t: 0..NumBlocks;  -- NumBlocks means no request
  fill_choice_t: 0..NumMshrs;  -- NumMshrs means no refill

  entry_state_t: enum { EFree, EIssued, EWait, EParked, EQueued, EDone };

  entry_t: record
    state: entry_state_t;
    blk: block_t;
    seq: seq_t;
    mshr: mshr_t;
    retry: boolean;  -- parked by a replay, not by full MSHRs
    data: value_t;
  end;

  qentry_t: record
    idx: rob_t;
    data: value_t;
  end;

  port_state_t: record
    rob: array [rob_t] of entry_t;
    head: rob_t;
    count: count_t;
    next_seq: seq_t;
    exp_seq: seq_t;
    queue: array [0..QueueDepth-1] of qentry_t;
    qcount: queue_t;
    credits: queue_t;  -- reserved by lookups in flight plus queued
  end;

  op_t: record
    valid: boolean;
    port: port_t;
    idx: rob_t;
    blk: block_t;
  end;

  tagop_t: record
    valid: boolean;
    port: port_t;
    idx: rob_t;
    blk: block_t;
    tag: array [way_t] of block_t;  -- tag RAM output
  end;

  kind_t: enum { KHit, KMerge, KAlloc, KPark, KRetry };

  result_t: record
    valid: boolean;
    port: port_t;
    idx: rob_t;
    kind: kind_t;
    way: way_t;
    mshr: mshr_t;
  end;

  dataop_t: record
    valid: boolean;
    port: port_t;
    idx: rob_t;
    data: value_t;
  end;

  mshr_state_t: enum { MFree, MOpen, MClosed };

  mshr_entry_t: record
    state: mshr_state_t;
    blk: block_t;
    has_way: boolean;
    way: way_t;
    at_loc: boolean;  -- miss sent, refill not yet back
  end;

  fill_t: record
    mshr: mshr_t;
    data: value_t;
  end;

  deliver_t: record
    valid: boolean;
    mshr: mshr_t;
    data: value_t;
  end;

  inst_t: record
    way: way_t;
    data: value_t;
  end;

  bank_state_t: record
    ports: array [port_t] of port_state_t;
    rr: source_t;
    l1: op_t;
    l2: tagop_t;
    l3: result_t;
    l4: dataop_t;
    tag_ram: array [way_t] of block_t;
    data_ram: array [way_t] of value_t;
    valid: array [way_t] of boolean;
    pending: array [way_t] of boolean;
    lru: way_t;  -- next victim
    mshrs: array [mshr_t] of mshr_entry_t;
    fifo: array [0..NumMshrs-1] of fill_t;
    fcount: 0..NumMshrs;
    inst: array [0..InstDepth-1] of inst_t;
    icount: 0..InstDepth;
    age: age_t;
    steal1: boolean;  -- lookup slot taken one clock ago
    steal2: boolean;  -- and two clocks ago
    deliver: deliver_t;
  end;

var
  s: bank_state_t;

-- HELPERS

function rob_pos(h: rob_t; k: count_t): rob_t;
begin
  return (h + k) % RobDepth;
end;

function has_free_mshr(b: bank_state_t): boolean;
begin
  for m: mshr_t do
    if b.mshrs[m].state = MFree then return true; endif;
  endfor;
  return false;
end;

procedure clear_entry(var e: entry_t);
begin
  e.state := EFree;
  e.blk := 0;
  e.seq := 0;
  e.mshr := 0;
  e.retry := false;
  e.data := 0;
end;

-- ONE CLOCK

ruleset req0: req_choice_t; req1: req_choice_t; fill: fill_choice_t do
rule "clock"
  (fill = NumMshrs | s.mshrs[fill].at_loc)
==>
var
  n: bank_state_t;
  req: array [port_t] of req_choice_t;
  tag: array [way_t] of block_t;
  hit: boolean;
  hit_way: way_t;
  merge: boolean;
  merge_mshr: mshr_t;
  retry: boolean;
  free_found: boolean;
  free_mshr: mshr_t;
  victim_found: boolean;
  victim: way_t;
  install: boolean;
  load: boolean;
  fm: mshr_t;
  found: boolean;
  idx: rob_t;
  more: boolean;
  all_done: boolean;
  dlv_done: boolean;
  dtake: array [port_t] of queue_t;
  src_valid: array [source_t] of boolean;
  src_head: array [source_t] of boolean;
  src_idx: array [source_t] of rob_t;
  any_head: boolean;
  granted: boolean;
  grant: source_t;
  src: source_t;
  p: port_t;
  urgent: boolean;
  steal: boolean;
  e: rob_t;
begin
  n := s;
  req[0] := req0;
  req[1] := req1;

  -- RESPONSE AT EACH PORT HEAD
  for q: port_t do
    if s.ports[q].count > 0 & s.ports[q].rob[s.ports[q].head].state = EDone then
      assert s.ports[q].rob[s.ports[q].head].seq = s.ports[q].exp_seq "response out of order";
      assert s.ports[q].rob[s.ports[q].head].data = s.ports[q].rob[s.ports[q].head].blk + 1 "response carries another block";
      n.ports[q].exp_seq := (s.ports[q].exp_seq + 1) % SeqMod;
      clear_entry(n.ports[q].rob[s.ports[q].head]);
      n.ports[q].head := rob_pos(s.ports[q].head, 1);
      n.ports[q].count := n.ports[q].count - 1;
    endif;
  endfor;

  -- WRITE ARBITER: ONE REORDER WRITE PER PORT
  for q: port_t do
    if s.ports[q].qcount > 0 then
      idx := s.ports[q].queue[0].idx;
      assert s.ports[q].rob[idx].state = EQueued "reorder write to an entry not expecting data";
      n.ports[q].rob[idx].state := EDone;
      n.ports[q].rob[idx].data := s.ports[q].queue[0].data;
      for k: 0..QueueDepth-1 do
        if k + 1 < QueueDepth then
          n.ports[q].queue[k] := s.ports[q].queue[k+1];
        endif;
      endfor;
      n.ports[q].queue[QueueDepth-1].idx := 0;
      n.ports[q].queue[QueueDepth-1].data := 0;
      n.ports[q].qcount := s.ports[q].qcount - 1;
      n.ports[q].credits := n.ports[q].credits - 1;
    endif;
  endfor;

  -- DELIVERY OF AN INSTALLED REFILL
  for q: port_t do
    dtake[q] := 0;
  endfor;
  dlv_done := false;
  if s.deliver.valid then
    all_done := true;
    for q: port_t do
      found := false;
      more := false;
      for k: 0..RobDepth-1 do
        e := rob_pos(s.ports[q].head, k);
        if k < s.ports[q].count & s.ports[q].rob[e].state = EWait & s.ports[q].rob[e].mshr = s.deliver.mshr then
          if found then
            more := true;
          else
            found := true;
            idx := e;
          endif;
        endif;
      endfor;
      -- A write queue takes one push per clock, and L4 goes first
      if found then
        if s.ports[q].credits < QueueDepth & !(s.l4.valid & s.l4.port = q) then
          dtake[q] := 1;
          n.ports[q].credits := n.ports[q].credits + 1;
          n.ports[q].rob[idx].state := EQueued;
          n.ports[q].rob[idx].mshr := 0;
          assert n.ports[q].qcount < QueueDepth "write queue overflow";
          n.ports[q].queue[n.ports[q].qcount].idx := idx;
          n.ports[q].queue[n.ports[q].qcount].data := s.deliver.data;
          n.ports[q].qcount := n.ports[q].qcount + 1;
          if more then all_done := false; endif;
        else
          all_done := false;
        endif;
      endif;
    endfor;
    if all_done then
      dlv_done := true;
      n.mshrs[s.deliver.mshr].state := MFree;
      n.mshrs[s.deliver.mshr].blk := 0;
      n.mshrs[s.deliver.mshr].has_way := false;
      n.mshrs[s.deliver.mshr].way := 0;
      n.deliver.valid := false;
      n.deliver.mshr := 0;
      n.deliver.data := 0;
    endif;
  endif;

  -- INSTALL IN A CLOCK WITHOUT A DATA READ
  install := s.icount > 0 & !(s.l3.valid & s.l3.kind = KHit);
  if install then
    assert s.pending[s.inst[0].way] "install into a way that is not pending";
    n.valid[s.inst[0].way] := true;
    n.pending[s.inst[0].way] := false;
    n.data_ram[s.inst[0].way] := s.inst[0].data;
    for k: 0..InstDepth-1 do
      if k + 1 < InstDepth then
        n.inst[k] := s.inst[k+1];
      endif;
    endfor;
    n.inst[InstDepth-1].way := 0;
    n.inst[InstDepth-1].data := 0;
    n.icount := s.icount - 1;
    n.age := 0;
  elsif s.icount > 0 & s.age < FillUrgent then
    n.age := s.age + 1;
  endif;

  -- DELIVERY REGISTER LOAD
  -- The delivery register is reloaded in the clock its scan finishes. A line
  -- with a way also needs room in the install buffer.
  if s.fcount > 0 then
    fm := s.fifo[0].mshr;
    load := (!s.deliver.valid | dlv_done) & (!s.mshrs[fm].has_way | s.icount < InstDepth | install);
  else
    load := false;
  endif;
  if load then
    assert s.mshrs[fm].state = MClosed "delivery of an MSHR that is not closed";
    if s.mshrs[fm].has_way then
      assert s.pending[s.mshrs[fm].way] "refill for a way that is not pending";
      n.inst[n.icount].way := s.mshrs[fm].way;
      n.inst[n.icount].data := s.fifo[0].data;
      n.icount := n.icount + 1;
    endif;
    n.deliver.valid := true;
    n.deliver.mshr := fm;
    n.deliver.data := s.fifo[0].data;
    for k: 0..NumMshrs-1 do
      if k + 1 < NumMshrs then
        n.fifo[k] := s.fifo[k+1];
      endif;
    endfor;
    n.fifo[NumMshrs-1].mshr := 0;
    n.fifo[NumMshrs-1].data := 0;
    n.fcount := s.fcount - 1;
  endif;

  -- L4: DATA RAM OUTPUT INTO THE WRITE QUEUE
  if s.l4.valid then
    p := s.l4.port;
    assert n.ports[p].qcount < QueueDepth "write queue overflow";
    n.ports[p].queue[n.ports[p].qcount].idx := s.l4.idx;
    n.ports[p].queue[n.ports[p].qcount].data := s.l4.data;
    n.ports[p].qcount := n.ports[p].qcount + 1;
  endif;
  n.l4.valid := false;
  n.l4.port := 0;
  n.l4.idx := 0;
  n.l4.data := 0;

  -- L3: DATA READ AND REORDER RECORD
  if s.l3.valid then
    p := s.l3.port;
    idx := s.l3.idx;
    assert s.ports[p].rob[idx].state = EIssued "lookup result for an entry not in the pipeline";
    switch s.l3.kind
    case KHit:
      n.ports[p].rob[idx].state := EQueued;
      n.l4.valid := true;
      n.l4.port := p;
      n.l4.idx := idx;
      n.l4.data := s.data_ram[s.l3.way];
    case KMerge, KAlloc:
      n.ports[p].rob[idx].state := EWait;
      n.ports[p].rob[idx].mshr := s.l3.mshr;
    case KPark:
      n.ports[p].rob[idx].state := EParked;
      n.ports[p].rob[idx].retry := false;
    case KRetry:
      n.ports[p].rob[idx].state := EParked;
      n.ports[p].rob[idx].retry := true;
    endswitch;
  endif;
  n.l3.valid := false;
  n.l3.port := 0;
  n.l3.idx := 0;
  n.l3.kind := KHit;
  n.l3.way := 0;
  n.l3.mshr := 0;

  -- L2: TAG COMPARE, MSHR MATCH AND ALLOCATION
  if s.l2.valid then
    p := s.l2.port;
    -- The tag written by the previous lookup is not bypassed. Its valid bit is
    -- already clear and its MSHR is still open, so the MSHR match covers it.
    for w: way_t do
      tag[w] := s.l2.tag[w];
    endfor;
    hit := false;
    hit_way := 0;
    for w: way_t do
      if s.valid[w] & tag[w] = s.l2.blk then
        assert !hit "two ways hold one block";
        hit := true;
        hit_way := w;
      endif;
    endfor;
    merge := false;
    merge_mshr := 0;
    for m: mshr_t do
      if s.mshrs[m].state = MOpen & s.mshrs[m].blk = s.l2.blk then
        assert !merge "two open MSHRs for one block";
        merge := true;
        merge_mshr := m;
      endif;
    endfor;
    retry := false;
    for w: way_t do
      if s.pending[w] & tag[w] = s.l2.blk then
        retry := true;
      endif;
    endfor;
    free_found := false;
    free_mshr := 0;
    for m: mshr_t do
      if !free_found & s.mshrs[m].state = MFree then
        free_found := true;
        free_mshr := m;
      endif;
    endfor;

    n.l3.valid := true;
    n.l3.port := p;
    n.l3.idx := s.l2.idx;
    if hit then
      n.l3.kind := KHit;
      n.l3.way := hit_way;
      n.lru := (hit_way + 1) % NumWays;
    elsif merge then
      n.l3.kind := KMerge;
      n.l3.mshr := merge_mshr;
    elsif retry then
      n.l3.kind := KRetry;
    elsif free_found then
      n.l3.kind := KAlloc;
      n.l3.mshr := free_mshr;
      victim_found := false;
      victim := 0;
      for w: way_t do
        if !victim_found & !s.pending[w] & !s.valid[w] then
          victim_found := true;
          victim := w;
        endif;
      endfor;
      if !victim_found & !s.pending[s.lru] then
        victim_found := true;
        victim := s.lru;
      endif;
      for w: way_t do
        if !victim_found & !s.pending[w] then
          victim_found := true;
          victim := w;
        endif;
      endfor;
      n.mshrs[free_mshr].state := MOpen;
      n.mshrs[free_mshr].blk := s.l2.blk;
      n.mshrs[free_mshr].at_loc := true;
      n.mshrs[free_mshr].has_way := victim_found;
      if victim_found then
        n.mshrs[free_mshr].way := victim;
        n.valid[victim] := false;
        n.pending[victim] := true;
        n.tag_ram[victim] := s.l2.blk;
        n.lru := (victim + 1) % NumWays;
      endif;
    else
      n.l3.kind := KPark;
    endif;
    if !hit then
      n.ports[p].credits := n.ports[p].credits - 1;
    endif;
  endif;

  -- L1: TAG RAM READ
  n.l2.valid := s.l1.valid;
  n.l2.port := s.l1.port;
  n.l2.idx := s.l1.idx;
  n.l2.blk := s.l1.blk;
  for w: way_t do
    if s.l1.valid then
      n.l2.tag[w] := s.tag_ram[w];
    else
      n.l2.tag[w] := 0;
    endif;
  endfor;

  -- REFILL ARRIVAL CLOSES ITS MSHR
  if fill != NumMshrs then
    assert s.mshrs[fill].state = MOpen "refill for an MSHR that is not open";
    n.mshrs[fill].state := MClosed;
    n.mshrs[fill].at_loc := false;
    n.fifo[n.fcount].mshr := fill;
    n.fifo[n.fcount].data := s.mshrs[fill].blk + 1;
    n.fcount := n.fcount + 1;
  endif;

  -- LOOKUP ARBITRATION, PORT HEADS FIRST
  urgent := s.icount > 0 & s.age = FillUrgent;
  steal := urgent & !s.steal1 & !s.steal2;
  n.steal2 := s.steal1;
  n.steal1 := steal;
  any_head := false;
  for q: port_t do
    src_valid[q] := req[q] != NumBlocks & s.ports[q].count < RobDepth;
    src_head[q] := src_valid[q] & s.ports[q].count = 0;
    src_idx[q] := rob_pos(s.ports[q].head, s.ports[q].count);
    src_valid[NumPorts + q] := false;
    src_head[NumPorts + q] := false;
    src_idx[NumPorts + q] := 0;
    for k: 0..RobDepth-1 do
      e := rob_pos(s.ports[q].head, k);
      if !src_valid[NumPorts + q] & k < s.ports[q].count & s.ports[q].rob[e].state = EParked
         & (s.ports[q].rob[e].retry | has_free_mshr(s)) then
        src_valid[NumPorts + q] := true;
        src_head[NumPorts + q] := (k = 0);
        src_idx[NumPorts + q] := e;
      endif;
    endfor;
    if s.ports[q].credits + dtake[q] >= QueueDepth | steal then
      src_valid[q] := false;
      src_head[q] := false;
      src_valid[NumPorts + q] := false;
      src_head[NumPorts + q] := false;
    endif;
    any_head := any_head | src_head[q] | src_head[NumPorts + q];
  endfor;
  granted := false;
  grant := 0;
  for k: 0..2*NumPorts-1 do
    src := (s.rr + k) % (2*NumPorts);
    if !granted & src_valid[src] & (src_head[src] | !any_head) then
      granted := true;
      grant := src;
    endif;
  endfor;

  n.l1.valid := false;
  n.l1.port := 0;
  n.l1.idx := 0;
  n.l1.blk := 0;
  if granted then
    p := grant % NumPorts;
    idx := src_idx[grant];
    n.rr := (grant + 1) % (2*NumPorts);
    n.ports[p].credits := n.ports[p].credits + 1;
    n.l1.valid := true;
    n.l1.port := p;
    n.l1.idx := idx;
    if grant < NumPorts then
      n.ports[p].rob[idx].state := EIssued;
      n.ports[p].rob[idx].blk := req[p];
      n.ports[p].rob[idx].seq := s.ports[p].next_seq;
      n.ports[p].next_seq := (s.ports[p].next_seq + 1) % SeqMod;
      n.ports[p].count := n.ports[p].count + 1;
      n.l1.blk := req[p];
    else
      n.ports[p].rob[idx].state := EIssued;
      n.ports[p].rob[idx].retry := false;
      n.l1.blk := s.ports[p].rob[idx].blk;
    endif;
  endif;

  -- A port with requests in flight takes a request without a grant. It waits
  -- in its entry for a first lookup, issued like a replay.
  for q: port_t do
    if req[q] != NumBlocks & s.ports[q].count > 0 & s.ports[q].count < RobDepth
       & !(granted & grant = q) then
      idx := src_idx[q];
      n.ports[q].rob[idx].state := EParked;
      n.ports[q].rob[idx].retry := true;
      n.ports[q].rob[idx].blk := req[q];
      n.ports[q].rob[idx].seq := s.ports[q].next_seq;
      n.ports[q].next_seq := (s.ports[q].next_seq + 1) % SeqMod;
      n.ports[q].count := n.ports[q].count + 1;
    endif;
  endfor;

  s := n;
end;
end;

-- RESET

startstate "reset"
begin
  for q: port_t do
    for i: rob_t do
      clear_entry(s.ports[q].rob[i]);
    endfor;
    s.ports[q].head := 0;
    s.ports[q].count := 0;
    s.ports[q].next_seq := 0;
    s.ports[q].exp_seq := 0;
    for k: 0..QueueDepth-1 do
      s.ports[q].queue[k].idx := 0;
      s.ports[q].queue[k].data := 0;
    endfor;
    s.ports[q].qcount := 0;
    s.ports[q].credits := 0;
  endfor;
  s.rr := 0;
  s.l1.valid := false; s.l1.port := 0; s.l1.idx := 0; s.l1.blk := 0;
  s.l2.valid := false; s.l2.port := 0; s.l2.idx := 0; s.l2.blk := 0;
  for w: way_t do s.l2.tag[w] := 0; endfor;
  s.l3.valid := false; s.l3.port := 0; s.l3.idx := 0; s.l3.kind := KHit; s.l3.way := 0; s.l3.mshr := 0;
  s.l4.valid := false; s.l4.port := 0; s.l4.idx := 0; s.l4.data := 0;
  for w: way_t do
    s.tag_ram[w] := 0;
    s.data_ram[w] := 0;
    s.valid[w] := false;
    s.pending[w] := false;
  endfor;
  s.lru := 0;
  for m: mshr_t do
    s.mshrs[m].state := MFree;
    s.mshrs[m].blk := 0;
    s.mshrs[m].has_way := false;
    s.mshrs[m].way := 0;
    s.mshrs[m].at_loc := false;
  endfor;
  for k: 0..NumMshrs-1 do
    s.fifo[k].mshr := 0;
    s.fifo[k].data := 0;
  endfor;
  s.fcount := 0;
  for k: 0..InstDepth-1 do
    s.inst[k].way := 0;
    s.inst[k].data := 0;
  endfor;
  s.icount := 0;
  s.age := 0;
  s.steal1 := false;
  s.steal2 := false;
  s.deliver.valid := false;
  s.deliver.mshr := 0;
  s.deliver.data := 0;
end;

-- INVARIANTS

invariant "valid lines hold their own data"
  forall w: way_t do
    s.valid[w] -> s.data_ram[w] = s.tag_ram[w] + 1
  endforall;

invariant "a way is never valid and pending"
  forall w: way_t do
    !(s.valid[w] & s.pending[w])
  endforall;

invariant "a pending way has an MSHR or an install buffer entry"
  forall w: way_t do
    s.pending[w] ->
      (exists m: mshr_t do
         s.mshrs[m].state != MFree & s.mshrs[m].has_way & s.mshrs[m].way = w & s.mshrs[m].blk = s.tag_ram[w]
         & !(s.deliver.valid & s.deliver.mshr = m)
       endexists
       | exists k: 0..InstDepth-1 do
         k < s.icount & s.inst[k].way = w & s.inst[k].data = s.tag_ram[w] + 1
       endexists)
  endforall;

invariant "a pending way is waited for once"
  forall w: way_t do
    !((exists m: mshr_t do
         s.mshrs[m].state != MFree & s.mshrs[m].has_way & s.mshrs[m].way = w
         & !(s.deliver.valid & s.deliver.mshr = m)
       endexists)
      & (exists k: 0..InstDepth-1 do k < s.icount & s.inst[k].way = w endexists))
  endforall;

invariant "install buffer entries are pending ways"
  forall k: 0..InstDepth-1 do
    k < s.icount -> s.pending[s.inst[k].way]
  endforall;

invariant "one way per block"
  forall v: way_t do forall w: way_t do
    (v != w & (s.valid[v] | s.pending[v]) & (s.valid[w] | s.pending[w])) -> s.tag_ram[v] != s.tag_ram[w]
  endforall endforall;

invariant "waiting entries point at a busy MSHR for their block"
  forall q: port_t do forall i: rob_t do
    s.ports[q].rob[i].state = EWait ->
      (s.mshrs[s.ports[q].rob[i].mshr].state != MFree
       & s.mshrs[s.ports[q].rob[i].mshr].blk = s.ports[q].rob[i].blk)
  endforall endforall;

invariant "credits cover the queue"
  forall q: port_t do
    s.ports[q].qcount <= s.ports[q].credits
  endforall;

liveness "port 0 drains" s.ports[0].count = 0;
liveness "port 1 drains" s.ports[1].count = 0;
