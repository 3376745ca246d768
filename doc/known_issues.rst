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
   * - Engine area, at most 40,000 um2 small and 45,000 um2 large
     - small: 43,752 um2 with its 92 register files, 34,406 um2 of standard cells, 289,364 cells (``make synth-mc``, second design); large: 50,367 um2 with its register files, 38,263 um2 of standard cells, 326,046 cells
     - Two designs were made (see the synthesis notes): constant filter products with the band's rows banked in flops (55,624 um2), then the band's rows on register files. Counted with the macros, as the first figures of 67,597 and 74,785 um2 were, the small build is 3,752 um2 over and the large 5,367 um2. The filters' partial sums and vertical windows in flops (14,790 um2) and the weighting unit's general multiplies by the per-command weights (6,681 um2) are the largest parts left.
   * - Engine small enough to lay out whole (about 60,000 cells)
     - 289,364 cells small (``make synth-mc``)
     - The engine is laid out unit by unit (see the layout notes). One filter is about 65,000 cells and the weighting unit 59,442, so neither fits this machine's flow on its own either.
   * - Unbounded progress proof for the engine
     - progress checked in simulation only (``make -C formal mc-sim``, seed 7302: longest wait 88 of 128 clocks on an 8x8 picture)
     - Order, port room, the answer path and bi pairing are proved unbounded by k-induction (``make formal``). Progress within 128 clocks was undecided after two attempts (abc pdr at frame 20, and k-induction to depth 12, each stopped at 20 minutes, ``make -C formal mc-open``). The 128-clock bound is the longest wait seen in simulation plus a margin, not a derived figure.
   * - CI time, about 30 minutes on 8 cores
     - 58.3 minutes and 316 CPU-minutes, on 8 cores shared with two layout runs and a synthesis (``.ci/run``, clean clone, passed)
     - The engine's lists, its tests on the frame store and two eqy proofs of mutant rows were added beside the frame store's runs. The nine lines marked long (30.6 of the 58 CPU-minutes of the frame store's top-level runs) now run in ``make test-long``. The new ``make ci`` has not been timed, and the prediction below leaves it over the aim, because most of what remains is model compilation.

Failing tests
-------------

None of the listed tests fails.

Mutants
-------

``make mutants`` runs the rows of every unit in ``mutants/ci_units``: the
eight units of the frame store (M01 to M30) and the seven units of the
motion-compensation engine (M31 to M60). In the last run of the frame store's
rows 26 were killed, M05 and M12 survived and are waived as equivalent, each
with its argument in ``mutants/waived``, and M01 and M03 are gone. Of the
engine's 30 rows 24 were killed by the engine's tests, M37 is gone, and M36,
M39, M49, M50 and M58 survived their tests and are proved equivalent by eqy
(``mutants/run.sh mc_cmd mc_fetch mc_band mc_filt mc_wp mc_out mc_regs``).

* The table has two waived rows (M05 and M12), which the mutant rule allows.
  The five rows proved by eqy are not waived, and a run fails if one of their
  proofs does not pass.
* M01 and M03 (pdl_cmp) name lines of the compressor's busy report to the
  packer, which was removed because the compressor discards a beat of a
  released slot in the next clock and the release never waited on the report.
  M37 (pdl_mc_filt) names the filter's input skid register, which was removed
  when the filter's stalls moved to a spare output register.
* M05 (pdl_pack) and M12 (pdl_bsch) stay waived by argument. eqy could not
  prove them: it proves one partition at a time with every matched net free,
  and both mutants are hidden only by an invariant that holds from reset. A
  small model of M05 failed at its first step, and on the whole packer eqy
  made 14,917 partitions and was stopped.

Weaknesses
----------

* pdl_mc_fetch: while one read port holds its request, the other ports of
  the same pipe run ahead by only about two blocks each, not up to their
  answer queues, because each port keeps a short request queue. A held port
  therefore stops its pipe's reads soon after, which is the same end state
  the in-order consumption of blocks reaches later.
* pdl_bsch: the read bound of the specification (486 clocks small, 814
  large, to the return) is a worst case in which every bank holds old reads
  for one return lane, and the turn arbiter of a lane is round-robin over the
  banks, not oldest first. ``rd_starve`` sees 39 and 47 clocks at most.
* pdl_bsch: with the read ages and turns, the scheduler alone has +451.7 ps
  at the slow corner before placement and -113.1 ps after detailed placement
  (``syn/pnr.sh bsch``, see the layout entry below). Neither full build has
  been synthesized again since the read turns.
* pdl_bsch: while a bank has old reads, its urgent writes get at most every
  other clock. A bank read as fast as it is written then takes writes at about
  half the rate, so the write port runs at about half a beat per clock in
  ``rd_starve`` (22,103 beats in 44,280 clocks small, 50,065 large), against
  0.906 and 0.731 with no reads.
* pdl_bsch: a bank whose head read loses its return lane does not issue a
  later read of its queue for another lane. It issues a write in that clock
  when it has one.
* pdl_loc: each lane is in order, so a table miss at its head holds back later
  hits, and a lane issues one word read per clock, so two-word blocks run at
  half a block per clock per lane.
* pdl_pwr: an unused bank taken ahead is powered down for one slot at a time.
* pdl_pwr: the wake threshold turns the fill rate in bits into pages. A
  context that moves to another picture abandons the rest of its open page,
  and its next row start in the first picture takes a fresh page. Contexts
  that write two pictures row by row in turn can therefore use the pages of a
  bank faster than FILL_RATE gives, by up to one page per row start, and with
  short rows a wake can be late at a setting the configuration check accepts.
  This follows from the page rules and the threshold formula. No test
  reproduces it.
* ``pwr_wake_reads`` does not show the late wake that the run-ahead of 16
  words allowed for (DR28). It was run once on the small build (seed 3113) of
  a copy of the tree with D = 16 in the RTL and in the testbench, and passed
  there as well: the least time from a later bank's acknowledge to its first
  write was 2,214 clocks, against 2,346 with D = 28. The reads of the filling
  bank slow its writes, and the NumCtx + 1 pages of the threshold leave more
  margin than the 12 words that were missing. The large build was not tried
  with D = 16.
* pdl_pwr: on both builds the chain-bound part of the configuration check is
  reached only by a geometry beyond the build, which also sets GEOM_ERR, so no
  test shows it alone. The register bench checks when that part clears. No test holds four pictures at the chain bound with a
  long wake latency.
* pdl_pwr: the arm where a release waits for its banks to go idle is not taken
  at the top level, because pdl_regs starts the power step only after the
  cache invalidation walk, when the bank queues have drained.
* While the packer waits for a late bank or an empty pool, a beat stays in the
  compressor for the whole wait (about 4,000 clocks in
  ``wr_stalled_beat_reused_slot``), longer than the six clocks in which a beat
  normally reaches the packer.
* The bank scheduler's simulation run does not catch a test bug that stops old
  write-pool entries from being urgent, because its traffic does not keep one
  bank reading for long enough. The bounded formal check needed 23 steps and
  was stopped at step 17. Both were run before the read turns, which raised
  the write bound of the harness to 34 clocks, and have not been run since.
* pdl_rc: the path from ``rd_req_valid_i`` and ``rd_req_i`` to
  ``rd_req_ready_o`` is combinational (check, bank choice and grant), as the
  rule "ready only in the clock the bank grants" needs. It uses the input and
  output delay budgets of the block's ports, 600 ps each, and meets them
  before placement with the margin given in the synthesis notes.
* The register bench's settling checks connect pdl_pwr to pdl_regs by port
  name, so they do not cover the wiring between the two in pdl_rfc.
* ``wr_commit_bound`` holds the write port in only 32 of 23,116 clocks on the
  small build (8,122 of 47,754 on the large), so the busy bank's writes fill
  the scheduler's write pool only briefly.
* On the reduced build ``pdl_rfc_layout``, ``wr_age_reads`` (seed 1116) fails
  its own stimulus check, because one lookup bank cannot keep a bank busy in
  90% of the clocks. ``rd_dr16``, ``life_dr3`` and ``life_errors`` write with
  contexts 2 and 3, which the two-context build does not have. None of these
  runs is in a CI list; the six tests of ``dv/gate/tests.list`` pass on that
  build's RTL and netlist.
* CI time on a 2-core machine has not been measured. The last ``.ci/run``
  used 316 CPU-minutes, which on two busy cores is about 2 hours 38 minutes,
  over the two-hour limit. Before that run we predicted about 240
  CPU-minutes, from these parts:

  - 152 for the frame store's stages in the last timed ``.ci/run``, before
    the engine's tests joined, less 30.6 for the lines now marked long
  - about 24 for ``make test-mc`` on plain models, of which the lists and
    their three models took 15.8 (``make -C dv/mc test``)
  - about 62 for ``make test-int``, whose small model took 14.5 to compile
    and its five runs 1.2, the other builds estimated from the size of their
    generated C++ and from their clock budgets
  - about 30, estimated, for the engine's lint, elaboration, mutant rows and
    eqy proofs

  The coverage models that the engine's tests now build come on top. At the
  use of cores in the last timed run (86%) this is about 34 minutes on 8
  cores, and with both cores busy about 2 hours on two, at the limit. The
  compilations are most of it (13.7 CPU-minutes for the small top-level
  coverage model, about 25 for the large one and about 57 for the three
  models of ``make test-int``), and the split does not move them.
* CI time: the mutant rows whose fault changes the declarations of the
  top-level model (M09 and M11) miss the compiler cache and rebuild the whole
  small model, about 11 CPU-minutes each.
* ``dv/scripts/run_times.tsv`` holds the large build's times from runs on a
  machine with a load average of about 15 and most of the small build's from
  an earlier run. Four small runs (``pwr_wake_reads``, ``rd_starve``,
  ``wr_age_wake_chain`` and ``wr_rowstart_two_commits``) have no time and are
  started by clock budget.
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

* Of the engine's units, pdl_mc_cmd, pdl_mc_fetch, pdl_mc_out and pdl_mc_regs
  are laid out and pass (``syn/pnr.sh mc_<unit>``). pdl_mc_band, pdl_mc_filt and pdl_mc_wp have not been
  run: the band and filter changed in the same landing, and the filter (about
  65,000 cells) and the weighting unit (59,442) are too large for this
  machine's flow, so ``make pnr`` fails at those units.
* The engine's netlist passes the reset check from X in Icarus (on the netlist
  before the filter and band changes), but no top-level test has run on it:
  its Verilator model needs more memory than the machine had free beside the
  layouts.
