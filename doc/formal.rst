Formal verification
===================

We prove with SymbiYosys at small sizes what simulation misses most easily:
ordering, nothing lost or duplicated, and progress within a bound. Yosys reads
the RTL with ``read_slang`` and ``-D SYNTHESIS``, so the design's own
assertions are left out, and every property is a clocked assertion of one
expression over helper state in a harness. The read cache and bank scheduler
harnesses also run in Verilator with random stimulus, where the same
properties are checked as concurrent SVA and the environment rules are checked
as assertions, so stimulus that breaks them fails the run. The power manager
harness has no simulation run of its own, but the design's own assertions on
the gating rule and the handshake run in every top-level test.

``make formal`` runs ``make -C formal all``, which holds the proofs that decide
in a few minutes and the simulation runs. It fails on a failed, undecided or
crashed proof, and on a proof that reaches its time limit. The proofs that have
not decided are kept in ``make -C formal open`` and are listed with their status
below. A proof by k-induction states the depth of its induction, and a bounded
proof states its depth.

Some proofs assume helper invariants that another task proves (``chformal
-assert2assume`` in the ``.sby`` file). This is sound because the helper is
proved under the same or a weaker environment, and the table names the task
that proves it.

Results
-------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Target (task)
     - Engine
     - Depth
     - Result
   * - pdl_pwr
     - gating rule and chain ownership
     - ``pwr-prove``
     - abc pdr
     - unbounded
     - proved
   * - pdl_rc
     - ``p_port_limit`` with ``h_in_flight``, ``h_rob_count``, ``h_out_room``
     - ``rc-prove_limit``
     - smtbmc yices
     - k-induction, depth 8
     - proved
   * - pdl_rc
     - all three properties, without the helpers
     - ``rc-bmc``
     - abc bmc3
     - bounded, 16 steps
     - no counterexample
   * - pdl_rc
     - ``p_rsp_in_order`` and ``p_port_limit`` with every helper
     - ``rc-prove_order``
     - smtbmc yices
     - k-induction, depth 4
     - proved
   * - pdl_rc
     - ``p_progress``, assuming every other rc property and helper
     - ``rc-prove_progress`` (open)
     - abc pdr
     - unbounded
     - undecided: stopped by hand at frame 12 after 6 minutes; an earlier run without the helpers stopped at frame 24 after 35 minutes
   * - pdl_bsch
     - ``h_pool``
     - ``bsch-safe_pool``
     - smtbmc yices
     - k-induction, depth 2
     - proved
   * - pdl_bsch
     - ``p_wr_once``, ``p_wr_place``, ``h_wr``
     - ``bsch-safe_wr``, assuming ``h_pool``
     - smtbmc yices
     - k-induction, depth 2
     - proved
   * - pdl_bsch
     - ``p_rd_once``, ``p_rd_place``, ``p_rsp_time``, ``p_rsp_word``, ``p_rsp_due``, ``h_rd``
     - ``bsch-safe_rd``, assuming ``h_pool``
     - smtbmc yices
     - k-induction, depth 2
     - proved
   * - pdl_bsch
     - ``p_wr_bound`` with ``h_rank_wr``
     - ``bsch-bound_wr``, assuming ``h_pool``, ``h_wr``, ``p_wr_once`` and ``p_wr_place``
     - smtbmc yices
     - k-induction, depth 2
     - proved
   * - pdl_bsch
     - ``p_rd_bound``
     - ``bsch-bound_rd``, assuming ``h_pool``, ``h_rd``, ``p_rd_once``, ``p_rd_place`` and the ``p_rsp_`` properties
     - smtbmc yices
     - k-induction, depth 26
     - proved

``make formal`` took 6 minutes 44 seconds of wall time and 9.9 CPU-minutes,
with two proofs at a time, on a machine with 8 cores whose load average fell
from 24 to 11 during the run because of other jobs. The longest task was
``pwr-prove`` (6 minutes). That run predates the last three changes to the
bank scheduler (the low-priority read lanes, the shared reductions of the
write pool, and the read ages and turns). We ran the scheduler's part again on
the current RTL with ``make -C formal -j 2 bsch``, which took 5 minutes 48
seconds of wall time on a machine whose load average was about 20 from other
jobs, and every proof, cover step and simulation figure of the scheduler below
is from that rerun. The power manager, the read cache and their harnesses
have not changed since the full run.

