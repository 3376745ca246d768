Code coverage
=============

We take line and branch coverage of the RTL, and the bins of the test plans'
covergroups, from the runs of ``make test`` (the frame store) and
``make test-mc`` (the motion-compensation engine) themselves. Every unit
testbench and the top-level testbench of each build are built once with
Verilator's ``--coverage-line``, and the top levels also with
``--coverage-user`` and ``PDL_COVERAGE`` (frame store) or ``PDL_MC_COVERAGE``
(engine) for the covergroups. Every test writes its own data file under
``build/cov``. The configuration file ``dv/scripts/coverage.vlt`` turns line
coverage off for the testbench, so only ``rtl/`` is instrumented. Toggle and
expression coverage are not built, and the top-level models compile their
run-time code with ``-O2``.

The engine's fetch and filter unit benches are the one second pass. Their own
makefiles build plain models, and ``make test-mc`` runs them there first. The
last step of ``make test-mc`` (``make -C dv/mc test``) then builds both benches
again with ``--coverage-line`` added to their Verilator options and runs every
line of their lists once more, each run with its own data file.

``make coverage`` merges the data files of each block with
``verilator_coverage --write``, applies the exclusions and checks the figures,
first for the frame store and then for the engine, and fails if either fails.
``make -f dv/cov.mk coverage-rfc`` and ``coverage-mc`` report one block each.
It reads what the last ``make test`` and ``make test-mc`` wrote, so it must
run after both. ``make ci`` runs it as a gate once every test has written its
data. The plain models that ``make -f dv/tb.mk top-run``, ``make -C dv/mc run``
and the mutant runs build are unchanged and carry no coverage.

Lines and branches
------------------

With ``--coverage-line``, Verilator 5.052 writes points of two types, ``line``
and ``branch``. Each point has a kind and lists the source lines it stands for.

.. list-table::
   :header-rows: 1

   * - Kind
     - Where Verilator places it
   * - ``block``
     - the statements of a procedural block outside any arm
   * - ``if``, ``elsif``, ``else``
     - each arm of an ``if`` chain, the implicit empty ``else`` included
   * - ``case``
     - each item of a ``case``, ``default`` included
   * - ``cond_then``, ``cond_else``
     - the two arms of a conditional operator

We count a point once per source position (file, line, column, type and
kind), over every instance and parameter set of its module. It is hit when
any of them ran it at least once in any test.

- A *line* is a source line of ``rtl/`` that a point of type ``line`` lists.
  It is covered when every such point that lists it was hit.
- A *branch* is a point of any kind but ``block``, of either type. It is
  covered when it was hit.

Continuous assignments carry no line points, but a conditional operator in
one gives its two branch points like any other. Assertions carry no points.
The goal is at least 90% of lines and at least 90% of branches for each block
on its own. The engine's files are ``rtl/pdl_mc.sv`` and ``rtl/pdl_mc_*.sv``,
measured from the engine's tests. Every other file of ``rtl/`` belongs to the
frame store and is measured from the frame store's tests, including the FIFO
and RAM wrappers that the engine shares. A file with no points (pdl_rfc.sv,
for example, which only connects units) does not appear in the report.

Note that Verilator 5.052 does not count the arms of an ``if`` in a function
when they end in ``return``. A function of the same shape as the clamps in pdl_mc_cmd.sv and
pdl_mc_band.sv, called from a continuous assignment with -5, 3 and 50 and a
limit of 9, returns 0, 3 and 9, while the data file gives both ``return`` arms
a count of zero. Such arms are left in the figures as missed points.