* The engine's proofs decide their bounded parts at 20 steps (36 in ``make -C
  formal mc-open``). No legal command reaches the weighting unit in that
  depth, so the full beat order, lockstep and draining are checked for legal
  commands in simulation only (``mc-sim`` and every engine test). The proof
  harness uses answer queues of 4, below the specification's 32, and one port
  per pipe.
* Verilator 5.052 does not count an ``if`` arm inside a function that ends in
  ``return``, so the clamp arms of ``clamp`` (pdl_mc_cmd) and ``clamp_sample``
  (pdl_mc_band) show as missed in the engine's coverage, although the
  fraction tests run them.
* The lookup bank at the large build's sizes (``syn/pnr.sh rc_bank``) is not
  laid out after two attempts. The first, on the RTL before DR29, missed setup
  on 16 grant outputs in clock tree synthesis by up to 248.3 ps after repair.
  The second, with DR29 and every port delay taken from the unit's clock tree,
  met setup after detailed placement (+121.3 ps, worst path ``wait_i`` to
  ``rep_grant_o``), but the detailed placement inside clock tree synthesis
  found no site for three buffers that the repair put between the macro
  columns, and the flow stopped there. Best figure: +121.3 ps before the clock
  tree, not routed. A lower utilization around the 51 macros is the next
  thing to try.