.. list-table::
   :header-rows: 1

   * - Task
     - Wall time
   * - ``pwr-prove``, ``pwr-cover``
     - 5 min 56 s, 19 s
   * - ``rc-prove_limit``, ``rc-prove_order``, ``rc-bmc``, ``rc-cover``
     - 10 s, 1 min 44 s, 1 min 48 s, 19 s
   * - ``bsch-safe_pool``, ``bsch-safe_wr``, ``bsch-safe_rd``
     - 2 min 56 s, 24 s, 16 s (rerun)
   * - ``bsch-bound_wr``, ``bsch-bound_rd``, ``bsch-cover``
     - 2 min 13 s, 3 min 7 s, 17 s (rerun)
   * - ``rc-sim``, ``bsch-sim``, ``bsch-sim-one`` (Verilator build)
     - 28 s; about 30 s each (rerun); a few seconds to run

Power manager
-------------

The harness ``pdl_pwr_formal`` instantiates pdl_pwr with four banks of eight
pages, one context and two live slots (``SlotCount``). The geometry is fixed at
one table page and a chain bound of 33 pages, so one chain can take every
bank. WAKE_LATENCY and FILL_RATE are zero, which gives the smallest threshold.

The environment is free within these rules:

- An acknowledge moves only towards the request of the clock before, after
  any delay.
- ALLOC names a live slot that is neither ALLOCATED nor RELEASING. The
  harness's picture table moves an ALLOCATED slot to RELEASING at a free
  choice, and RELEASE names a RELEASING slot while no other release runs.
- Page takes name a live slot. Completion and the idle flags of the banks
  are free.
- Reset is asserted in the first clock only, with no command in it.

The harness marks a bank as used once a take response names it, or once it is
the first bank of a slot. The properties are:

- ``p_gating_rule`` and ``p_gating_pages_taken``: a power request falls only
  for a bank that was idle, outside every live chain (up to the current
  index of an ALLOCATED slot) and holding no pages of an ALLOCATED slot, in
  the clock before;
- ``p_used_in_live_chain``: a used bank of an ALLOCATED slot is in a live
  chain;
- ``p_rsp_from_chain``: a take response that is not cancelled names the
  current chain index of its slot and the bank at that index;
- ``p_req_falls_after_ack`` and ``p_req_rises_with_ack_low``: the four-phase
  handshake;
- ``p_one_chain_per_bank``, ``p_taken_from_pool`` and ``p_returned_when_off``:
  a bank is in at most one chain, its request rises only while it is in no
  chain, and it leaves a chain with its request and acknowledge both low;
- ``p_rsp_after_req``: no take response without a take waiting.

``pwr-prove`` proves them all unbounded with abc pdr. Cover statements reach a
late wake (step 5), the end of a release (step 7), a used bank powered down
(step 11), a page from the second bank of a chain (step 14) and a bank taken
ahead and powered down unused (step 17), in a rerun of ``pwr-cover`` on the
current RTL. The proof leaves out more than two slots, more than one context
and the build sizes.

Read cache
----------

The harness ``pdl_rc_formal`` instantiates pdl_rc with the configuration
below, the smallest at which two requests meet on one set and on one MSHR.
Parameters that the RTL does not let us shrink keep their build values.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Harness
     - Note
   * - Read ports
     - 2
     -
   * - Lookup banks
     - 1
     - the per-port write arbiter over several banks is not in the proof
   * - Sets per lookup bank
     - 2
     -
   * - Ways
     - 4
     - pdl_rc_bank supports four ways only
   * - MSHRs per lookup bank
     - 2
     - MSHR ids stay 3 bits wide, as in the package
   * - Reorder buffer per port
     - 2
     -
   * - Output queue, bank write queues, install buffer
     - 4 each
     - fixed in the RTL
   * - Samples per line
     - 16 x 10 bits
     - only the tag bits of sample 0 are observed

The environment is free within these rules:

- Slot 0 is ALLOCATED with every CTU row committed, and there is no
  invalidation, so no request is held or answered with an error.
- A request reads luma block (x, 0) of slot 0, with x a free 3-bit tag. Five of
  the eight blocks map to one set, so evictions are reached.
- A request is held until it is accepted. A response is taken at the latest
  two clocks after it is first offered, and a miss likewise.
- A refill answers an open miss of its lane at the latest four clocks after the
  miss handshake, one refill per clock, and carries the tag of the missed block
  in sample 0.
- The cache enable can change in any clock.
- Reset is asserted in the first clock only.

Per port, the harness keeps the tags of the accepted and unanswered requests in
acceptance order. Their count is the accepted requests minus the responses. The
properties are:

- ``p_rsp_in_order``: a response comes only while the count is not zero, is not
  an error, and carries the tag of the oldest unanswered request. Together
  with progress this gives exactly-once, in-order responses.
- ``p_port_limit``: the count never passes the reorder depth, and no request is
  accepted that would make it pass.
- ``p_progress``: while a port has requests in flight, its oldest request is
  answered within 40 clocks of becoming the oldest.

