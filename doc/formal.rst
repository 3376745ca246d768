Formal verification
===================

We prove with SymbiYosys at small sizes what simulation misses most easily:
ordering, nothing lost or duplicated, and progress within a bound. Yosys reads
the RTL with ``read_slang`` and ``-D SYNTHESIS``, so the design's own
assertions are left out, and every property is a clocked assertion of one
expression over helper state in a harness. The read cache, bank scheduler and
motion-compensation engine harnesses also run in Verilator with random
stimulus, where the same properties are checked as concurrent SVA and the
environment rules are checked as assertions, so stimulus that breaks them
fails the run. The power manager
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
   * - pdl_mc
     - ``p_port_room``, ``p_rsp_taken``, ``p_consumed``, ``p_bi_paired`` with ``h_port``
     - ``mc-prove_port``
     - smtbmc yices
     - k-induction, depth 3
     - proved
   * - pdl_mc
     - ``p_last_once``, ``p_order_id`` with ``h_order``
     - ``mc-prove_order``
     - smtbmc yices
     - k-induction, depth 3
     - proved
   * - pdl_mc
     - every property and helper but progress
     - ``mc-bmc``
     - abc bmc3
     - bounded, 20 steps
     - no counterexample; no legal command reaches the output within 20 steps
   * - pdl_mc
     - as ``mc-bmc``
     - ``mc-bmc_deep`` (open)
     - abc bmc3
     - bounded, 36 steps
     - no counterexample, in 13 minutes
   * - pdl_mc
     - ``p_progress`` (8 x 8 picture), assuming the proved mc properties and helpers
     - ``mc-progress`` (open)
     - abc pdr
     - unbounded
     - undecided: stopped by its 20-minute limit at frame 20
   * - pdl_mc
     - ``p_progress``, as above
     - ``mc-progress_kind`` (open)
     - smtbmc yices
     - k-induction, depth 12
     - undecided: base case passed 12 steps, the induction step stopped by its 20-minute limit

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
The engine's tasks were added after the full run and were timed alone, each
with ``make -C formal mc-<task>`` and at most one other job of ours beside it,
on the same machine with a load average of 12 to 17 from other jobs.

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
   * - ``mc-bmc``, ``mc-cover``, ``mc-prove_order``, ``mc-prove_port``
     - 3 min 23 s, 2 min 32 s, 48 s, 40 s (each alone, not in a full run)
   * - ``mc-sim`` (two Verilator builds)
     - 4 min 52 s at one job, each run a few seconds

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

Motion-compensation engine
--------------------------

The harness ``pdl_mc_formal`` instantiates the whole of pdl_mc, registers
included, with its own configuration:

.. list-table::
   :header-rows: 1

   * - Field of ``pdl_mc_cfg_t``
     - Harness
     - Note
   * - ``NumPorts``
     - 2
     - as in ``pdl_mc_dual``, one port per pipe
   * - ``SampleW``
     - 8
     -
   * - ``MaxWidth``, ``MaxHeight``
     - 64
     - 8 in the progress task and in the second simulation run
   * - ``PortFifoDepth``
     - 4
     - below the specification's minimum of 32, so the answer credits and not the limit of 32 requests in flight bound each port
   * - ``OutFifoDepth``
     - 8
     - the smallest the RTL accepts
   * - ``OrderDepth``
     - 2
     - the smallest the RTL accepts
   * - ``JobDepth``
     - 3
     - one command per job queue

The band's row buffers, the filter's history and the queues inside the
units keep their fixed sizes. Nothing is cut from the design. No property
reads a sample, a weight, an offset or an error flag, so that logic lies
outside the cone of every property, and we leave it to the tools to drop.

The environment is free within these rules:

- Commands are free, legal and illegal, with any id, position, size, vector,
  weight and slot. The harness does not hold a refused command stable,
  because the engine reads a command only in the clock it is accepted.
- APB transfers are free, with a setup and an access phase each, so the
  solver can enable and disable the engine and write any picture size from
  8 x 8 to 64 x 64 while it is idle, as the registers allow.
