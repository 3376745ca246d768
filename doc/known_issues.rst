Known issues
============

This list holds every failing test, missed figure, unbuilt feature and known
weakness of the design as it stands. CI does not fail on the tests marked
``known`` in the test lists. Each entry gives its reason.

Missed figures
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Figure
     - Best measured
     - Reason
   * - Cache lookups per clock at a 50% miss rate (2 small, 4 large)
     - 1.86 small, 3.75 large (``make -C dv/unit/rc test``, test ``lookup_rate``)
     - Two designs were measured (1.76 and 3.51 first, then the install buffer). The limit is now the 8 MSHRs per lookup bank against a refill of about 11 clocks, plus lookups that find every MSHR busy and are parked.
   * - Cache lookups per clock with all hits to random blocks (2 small, 4 large)
     - 1.981 small, 3.946 large (``make -C dv/unit/rc test``, test ``lookup_rate_hits.random``)
     - Each port retires in order from 32 reorder entries, so a run of requests to one lookup bank fills the buffers and leaves the other banks without work for a few clocks. With requests spread over the banks in turn, as motion-compensation windows are fetched, the rate is 2.000 and 4.000 (``lookup_rate_hits``).
   * - Write port, one beat per clock
     - 1.000 small and 0.908 large with noisy testsrc2, 0.906 small and 0.731 large with full-range blocks (``make test``, test ``wr_rate``)
     - Each bank takes one word per clock and a picture writes into one bank at a time, so content of more than 128 bits per block (10-bit noise, full-range blocks) cannot go faster. These are the rates the banks allow for that content, and the test holds the port to them.
   * - Unbounded progress proof for pdl_rc
     - progress checked in simulation only (``make -C formal rc-sim``, seed 7101: longest wait 33 of 40 clocks)
     - Order and the in-flight limit are proved unbounded by k-induction (``make formal``). The progress proof (abc pdr, ``make -C formal rc-open``) was stopped undecided at frame 12 after 6 minutes with the order helpers assumed, and an earlier run without them at frame 24 after 35 minutes.
   * - Read bound of pdl_bsch
     - 18 clocks at most in simulation (``make -C formal bsch-sim``, seed 7201)
     - A read has no age, so reads of a bank are bounded only while the writes to that bank leave it clocks. The formal read bound, under a write rate of one word in two clocks, is undecided (``make -C formal bsch-open``, abc pdr stopped at frame 14 after 16 minutes).

Failing tests
-------------

None of the listed tests fails.

Mutants
-------

All eight units are listed in ``mutants/ci_units``, and ``make mutants`` runs
the 30 rows of the table. In the last run 26 rows were killed, M05 and M12
survived and are waived as equivalent, each with its argument in
``mutants/waived``, and M01 and M03 are gone.

* M01 and M03 (pdl_cmp) name lines of the compressor's busy report to the
  packer, which was removed because the compressor discards a beat of a
  released slot in the next clock and the release never waited on the report.
* M05 (pdl_pack) and M12 (pdl_bsch) stay waived by argument. eqy could not
  prove them: it proves one partition at a time with every matched net free,
  and both mutants are hidden only by an invariant that holds from reset. A
  small model of M05 failed at its first step, and on the whole packer eqy
  made 14,917 partitions and was stopped.

Weaknesses
----------

* pdl_bsch: a read has no age limit. While the writes of its bank stay urgent
  (old, commit waiting, or a drain mark reached) the read waits, so a read is
  bounded only once the writes to its bank stop.
* pdl_bsch: a bank whose head read loses its return lane does not issue a
  later read of its queue for another lane. It issues a write in that clock
  when it has one.
* pdl_bsch: the wake threshold counts D = 16 words of run-ahead, while the
  scheduler's staging queue and write pool can hold up to 20 words for one
  bank on top of the packer's output queue. A wake can then be late by the
  time those extra words take, which stalls the writer and counts a late wake.
  No data is lost.
* pdl_loc: each lane is in order, so a table miss at its head holds back later
  hits, and a lane issues one word read per clock, so two-word blocks run at
  half a block per clock per lane.
* pdl_pwr: an unused bank taken ahead is powered down for one slot at a time.
* pdl_pwr: on both builds the chain-bound part of the configuration check is
  reached only by a geometry beyond the build, which also sets GEOM_ERR, so no
  test shows it alone. The register bench checks when that part clears. No test holds four pictures at the chain bound with a
  long wake latency.
* pdl_bsch: no test makes a write reach the write pool with its staged age
  already at the limit, so that arm of the pool's age update is not covered.
* pdl_pwr: the arm where a release waits for its banks to go idle is not taken
  at the top level, because pdl_regs starts the power step only after the
  cache invalidation walk, when the bank queues have drained.
