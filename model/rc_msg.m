-- Message model of the pdl_rc cache protocol with picture allocate and release.

const
  NumPorts: 2;
  RobDepth: 2;
  NumWays: 2;
  NumMshrs: 2;
  NumBlocks: 2;
  QueueDepth: 1;
  ModeChanges: false;  -- cache enable changes, left out to stay within five minutes

type
  port_t: scalarset(NumPorts);
  rob_t: 0..RobDepth-1;
  count_t: 0..RobDepth;
  way_t: 0..NumWays-1;
  mshr_t: 0..NumMshrs-1;
  block_t: 0..NumBlocks-1;
  epoch_t: 0..1;
  -- Sample value: 0 is no data, 1 is the contents of a picture that is not
  -- allocated, 2 + 2*b + e is block b of the picture allocated in epoch e.
  value_t: 0..2 + 2*NumBlocks;
  queue_t: 0..QueueDepth;

  slot_state_t: enum { SFree, SAllocated, SReleasing };
  entry_state_t: enum { EFree, ELookup, EWait, EQueued, EDone };

  entry_t: record
    state: entry_state_t;
    blk: block_t;
    cache_en: boolean;  -- cache enable seen at acceptance
    err: boolean;       -- expected error response
    expect: value_t;
    mshr: mshr_t;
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
    queue: array [0..QueueDepth-1] of qentry_t;
    qcount: queue_t;
  end;

  line_t: record
    valid: boolean;
    pending: boolean;
    tag: block_t;
    data: value_t;
  end;

  mshr_state_t: enum { MFree, MOpen, MClosed, MInstalled };

  mshr_entry_t: record
    state: mshr_state_t;
    blk: block_t;
    merge: boolean;    -- allocated with the cache enabled, so merges are taken
    has_way: boolean;
    way: way_t;
    data: value_t;
  end;

  -- Miss messages to the locator, one slot per MSHR
  msg_state_t: enum { NoMsg, MissMsg };

  msg_t: record
    state: msg_state_t;
    blk: block_t;
  end;

var
  slot: slot_state_t;
  epoch: epoch_t;
  cache_en: boolean;
  ports: array [port_t] of port_state_t;
  lines: array [way_t] of line_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  net: array [mshr_t] of msg_t;

-- HELPERS

function value_of(b: block_t; e: epoch_t): value_t;
begin
  return 2 + 2*b + e;
end;

function rob_pos(h: rob_t; k: count_t): rob_t;
begin
  return (h + k) % RobDepth;
end;

procedure clear_entry(var e: entry_t);
begin
  e.state := EFree;
  e.blk := 0;
  e.cache_en := false;
  e.err := false;
  e.expect := 0;
  e.mshr := 0;
  e.data := 0;
end;

procedure clear_mshr(var m: mshr_entry_t);
begin
  m.state := MFree;
  m.blk := 0;
  m.merge := false;
  m.has_way := false;
  m.way := 0;
  m.data := 0;
end;

procedure clear_line(var l: line_t);
begin
  l.valid := false;
  l.pending := false;
  l.tag := 0;
  l.data := 0;
end;

procedure push_queue(p: port_t; i: rob_t; d: value_t);
begin
  assert ports[p].qcount < QueueDepth "write queue overflow";
  ports[p].queue[ports[p].qcount].idx := i;
  ports[p].queue[ports[p].qcount].data := d;
  ports[p].qcount := ports[p].qcount + 1;
end;

-- Nothing of the slot past the ingress
function slot_idle(): boolean;
begin
  for p: port_t do
    for i: rob_t do
      if ports[p].rob[i].state = ELookup | ports[p].rob[i].state = EWait | ports[p].rob[i].state = EQueued then
        return false;
      endif;
    endfor;
  endfor;
  for m: mshr_t do
    if mshrs[m].state != MFree then return false; endif;
  endfor;
  return true;
end;

-- PICTURE LIFECYCLE AND MODE

rule "allocate"
  slot = SFree
==>
begin
  slot := SAllocated;
  epoch := 1 - epoch;
end;

rule "release"
  slot = SAllocated
==>
begin
  slot := SReleasing;
end;

-- Invalidation walk, allowed only once no request of the slot is past the ingress
rule "invalidate and free"
  slot = SReleasing & slot_idle()
==>
begin
  for w: way_t do
    assert !lines[w].pending "pending line of a released slot";
    clear_line(lines[w]);
  endfor;
  slot := SFree;
