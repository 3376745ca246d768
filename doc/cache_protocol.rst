Read cache protocol
===================

Each lookup bank of pdl_rc is a short pipeline that reads the way state of one
set, decides the outcome of the lookup, and writes the state back a clock
later. Misses leave through MSHRs to pdl_loc, and refills come back on the
bank's fill lane. Every request keeps its reorder buffer entry from acceptance
to response, so waiting, parked and replayed requests are all recorded there
and a lookup bank never holds a request of its own.

Pipeline
--------

A request granted in clock 0 moves through the stages below. A hit that is
its port's head when accepted has its response valid in clock 7, inside the
8 clocks allowed.
A port with requests in flight also takes a request that its bank does not
grant. Such a request waits in its entry for a first lookup and is issued
through the replay path.

===== =========================================================================
Stage Work
===== =========================================================================
G     Port checks, bank choice, round-robin grant with port heads first, reorder
      entry allocated. The ready of a port with nothing outstanding rises only
      with this grant.
L1    Registered crossbar. Tag read of the set in the four 1R1W tag files.
L2    Tag compare, valid and pending flops, MSHR match. One decision: hit,
      merge, retry, allocate or park. Allocation writes the tag, clears valid,
      sets pending and fills the MSHR at the end of this clock. The data SRAM
      access of L3 (the read of a hit, else an install) is chosen here.
L3    Outcome written to the reorder entry. Data SRAM read for a hit.
L4    Data SRAM output pushed into the bank's write queue for the port.
W     Per-port write arbiter writes one entry of the reorder RAM per clock.
      The head moves out when it is done, or in the clock its data is
      written (head bypass).
O     The moved response is pushed into the port's output queue, from the
      reorder RAM or from the bypass register. It is valid in the next clock.
===== =========================================================================

The decision at L2 takes the first of these that applies:

- hit: a valid way holds the key and the request was accepted with the cache
  enabled;
- merge: an open MSHR holds the key and was allocated with the cache enabled;
- retry: a pending way holds the key, its MSHR is closed and the install has
  not happened yet;
- allocate: an MSHR is free. The victim is an empty way, then the pseudo-LRU
  way, then any way that is not pending. When every way is pending, or the
  request was accepted with the cache disabled, the MSHR has no way and the
  refill is delivered but not installed;
- park: every MSHR is busy.

Refill, install and delivery
----------------------------

A refill closes its MSHR in the clock it arrives, so no merge is taken after
that clock. The refill waits in a queue of one entry per MSHR until the
delivery register is free or finishes its scan. It is then loaded into the
delivery register, and its line, when the MSHR has a way, is copied into the
bank's install buffer of four lines. A refill with a way waits in the queue
while the install buffer is full.

The delivery scan looks for entries waiting on the MSHR in every port, one
entry per port per clock, and pushes each into the bank's queue for that port.
The MSHR is freed in the clock in which the scan finds no entry left after its
own pushes, so an MSHR is held for the delivery only and never waits for the
data port.

The oldest line of the install buffer is installed in a clock in which L3 does
not read the data SRAM. The install sets valid, clears pending and writes the
data, unless the slot had left ALLOCATED in the clock before, in which case
only pending is cleared. The way stays pending from allocation to install, whether or not its
MSHR has already been freed. The slot of every line in the install buffer
counts as busy for the slot idle report, so no line of a released picture can
be installed after its invalidation walk.

Because the data SRAM of a lookup bank spans 30 or 35 macros, its address,
enable and write enable are not multiplexed at L3. The access is chosen at L2
from the hit and from the line that will head the install buffer in the next
clock, and each row of macros (256 words, one macro deep) has its own
registers for them. A row loads its address and write enable only when it is
accessed. The slot state of an install is therefore sampled a clock early. A
line installed in the clock its slot leaves ALLOCATED is still cleared by the
walk, because the release waits for the install buffer to drain.