- Each port model counts its accepted and unanswered requests and answers
  only while that count is not zero, with a free error flag. Answers are in
  request order by construction, because no data is checked.
- Request handshakes, answers and output handshakes are free in time, except
  in the progress task (``MC_TIMED``). There a request is taken at the
  latest 2 clocks after it is first offered, the oldest request of a port is
  answered at the latest 3 clocks after it became the oldest, and a beat is
  taken at the latest 2 clocks after it is first offered.
- Reset is asserted in the first clock only.

The harness keeps the accepted and unfinished commands in acceptance order
with their id, size and legality. Legality is computed in the harness from
the rules of the interface specification, section "Commands", with the
picture size of the registers in the clock of acceptance. It also keeps the
position of the next beat of the oldest command, as the specification's
section "Output" orders the beats. The properties are:

- ``p_last_once``: a beat is taken only while a command is unfinished, and the
  oldest one is finished by its last beat. With progress this gives exactly
  one last beat per accepted command.
- ``p_order_id``: every beat carries the id of the oldest unfinished command.
- ``p_order``: every beat is the next beat of the oldest command, with its
  plane, row, column, count and ``last``, and an illegal command has exactly
  one beat with count 0 and ``last`` set. This checks that beats leave in
  command order and that the beats of a command are contiguous.
- ``p_port_room``: on each port, the requests in flight (accepted less
  answered) never exceed the free entries of the answer queue
  (PortFifoDepth less the answers held in the RAM, the read under way and
  the two prefetch registers).
- ``p_rsp_taken``: every answer the port model gives is taken.
- ``p_consumed``: per pipe, the answers taken less the blocks the band has
  taken equal the answers held in the answer queue, so no answer is lost
  between the port and the band.
- ``p_drained``: while no command is unfinished, every port has no request
  queued or in flight and its answer queue is empty, so every block answered
  for a command was consumed by the band before its last beat left.
- ``p_bi_paired`` and ``p_lockstep``: a bi-predicted prediction is taken at
  the weighting unit on both pipes in the same clock or on neither, and the
  two carry the same plane, row, column, count, ``last``, ``pu_last`` and
  PU size.
- ``p_progress`` (``MC_TIMED`` only): the oldest unfinished command is
  finished within 128 clocks of becoming the oldest, on an 8 x 8 picture.

Every property is written over harness state and signals of the engine's
own units, and every one also runs as a concurrent assertion in the
simulation run below. The RTL adds one unit invariant for the in-flight
limit (``a_in_flight_room`` in pdl_mc_fetch_port), which runs in every
engine test.

The in-flight limit and the answer path are proved by k-induction of depth 3
(``mc-prove_port``) with one helper per port (``h_port``): the port model's
count equals the port's in-flight count, the port's credits, queued requests,
requests in flight and held answers add up to PortFifoDepth, the prefetch
registers and the read under way hold at most two answers, the request queue
holds at most two requests, and nothing is in flight in the first clock after
reset. ``p_bi_paired`` holds by construction of the weighting unit's ready
terms and is proved in the same task.

The order of the ids and the end of each command are proved by k-induction of
depth 3 (``mc-prove_order``) with one helper (``h_order``). It ties the shadow
commands, oldest first, to the order queue from its read pointer and then to
stages 3, 2 and 1 of the command unit, each with its id, and ties the
harness's legality to the order entry's source (no pipe for an illegal
command) and to the legality flag of each stage. It also requires the shadow
count to equal the unfinished count, and the order queue's pointers to agree
with its count. The proof therefore also shows that the command unit decides
legality as the specification says, for every command and for every picture
size up to 64 x 64.