The limit is proved by k-induction with three helper invariants: the shadow
count equals the port's in-flight count (reorder entries, the move stage and
the output queue), the reorder count is at most its depth, and the output queue
and move stage never hold more than the queue depth.

For the order we wrote helper invariants that tie every copy of a block's data
to the key it is held for, and every reorder entry in the Issued state to
exactly one token in the lookup pipeline (L1 to L4) or in the bank write queue
of its port:

- reorder pointers, counts and free entries (``h_rob_tail``, ``h_rob_entries``);
- entry tokens, pipeline keys and the bank credits per port
  (``h_order_port``), which also carries the shadow order through the output
  queue, the move stage and the reorder window;
- cache lines against their tags, and tags read one clock earlier against the
  tags of valid ways (``h_order_lines``, ``h_order_tags``);
- MSHRs against the locator model, the miss and refill queues, the delivery
  register and the pending way they will fill (``h_order_mshr``);
- install buffer entries against the tags of their ways (``h_order_inst``).

Every helper holds in the 200,000-clock simulation run, and with them
``p_rsp_in_order`` is proved unbounded by k-induction of depth 4. In an
earlier run without the helpers, abc pdr was undecided on the order after 29
minutes (stopped at frame 11), and k-induction of depth 12 without them failed
the induction step. Together with the limit and with progress, the order gives
exactly-once, in-order responses. Progress itself is not proved (see below).

Cover statements reach a park (step 8), a retry (step 7) and a clock in which
both ports answer with two requests in flight (step 12).

``make -C formal rc-sim`` builds the harness with ``tb_pdl_rc_formal`` and runs
200,000 clocks at seed 7101. Every port offers random tags, responses and misses
are taken at random within the rules above, refills come back in random order,
the cache enable toggles, and reset is applied in mid-traffic every 40,000
clocks. A watchdog fails the run when a port with requests in flight sees no
response for 2,000 clocks. In that run the oldest request of a port waited 33
clocks at most, against the bound of 40.

We checked that the properties can fail by running two deliberate test bugs on
copies in the build folder, never in the product:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - The reorder RAM is read at the entry after the head
     - ``p_rsp_in_order`` at step 14 (``bmc`` with the helpers removed), ``h_order_port`` at step 13 (``bmc`` with them), and ``prove_order`` no longer closes; ``a_rsp_in_order`` in simulation in an earlier run
   * - The progress bound is cut to 4 clocks
     - ``p_progress`` at step 8 (bmc3), in an earlier run on the harness without the order helpers

Until the progress proof decides, progress is checked only in simulation,
because a wait of 40 clocks is beyond the bmc depth. The proof leaves out the
invalidation walk, release of a slot, watermark holds, error responses, reset
in mid-traffic (simulation only), more than one lookup bank, and the build
sizes.

Bank scheduler
--------------

The harness ``pdl_bsch_formal`` instantiates pdl_bsch through its parameters:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Harness
     - Note
   * - Banks
     - 2
     -
   * - Read lanes
     - 2 (one lookup bank)
     -
   * - Contexts
     - 2
     - 1 in the one-context simulation run
   * - StageDepth
     - 4
     -
   * - PoolDepth
     - 8
     - at least the bank drain mark of 6
   * - AgeLimit
     - 8 clocks
     - 2 in the one-context simulation run
   * - RdAgeLimit
     - 4 clocks
     -
   * - DrainMark, LowMark
     - 6, 2
     - the build values
   * - Read queue per bank
     - 2
     -
   * - Address, tag and data bits
     - 2 low bits free, a mark bit, the rest zero
     - only 2 data bits are followed

The environment follows these rules:

- Requests are held until taken, and writes name a context of the build.
- A bank is on before anything for it is offered, and it stays on while a
  request for it is offered or it is not idle, as the power manager
  guarantees.
- At most one write and one read after reset carry the mark bit (the top
  address bit). A marked read also has the top tag bit set, and no other read
  has it. The solver chooses which write and which read are marked, so every
  accepted request is covered.
- ``commit_pending_i``, the bank read data and all other traffic are free.
- Reset is asserted in the first clock only.

The properties follow the marked write and the marked read:

- ``p_wr_once`` and ``p_wr_place``: the marked write reaches a bank port
  exactly once, at its own bank and address with its own data, and only after
  it was accepted.
- ``p_wr_bound``: it is on its bank port at most 2 x StageDepth + AgeLimit +
  2 x PoolDepth + 2 clocks after the clock it was accepted, which is 34 clocks
  in the harness and 106 clocks at the build values (StageDepth 4, PoolDepth
  16, AgeLimit 64). This is the bound given in Microarchitecture notes, Bank
  scheduler, Bounds.
- ``p_rd_once`` and ``p_rd_place``: the marked read reaches a bank port exactly
  once, at its own bank and address.