A line that has lost eight clocks to data reads takes a lookup slot: the grant
is withheld for one clock, and the bubble reaches L3 three clocks later. The
grant is not withheld again while that bubble is on its way.

Bypasses, replays and stalls
----------------------------

We decided on the following. The cycle model contains all of them except the
invalidation walk.

- There is no tag bypass from the L2 write to the next lookup. That lookup
  read the old tag, but the valid flop of the written way is already clear and
  the MSHR is open, so it merges. The MSHR cannot close in that clock because
  a refill arrives at the earliest one clock after the miss is queued.
- A lookup that sees a pending way with its key and no open MSHR is marked
  retry in its entry and replayed. It is eligible again at once, as is a
  request taken without a grant. This covers a line whose MSHR is still
  delivering and a line that waits in the install buffer after its MSHR was
  freed.
- A lookup that finds every MSHR busy is parked in its entry. It becomes
  eligible while its bank has a free MSHR. This is a level, never an event,
  because the park reaches the entry one clock after the decision.
- Replays compete with new requests in the bank arbiter. Each port offers
  every bank its oldest eligible entry for that bank, so a replay waiting for
  a busy bank does not hold up replays to the others. A replay of the port
  head counts as a head.
- A port is not granted at a bank while that bank's queue for the port has no
  free credit. A credit is taken at the grant and at a delivery push, returned
  at L2 for a lookup that did not hit, and returned when the write arbiter
  pops the entry. Each queue holds four entries.
- A delivery push to a port is held in a clock in which L4 pushes to the same
  queue, so each queue takes one push per clock.
- The invalidation walk takes every other lookup slot while it runs, and any
  slot that no port wants. It reads the tags of one set and clears valid for
  ways of the slot being released.

Models
------

``make -C model model`` builds both models with rumur and runs them with two
threads. Any error, or a run past five minutes, fails the target.

============== ================================================ =========== ========
Model          Size                                             States      Time
============== ================================================ =========== ========
rc_msg         2 ports, 2-entry reorder buffers, 1 set of 2     4,312,138   185 s
               ways, 2 MSHRs, 2 blocks, allocate and release
               of one slot, write queue of 1
rc_pipe        one bank, 2 ports, 2-entry reorder buffers,      673,529     222 s
               1 set of 2 ways, 2 MSHRs, 2 blocks, write queue
               of 1, install buffer of 1 line, install age
               limit 2
rc_pipe_mshr1  rc_pipe with one MSHR, so that parking and the   509,352     149 s
               wake on a free MSHR are reached
============== ================================================ =========== ========

The figures are from one run of ``make -C model model -j3`` with the three
models side by side on a machine shared with other jobs. All three found no
error within five minutes. rc_msg does not model the install buffer.

rc_msg treats each lookup as one atomic step, and a message that a state does
not expect (a miss or refill for an MSHR that is not open, a write to an entry
that does not wait for data) is an assertion failure. rc_pipe fires one rule
per clock with every combination of port requests and refill arrival as
inputs, and holds all tables of the bank: tag RAM, valid and pending flops,
LRU, MSHRs, refill queue, delivery register, install buffer, write queues
with credits, reorder entries and the arbiter pointer.

Both models check:

- data: a response carries the value of its own block, and in rc_msg of the
  picture generation in which it was accepted;
- ownership: one line per block, a pending way is waited for by exactly one
  MSHR or one install buffer entry, one open merging MSHR per block, a waiting
  entry points at a busy MSHR of its block;
- order: responses leave in acceptance order with sequence numbers;
- deadlock: from every reachable state a state with every reorder buffer empty
  can be reached (and in rc_msg a state in which the release has finished).

What the models leave out:

- rc_msg never changes the cache enable. With the change included the run
  went past five minutes, so the cache-disabled path is not model-checked.