``mc-bmc`` checks every property and helper but progress for 20 steps. The
cover statements (``mc-cover``, btormc) show how far that reaches: an illegal
command is answered with a second command unfinished at step 8, a port holds
PortFifoDepth requests in flight and both bands take a block in one clock at
step 15, and segments of a bi-predicted command are at both filters at step
19. A luma job needs eight window rows at its filter before its first
prediction, so by that reasoning, which no cover statement confirms, no legal
command reaches the weighting unit or the output within 20 steps. Within the
bound, ``p_order`` is therefore checked for illegal commands only, and
``p_lockstep`` and ``p_drained`` for no legal command. For legal commands,
these three are checked in simulation only.

Progress is not proved. The bound of 128 clocks on an 8 x 8 picture is the
longest wait seen in simulation (88 clocks) with a margin, not a derived
figure. We made two attempts, both with the proved properties and helpers
assumed. They are proved on the 64 x 64 configuration, where 8 x 8 is a
picture size the registers accept although not their reset value, and
without the time bounds, which only remove traces. The attempts were:

- ``mc-progress``, abc pdr, stopped by its 20-minute limit at frame 20, on
  an earlier revision of pdl_mc_band, before its last change;
- ``mc-progress_kind``, k-induction of depth 12, whose base case passed 12
  steps and whose induction step was stopped by its 20-minute limit.

A bounded check cannot decide the property either, because a wait of 128
clocks needs more than 128 steps. Progress is therefore checked in the
simulation run only, where it holds at both picture sizes.

``make -C formal mc-sim`` builds the harness with ``tb_pdl_mc_formal`` twice
and runs each build for 200,000 clocks: at the 64 x 64 configuration with
seed 7301 and a loose progress bound of 4,000 clocks, and at an 8 x 8 picture
with seed 7302 and the progress bound of 128 clocks. The testbench sends
legal commands of random size, position, vectors, weights and lists, and
one command in ten breaks one legality rule. Vectors reach up to the picture
size plus 16 samples, and one in eight anywhere in the 16-bit range. Ids
count up, so every beat is checked against its own command. Requests,
answers and output handshakes are random within the bounds of the progress
task, with one mode that waits out every bound. Answers carry random samples
and an error flag one time in 200. The picture size is written again about
every 3,000 clocks once the engine is idle, and reset is applied in
mid-traffic every 50,000 clocks. The design's own assertions run as well. A watchdog fails the run
after 20,000 clocks without a beat while a command is unfinished.

.. list-table::
   :header-rows: 1

   * - Run
     - Commands (illegal)
     - Bi-predicted
     - Picture writes, resets
     - Longest wait of the oldest command
   * - 64 x 64, seed 7301
     - 1,857 (184)
     - 477
     - 70, 4
     - 1,248 clocks (bound 4,000)
   * - 8 x 8, seed 7302
     - 6,192 (637)
     - 638
     - 70, 4
     - 88 clocks (bound 128)

Every property, helper and environment rule held in both runs. The two
builds take about 4 minutes each at one compile job, and each run a few
seconds.

We checked that the properties can fail with two deliberate test bugs, each
applied to a copy of the RTL in the build folder, never in the product, and
run with ``mc-bmc``:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - A push takes no answer credit while the credit count is odd (pdl_mc_fetch_port)
     - ``h_port`` at step 12, and ``p_port_room`` at step 16 with the helpers removed
   * - The order entry takes the id of stage 2 instead of stage 3 (pdl_mc_cmd)
     - ``h_order`` at step 8, and ``p_order`` at step 8 with the helpers removed

Open points:

- Progress is undecided (see above) and is checked in simulation only.
- Beyond 20 steps, ``p_order`` for legal commands, ``p_lockstep`` and
  ``p_drained`` are checked in simulation only. A longer bounded run,
  ``mc-bmc_deep`` (abc bmc3, in ``make -C formal open``), found no
  counterexample in 36 steps in 13 minutes, but no cover statement shows how
  far legal commands get within those steps.
- The harness has one port per pipe, so the walker's spread of blocks over
  several ports of a pipe, and the limit of 32 requests in flight, are not in
  the proofs. Both are in the engine's own tests.
- The proofs leave out the sample values, weights, error flags and
  statuses, reset in mid-traffic (simulation only), 10-bit content, and the
  build sizes.