end;

rule "toggle cache enable"
  ModeChanges
==>
begin
  cache_en := !cache_en;
end;

-- INGRESS

ruleset p: port_t; b: block_t do
rule "accept"
  ports[p].count < RobDepth
==>
var
  i: rob_t;
begin
  i := rob_pos(ports[p].head, ports[p].count);
  ports[p].rob[i].blk := b;
  ports[p].rob[i].cache_en := cache_en;
  if slot = SAllocated then
    ports[p].rob[i].state := ELookup;
    ports[p].rob[i].expect := value_of(b, epoch);
  else
    ports[p].rob[i].state := EDone;
    ports[p].rob[i].err := true;
  endif;
  ports[p].count := ports[p].count + 1;
end;
end;

-- LOOKUP, ALSO A REPLAY OF A PARKED OR RETRIED ENTRY

ruleset p: port_t; i: rob_t do
rule "lookup"
  ports[p].rob[i].state = ELookup & ports[p].qcount < QueueDepth
==>
var
  b: block_t;
  en: boolean;
  found: boolean;
  w: way_t;
  m: mshr_t;
  retry: boolean;
begin
  b := ports[p].rob[i].blk;
  en := ports[p].rob[i].cache_en;

  -- hit
  found := false;
  if en then
    for v: way_t do
      if !found & lines[v].valid & lines[v].tag = b then
        found := true;
        w := v;
      endif;
    endfor;
  endif;
  if found then
    ports[p].rob[i].state := EQueued;
    push_queue(p, i, lines[w].data);
    return;
  endif;

  -- merge
  if en then
    for k: mshr_t do
      if !found & mshrs[k].state = MOpen & mshrs[k].merge & mshrs[k].blk = b then
        found := true;
        m := k;
      endif;
    endfor;
  endif;
  if found then
    ports[p].rob[i].state := EWait;
    ports[p].rob[i].mshr := m;
    return;
  endif;

  -- line waiting for its install: replay
  retry := false;
  if en then
    for v: way_t do
      if lines[v].pending & lines[v].tag = b then
        retry := true;
      endif;
    endfor;
  endif;
  if retry then
    return;
  endif;

  -- allocate, or park when every MSHR is busy
  for k: mshr_t do
    if !found & mshrs[k].state = MFree then
      found := true;
      m := k;
    endif;
  endfor;
  if !found then
    return;
  endif;
  assert net[m].state = NoMsg "message left over for a free MSHR";
  mshrs[m].state := MOpen;
  mshrs[m].blk := b;
  mshrs[m].merge := en;
  mshrs[m].has_way := false;
  if en then
    found := false;
    for v: way_t do
      if !found & !lines[v].pending & !lines[v].valid then
        found := true;
        w := v;
      endif;
    endfor;
    for v: way_t do
      if !found & !lines[v].pending then
        found := true;
        w := v;
      endif;
    endfor;
    if found then
      mshrs[m].has_way := true;
      mshrs[m].way := w;
      lines[w].valid := false;
      lines[w].pending := true;
      lines[w].tag := b;
      lines[w].data := 0;
    endif;
  endif;
  net[m].state := MissMsg;
  net[m].blk := b;
  ports[p].rob[i].state := EWait;
  ports[p].rob[i].mshr := m;
end;
end;

-- LOCATOR ANSWERS A MISS WITH A REFILL

ruleset m: mshr_t do
rule "refill arrives"
  net[m].state = MissMsg
==>
begin
  assert mshrs[m].state = MOpen & mshrs[m].blk = net[m].blk "refill for an MSHR that does not expect it";
  mshrs[m].state := MClosed;
  if slot = SFree then
    mshrs[m].data := 1;
  else
    mshrs[m].data := value_of(net[m].blk, epoch);
  endif;
  net[m].state := NoMsg;
  net[m].blk := 0;
end;
end;

ruleset m: mshr_t do
rule "install"
  mshrs[m].state = MClosed
==>
begin
  if mshrs[m].has_way then
    assert lines[mshrs[m].way].pending & lines[mshrs[m].way].tag = mshrs[m].blk "install into a way it does not own";
    lines[mshrs[m].way].pending := false;
    if slot = SAllocated then
      lines[mshrs[m].way].valid := true;
      lines[mshrs[m].way].data := mshrs[m].data;
    else
      lines[mshrs[m].way].tag := 0;
    endif;
  endif;
  mshrs[m].state := MInstalled;