* While the packer waits for a late bank or an empty pool, a beat stays in the
  compressor for the whole wait (about 4,000 clocks in
  ``wr_stalled_beat_reused_slot``), longer than the six clocks in which a beat
  normally reaches the packer.
* pdl_bsch does not elaborate with one write context, because the write pool
  casts the context to a zero-width index. The formal harness uses two
  contexts.
* The bank scheduler's simulation run does not catch a test bug that stops old
  write-pool entries from being urgent, because its traffic does not keep one
  bank reading for long enough. The bounded formal check needs 23 steps and was
  stopped at step 17.
* pdl_rc: the path from ``rd_req_valid_i`` and ``rd_req_i`` to
  ``rd_req_ready_o`` is combinational (check, bank choice and grant), as the
  rule "ready only in the clock the bank grants" needs. It uses the input and
  output delay budgets of the block's ports, 600 ps each, and meets them
  before placement with the margin given in the synthesis notes.
* No test checks the one-clock lag of the counters or an event in the clock
  before a clear. The register unit test reads counters only after its
  increments stop, and the top-level tests compare counters after traffic
  drains (``life_counters`` clears in mid-traffic and passes on both builds).
* The register bench's settling checks connect pdl_pwr to pdl_regs by port
  name, so they do not cover the wiring between the two in pdl_rfc.
* ``wr_commit_rowstart`` starts a row right after its own commit, so a context
  holds at most one unreported commit. A row start for an older row while two
  commits of the context are unreported is not reached at the top level.
* ``wr_commit_bound`` holds the write port in only 32 of 23,116 clocks on the
  small build (8,122 of 47,754 on the large), so the busy bank's writes fill
  the scheduler's write pool only briefly.
* ``wr_age_wake`` covers a late wake of a picture's first bank, not of a later
  bank of its chain.
* On the reduced build ``pdl_rfc_layout``, ``wr_age_reads`` (seed 1116) fails
  its own stimulus check, because one lookup bank cannot keep a bank busy in
  90% of the clocks. ``rd_dr16``, ``life_dr3`` and ``life_errors`` write with
  contexts 2 and 3, which the two-context build does not have. None of these
  runs is in a CI list; the six tests of ``dv/gate/tests.list`` pass on that
  build's RTL and netlist.
* CI time on a 2-core machine has not been measured. At the 152 CPU-minutes
  of the last ``.ci/run`` it would need about 80 minutes, inside the two-hour
  limit, if the stages keep both cores busy.
* CI time: the mutant rows whose fault changes the declarations of the
  top-level model (M09 and M11) miss the compiler cache and rebuild the whole
  small model, about 11 CPU-minutes each.
* ``dv/scripts/run_times.tsv`` holds the run times of the small build's tests
  only. The large build's tests are started by clock budget until ``make -f
  dv/tb.mk top-times`` is run after a full ``make test``.
* A packer output queue of 3 words passes the lint, elaboration checks and RTL
  tests of the reduced build but has not been synthesized. The reduced build
  uses 4.
* The message model of the cache does not change the cache enable bit, and
  the cycle model has no invalidation walk, release or enable change. The
  formal harnesses are not part of ``make lint``.
* The testbench's wake-stall monitor counts a stall when a bank acknowledges
  while the write port has been held for 16 clocks or more.
  CNT_LATE_WAKES and IRQ_STATUS.LATE_WAKE are the exact checks.
* At full size the target-2 trace covers a band of four CTU rows, and the
  reference pictures are written only down to the last row that the band's
  windows reach. Which requests were hits is inferred from the traffic, since
  the ports do not show it.

Not built yet
-------------

* ``make pnr`` as a whole has not been run since the cache data was split
  into rows of macros (DR29). Its unit layouts pass, but the reduced build has
  not been synthesized again, nor its gate-level checks run.
* The lookup bank at the large build's sizes (``syn/pnr.sh rc_bank``, first
  run, on the RTL before DR29) misses setup on 16 grant outputs in clock tree
  synthesis, by up to 248.3 ps after repair. These paths run from input to
  output, and the unit constraints give them more delay at both ends than they
  see in the block. Its routed figures are not in, and no second run has been
  made.
* Neither build can go through the layout flow whole, nor can the reduced
  build ``pdl_rfc_layout``. At the smallest configuration its units accept,
  it synthesizes to 225,011 cells (``syn/synth.sh layout``) against the
  40,000 aimed for, after a first configuration of 364,503 cells, so it has
  not been laid out, nor have pdl_bsch (``syn/config_bsch.mk``, not run),
  pdl_rc, pdl_pack, pdl_dcmp, pdl_loc_awc and pdl_regs.
* Neither full build has been placed, so the synthesis margins have no wire
  delay. The least is the read port's ready, +360.8 ps in the large build
  (``make synth-large``), which goes through a lookup bank's arbiter and back
  within the 600 ps port budgets.