- rc_pipe has one bank and no invalidation walk, release or cache enable
  change. Its install buffer holds one line, against four in the RTL. Watermark holds and error responses are not in either model,
  because they are decided at the port before any cache state is touched.
- A set of three blocks in rc_pipe passed 4.4 million states without
  finishing in five minutes, so parking is reached only with one MSHR.
- The output stage and the head bypass are not modelled.
- rc_pipe picks the replay candidate of a port in the same clock. The RTL
  registers it and masks the entry granted in that clock, which delays a
  replay by one clock and changes no outcome. With one bank, the per-bank
  candidates of the RTL are one candidate per port, as in the model.

Findings
--------

We ran rc_pipe with single rules changed, on copies in the build folder. Each
counterexample below is a case that the pdl_rc unit testbench must cover.

- An MSHR that takes merges until it is freed, instead of until its refill
  arrives, breaks "waiting entries point at a busy MSHR" in 7 clocks. Port 0
  misses on A, port 1 misses on B, both ports ask for A again, and the refills
  of A and B arrive in consecutive clocks. A lookup of A merges after the
  delivery scan has passed its port, and the MSHR is freed under it.
  Test: a miss on X, then lookups of X from two ports in every clock from two
  clocks before the refill of X to four clocks after its MSHR is freed. Every
  response carries X and nothing hangs.
- Without the retry on a pending way whose MSHR is closed, "one line per
  block" breaks in 6 clocks. A lookup of A between the refill arrival and the
  install finds no open MSHR and allocates a second way for A.
  Test: the same stimulus with hits from another port in every clock, so that
  the install is pushed back to the refill age limit. Responses carry X.
- If a parked entry is woken only by its own retry flag, and not by a free
  MSHR in its bank, the liveness check finds a deadlock (one MSHR, 15 clocks).
  Test: every MSHR of a bank busy with slow refills, a ninth miss to that bank
  from another port, then the refills. The parked request completes in order.
- Removing the tag bypass finds no error (run on the revision of rc_pipe that
  still had the bypass), which is why the RTL has none.
  Test: back-to-back lookups of X to one set from two ports, the first a miss.
  Both responses carry X.

Engineering notes
-----------------

- The ready of a port depends on its request in the same clock (check,
  bank choice, grant), so the path from rd_req_valid_i and rd_req_i to
  rd_req_ready_o is combinational and kept short. The check of both plane
  cases runs alongside the slot-state and watermark lookups. The bank arbiter
  works on one-hot vectors: a registered mask marks the sources after the last
  winner, and two priority picks (heads, all sources) run in parallel over it.
  The ready is the grant ORed with the cases settled before the grant.
- The replay candidate search leaves out the entry on offer, and the grant
  only decides afterwards whether that entry still competes on age, so the
  grant does not pass through the search.
- The count of accepted requests goes through a register before the counter
  adder, which is why the counters lag their events by one clock.
- The set index is a 16-bit fold of slot, plane and coordinates multiplied by
  an odd constant, and its top bits are scaled by the set count with a
  constant multiply and shift. It is computed per port before the crossbar, in
  parallel with arbitration, and kept in the reorder entry for replays.
- The bank of a block is (x + (y << (log2(banks) / 2))) modulo the bank count,
  so horizontal and vertical neighbours use different banks.
- The delivery register is reloaded in the clock its scan finishes, so a
  bank can deliver one refill per clock when each has one waiting entry.
- A refill is loaded into the delivery register at the earliest one clock
  after it arrives. A merge decided at L2 in the arrival clock reaches its
  reorder entry two clocks later, which is the first clock the scan can look
  for it. Loading a refill in its arrival clock would free the MSHR under that
  entry (finding DR5 of the design review), so the refill queue must never be
  bypassed.
- The walk of a slot reads every set of every bank, one set per clock when
  no port wants the slot and one every other clock under full load.
- An invalidation walk starts on the rising edge of inval_valid_i, and
  inval_done_o is a one-clock pulse after the last bank finishes.