end;
end;

ruleset m: mshr_t; p: port_t; i: rob_t do
rule "deliver"
  mshrs[m].state = MInstalled & ports[p].rob[i].state = EWait & ports[p].rob[i].mshr = m
  & ports[p].qcount < QueueDepth
==>
begin
  ports[p].rob[i].state := EQueued;
  ports[p].rob[i].mshr := 0;
  push_queue(p, i, mshrs[m].data);
end;
end;

ruleset m: mshr_t do
rule "free"
  mshrs[m].state = MInstalled
  & forall p: port_t do forall i: rob_t do
      !(ports[p].rob[i].state = EWait & ports[p].rob[i].mshr = m)
    endforall endforall
==>
begin
  clear_mshr(mshrs[m]);
end;
end;

-- REORDER WRITE AND RESPONSE

ruleset p: port_t do
rule "reorder write"
  ports[p].qcount > 0
==>
var
  i: rob_t;
begin
  i := ports[p].queue[0].idx;
  assert ports[p].rob[i].state = EQueued "data for an entry that does not expect it";
  ports[p].rob[i].state := EDone;
  ports[p].rob[i].data := ports[p].queue[0].data;
  for k: 0..QueueDepth-1 do
    if k + 1 < QueueDepth then
      ports[p].queue[k] := ports[p].queue[k+1];
    endif;
  endfor;
  ports[p].queue[QueueDepth-1].idx := 0;
  ports[p].queue[QueueDepth-1].data := 0;
  ports[p].qcount := ports[p].qcount - 1;
end;
end;

ruleset p: port_t do
rule "respond"
  ports[p].count > 0 & ports[p].rob[ports[p].head].state = EDone
==>
var
  i: rob_t;
begin
  i := ports[p].head;
  assert ports[p].rob[i].err | ports[p].rob[i].data = ports[p].rob[i].expect "response is not the block last written";
  clear_entry(ports[p].rob[i]);
  ports[p].head := rob_pos(i, 1);
  ports[p].count := ports[p].count - 1;
end;
end;

-- RESET

startstate "reset"
begin
  slot := SFree;
  epoch := 0;
  cache_en := true;
  for p: port_t do
    for i: rob_t do
      clear_entry(ports[p].rob[i]);
    endfor;
    ports[p].head := 0;
    ports[p].count := 0;
    for k: 0..QueueDepth-1 do
      ports[p].queue[k].idx := 0;
      ports[p].queue[k].data := 0;
    endfor;
    ports[p].qcount := 0;
  endfor;
  for w: way_t do
    clear_line(lines[w]);
  endfor;
  for m: mshr_t do
    clear_mshr(mshrs[m]);
    net[m].state := NoMsg;
    net[m].blk := 0;
    endfor;
end;

-- INVARIANTS

invariant "valid lines hold the allocated picture"
  forall w: way_t do
    lines[w].valid -> (slot != SFree & lines[w].data = value_of(lines[w].tag, epoch))
  endforall;

invariant "one line per block"
  forall v: way_t do forall w: way_t do
    (v != w & (lines[v].valid | lines[v].pending) & (lines[w].valid | lines[w].pending))
      -> lines[v].tag != lines[w].tag
  endforall endforall;

invariant "one open merging MSHR per block"
  forall k: mshr_t do forall m: mshr_t do
    (k != m & mshrs[k].state = MOpen & mshrs[m].state = MOpen & mshrs[k].merge & mshrs[m].merge)
      -> mshrs[k].blk != mshrs[m].blk
  endforall endforall;

invariant "a pending line is owned by one MSHR"
  forall w: way_t do
    lines[w].pending ->
      exists m: mshr_t do
        (mshrs[m].state = MOpen | mshrs[m].state = MClosed) & mshrs[m].has_way & mshrs[m].way = w
      endexists
  endforall;

invariant "waiting entries point at a busy MSHR for their block"
  forall p: port_t do forall i: rob_t do
    ports[p].rob[i].state = EWait ->
      (mshrs[ports[p].rob[i].mshr].state != MFree & mshrs[ports[p].rob[i].mshr].blk = ports[p].rob[i].blk)
  endforall endforall;

liveness "every port drains" forall p: port_t do ports[p].count = 0 endforall;
liveness "release completes" slot != SReleasing;