* pdl_bsch (small build, ``syn/pnr.sh bsch``, first attempt) synthesizes to
  126,801 cells, twice what the flow manages on this machine. After detailed
  placement it misses setup by 113.1 ps (total -18,225.9 ps), on paths from
  ``bank_on_i`` and a bank's read-queue pointer through the issue choice to a
  bank's access address. Clock tree synthesis and its repair then met setup by
  +0.4 ps. It was in global routing when this list was written and has not
  been routed. No second attempt has been made.
* ``make pnr`` as a whole has not been run. Its frame store units pass
  (pdl_loc_lane on the unit constraints as they were before every port delay
  was taken from the clock tree; it has not been run again since), and the
  engine's units fail as above.
* Neither build can go through the layout flow whole, nor can the reduced
  build ``pdl_rfc_layout``. At the smallest configuration its units accept,
  it synthesizes to 225,011 cells (``syn/synth.sh layout``) against the
  40,000 aimed for, after a first configuration of 364,503 cells, so it has
  not been laid out, nor have pdl_rc, pdl_pack, pdl_dcmp, pdl_loc_awc and pdl_regs.
* Neither full build has been placed, so the synthesis margins have no wire
  delay. The least is the read port's ready, +360.8 ps in the large build
  (``make synth-large``), which goes through a lookup bank's arbiter and back
  within the 600 ps port budgets.