- ``p_rsp_time``, ``p_rsp_word`` and ``p_rsp_due``: its response comes exactly
  once, on its own lane, 4 clocks after the bank access, with its own tag and
  the word the bank returned 2 clocks after the access.
- ``p_rd_bound``: the marked read is on its bank port at most RdAgeLimit +
  (2 x read lanes + RdQueueDepth) x (banks + 1) + 2 clocks after it was
  accepted, whatever the writes do, which is 24 clocks in the harness. This
  is the read bound T_read of the interface specification.

The read bound is proved by k-induction of depth 26, two steps more than the
bound, so the induction step only has to show that no marked read waits
longer than the bound from any state the helper invariants allow. We needed
two attempts. The first, with the helpers of the safety proofs only, failed
the induction step with a state that cannot be reached: a bank that is off
with reads queued for it, which held the marked read's lane skid until the
bank came on. The helper that a bank with reads or writes in the scheduler
stays on (``h_rd``) closed it. Before the read ages, the same property under
a write rate rule had stayed undecided in abc pdr (frame 14 after 16
minutes, on an earlier revision).

The write bound is proved with a progress measure (``h_rank_wr``). While the
marked write is in the staging queue, its wait plus twice its offset from the
head, plus two while the pool is full, is at most 2 x StageDepth + 1, because
the queue moves one word a clock while the pool has room and a full pool, all
of it urgent, issues at least one word in two clocks. Once it is in the pool,
its wait plus twice the number of valid entries that arrived before it, plus
one while its bank has a read turn, is at most AgeLimit + 2 x StageDepth + 2 x
PoolDepth - 1, because once it is old an entry ahead of it or the write itself
is issued in every clock in which its bank has no turn, and a bank never has
turns in two clocks in a row. The measure also needs every bank that holds a
write to stay on.

The helper invariants (``h_pool``, ``h_wr``, ``h_rd``) give the staging queue,
pool, read queue and skid pointers against their counts and valid bits, the
read age pointers and valid bits against the read queue's, the pool's arrival
order (irreflexive, total and transitive over valid entries, with older
entries never younger in age), the per-bank counts and drain flags, the older
read of a full lane skid at its head, at most one turn per lane, and the one
place where each marked request is held with its bank, address, data, lane,
tag and age.

``make -C formal bsch-sim`` builds the harness with ``tb_pdl_bsch_formal`` and
runs 200,000 clocks at seed 7201 with four banks, so the read bound there is
36 clocks. Reset is applied every 1,000 clocks, which gives 200
runs with one marked write and one marked read each. Write and read traffic,
bank power, commit requests and read data are random within the rules above,
with up to two writes a clock, and one traffic mode sends nearly all writes
and reads to bank 0. The helper invariants and the progress measure are
checked there as well. The run ends with 200 marked writes and 200 marked
reads completed, and the longest waits for the bank port were 23 clocks for a
write (bound 34) and 13 clocks for a read (bound 36).

``make -C formal bsch-sim-one`` builds the same testbench with one write
context, which gives the write pool a zero-width context index, and an age
limit of 2, and runs 100,000 clocks at seed 7202. It fails unless a staged
word reaches the pool with its age already at the limit. In the last run
41,837 words did, every assertion held, and the longest waits were 23 clocks
for a write and 15 for a read. Both simulation runs are part of
``make formal``.

Cover statements reach a marked read on its bank port after waiting more
than RdAgeLimit clocks (step 9), a bank and the pool both at their drain marks
(step 10), a marked read answered after waiting more than 4 clocks for its
bank (step 12), and a marked write on its bank port after waiting more than 8
clocks (step 13).

We checked that the properties can fail with deliberate test bugs, each
applied to a copy of the RTL in the build folder, never in the product. The
first two ran as bounded checks (smtbmc yices) without the helper invariants:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - The pool keeps an entry valid after issuing it (pdl_bsch_pool)
     - ``p_wr_once`` at step 7
   * - The return lane takes the tag of the stage before (pdl_bsch_ret)
     - ``p_rsp_time`` and ``p_rsp_word`` at step 10
   * - Old pool entries are not urgent (pdl_bsch_pool)
     - not caught on the harness and RTL of the full run, and not run again since: the simulation run saw a longest write wait of 21 clocks against the bound of 22, and a bounded formal check (abc bmc3), which needs 23 steps, reached step 17 and did not finish within 8 minutes. In an earlier run with 8 banks, before the latest scheduler change, ``a_wr_bound`` fired in simulation about 12,200 clocks in.

These deliberate test bugs were run before the read ages and turns and have
not been run again since.

The write bound does not cover a bank that is off while its write waits, which
the environment rules out. The proof leaves out reset in mid-traffic
(simulation only), more than one lookup bank, and the build sizes.