Runs
----

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests
     - Data files
   * - top level, small and large
     - every line of the top-level test lists not marked ``long``, ``known``
       lines included
     - ``build/cov/top/<build>/<test>.<seed>.dat``
   * - pdl_rc
     - ``dv/unit/rc/tests.list``
     - ``build/cov/rc/<name>.<build>.dat``
   * - pdl_loc and pdl_dcmp
     - ``dv/unit/loc/tests.list`` and the rate test of each build
     - ``build/cov/loc/<name>.dat``
   * - pdl_pack
     - ``dv/unit/pack/tests.list``
     - ``build/cov/pack/<build>-<test>-<seed>.dat``
   * - pdl_regs
     - one run per build
     - ``build/cov/regs/<build>.dat``
   * - engine top level, small, large and dual
     - every line of ``dv/mc/tests/*.list`` not marked ``long``, ``known``
       lines included
     - ``build/cov/mc/top/<build>/<test>.<seed>.dat``
   * - pdl_mc_fetch, pdl_mc_fetch_port and pdl_mc_band
     - ``dv/mc/unit/fetch/tests.list``
     - ``build/cov/mc/fetch/b<build>.<mode>.<seed>.dat``
   * - pdl_mc_filt and pdl_mc_wp
     - ``dv/mc/unit/filt/tests.list``
     - ``build/cov/mc/filt/<build>.<test>.<arguments>.dat``, with the spaces
       of the arguments turned into ``_`` and ``+`` and ``=`` into ``.``

The reference model self-tests of both blocks hold no RTL and are not built
for coverage. The known-issue lists of the pdl_rc and pdl_loc testbenches are
not part of ``make test`` and are not merged.

Checks
------

``dv/scripts/cov_report.sh`` fails the target when:

- a data file expected from the test lists is missing, empty or older than
  the newest file in ``rtl/``, or a line of a top-level list carries a mark
  other than ``long``;
- the merge fails, or a data line, point or exclusion cannot be parsed;
- an exclusion's text does not occur on exactly one line of its file, or
  the line carries no point of the stated kind;
- the line or branch figure is below 90%;
- a coverpoint or cross declared in ``dv/env/pdl_coverage.svh`` (frame
  store) or ``dv/mc/env/pdl_mc_coverage.svh`` (engine) has no data, or any of
  its bins was not hit.

The report goes to the console and to ``build/cov/code.txt`` and
``build/cov/covergroups.txt``, and for the engine to the same files under
``build/cov/mc``. Every point that was not hit is listed in ``missed.txt``
beside them, with its source line. The engine's covergroup report lists every
bin with its count.

Results
-------

The last run of ``make coverage`` after ``make test`` on both builds, in a
clean-clone ``.ci/run``, gave these figures. Every file of ``rtl/`` with points
is at 100% of its lines, and every file but two at 100% of its branches.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Goal
   * - Lines
     - 1,196 of 1,196 (100%)
     - 90%
   * - Branches
     - 940 of 942 (99.8%)
     - 90%
   * - Cover-point bins
     - 99 of 99
     - every bin

The two missed branches were a write that reaches the scheduler's write pool
with its staged age already at the limit (``pdl_bsch_pool.sv``), and a release
that finds its banks still busy (``pdl_pwr.sv``). The first is now taken in
the scheduler's one-context simulation run (``make -C formal bsch-sim-one``,
about 42,000 times in 100,000 clocks at an age limit of 2), which is not part
of the coverage data, so it still counts as missed here. The second is listed
in the known issues. The figures above predate the read ages and turns of the
bank scheduler and have not been measured again since.

The figures above are the frame store's. The engine's come from one run of
``make -C dv/mc test`` (the engine's lists on the three builds and its two unit
benches, all on coverage models, the last step of ``make test-mc``) followed by
``make -f dv/cov.mk coverage-mc``. Every one of the 109 runs of the lists and
the 37 runs of the unit benches passed. They were measured on the engine's
RTL as committed before the latest changes to pdl_mc_band.sv, pdl_mc_filt.sv
and pdl_mc_fetch_port.sv, and the rows of those three files have not been
measured again since.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - pdl_mc.sv
     - 12 of 12
     - 2 of 2
   * - pdl_mc_band.sv
     - 80 of 82
     - 64 of 66
   * - pdl_mc_cmd.sv
     - 52 of 54
     - 45 of 47
   * - pdl_mc_fetch.sv
     - 56 of 56
     - 20 of 20
   * - pdl_mc_fetch_port.sv
     - 9 of 9
     - 24 of 24
   * - pdl_mc_filt.sv
     - 82 of 82
     - 55 of 55
   * - pdl_mc_out.sv
     - 18 of 18
     - 12 of 12
   * - pdl_mc_regs.sv
     - 61 of 61
     - 57 of 57
   * - pdl_mc_wp.sv
     - 53 of 53
     - 36 of 36
   * - Engine
     - 423 of 427 (99.1%), goal 90%
     - 315 of 319 (98.7%), goal 90%

All 412 bins of the engine's covergroups were hit, the rarest being the holds
of ports 6 and 7 of the large build (3 each). The four missed points are the
clamps to zero and to the plane's last sample in ``clamp`` (pdl_mc_cmd.sv) and
``clamp_sample`` (pdl_mc_band.sv). Both arms end in ``return``, which
Verilator does not count (see Lines and branches). The tests do run them. In
a copy of the two files in which each arm assigns a result variable instead,
the small build's ``mc_fractions`` list counts both arms of both functions,
millions of times in ``mc_far_mv`` alone, and the scoreboard checks the
clamped samples.

Exclusions
----------

We exclude only points that no input can reach. A point that is missed but
reachable gets a test instead, in ``dv/tests/cov_tests.list`` (frame store) or
a list of ``dv/mc/tests`` (engine). The exclusions are kept in
``dv/cov_exclusions.tsv``, which the report reads, and are the rows below. Each
row applies to the block that owns its file. The engine has no exclusions.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - File
     - Kind
     - Reason
   * - pdl_pwr.sv (``rel_state_q``)
     - ``case``
     - The ``default`` arm of the release state machine. The state is reset
       and only ever takes its three named values.
   * - pdl_pwr_bank.sv (``state_d``)
     - ``case``
     - The ``default`` arm of a full case over the four bank states.
   * - pdl_regs_table.sv (``seq_q``)
     - ``case``
     - The ``default`` arm of a full case over the four states of the release
       sequence.
   * - pdl_rc_ingress.sv (``res_kind_i``)
     - ``case``
     - The ``default`` arm of a full case over the four two-bit lookup result
       kinds.
   * - pdl_pack.sv (``s4_q.row_start``)
     - ``cond_then``
     - The row-base arm of the table word address inside the group-end
       branch. pdl_pack_seq gives a row-start step block index 0, so that
       step never ends a group.

Coverage tests
--------------

The tests of ``dv/tests/cov_tests.list`` reach points that the other lists
miss. Each is a directed test on a fixed seed and checks its outcome like any
other test.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Test
     - Build
     - What it reaches
   * - ``cov_alloc_empty_pool``
     - small
     - ALLOC while the pool is empty. The slot waits for its first bank
       (pdl_pwr keeps the request pending), gets it once two releases return
       banks, and is then written and checked.
   * - ``cov_release_some_reads``
     - small
     - RELEASE with between 1 and 31 reads of the slot accepted and not yet
       answered (the ``some`` bin of ``cg_release``).

Cover points
------------

The engine's covergroups and their bins are listed in the engine's test plan
(Motion-compensation engine test plan, section Cover points). The frame
store's are below. They sample every top-level test, whatever it does, from
the reference model's committed rows, the read ports and the lifecycle steps
of the tests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Covergroup
     - Bins
   * - ``cg_block``
     - R from 0 to 10, block size (flat, up to 64, up to 128 and over 128
       bits), plane, CTU size, and a block split over a page, crossed with
       size
   * - ``cg_group``
     - a group that crosses a page, and one that crosses a bank
   * - ``cg_error``
     - every write, configuration, power, read and APB error kind
   * - ``cg_slot``
     - allocate, release, freed, and each refused ALLOC and RELEASE
   * - ``cg_response``
     - a response on every port, with and without error
   * - ``cg_held``
     - a head held at the watermark on every port
   * - ``cg_release``
     - a release with none, some or many reads in flight, with and without a
       held head and a context in mid-row
   * - ``cg_meet``
     - a read and a beat in the clock of their slot's RELEASE, and a beat in
       the clock of an ALLOC
