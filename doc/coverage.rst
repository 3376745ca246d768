Code coverage
=============

We take line and branch coverage of the RTL, and the bins of the test plan's
covergroups, from the runs of ``make test`` itself. There is no second pass.
Every unit testbench and the top-level testbench of each build are built once
with Verilator's ``--coverage-line``, and the top level also with
``--coverage-user`` and ``PDL_COVERAGE`` for the covergroups. Every test writes
its own data file under ``build/cov``. The configuration file
``dv/scripts/coverage.vlt`` turns line coverage off for the testbench, so only
``rtl/`` is instrumented. Toggle and expression coverage are not built, and
the top-level models compile their run-time code with ``-O2``.

``make coverage`` merges the data files with ``verilator_coverage --write``,
applies the exclusions and checks the figures. It reads what the last
``make test`` wrote, so it must run after it. ``make ci`` runs it as a gate
once every test has written its data. The plain models that ``make -f dv/tb.mk
top-run`` and the mutant runs build are unchanged and carry no coverage.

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
The goal is at least 90% of lines and at least 90% of branches. A file with
no points (pdl_rfc.sv, for example, which only connects units) does not
appear in the report.

Runs
----

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests
     - Data files
   * - top level, small and large
     - every line of the top-level test lists, ``known`` lines included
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

The reference model self-test holds no RTL and is not built for coverage. The
known-issue lists of the pdl_rc and pdl_loc testbenches are not part of
``make test`` and are not merged.

Checks
------

``dv/scripts/cov_report.sh`` fails the target when:

- a data file expected from the test lists is missing, empty or older than
  the newest file in ``rtl/``;
- the merge fails, or a data line, point or exclusion cannot be parsed;
- an exclusion's text does not occur on exactly one line of its file, or
  the line carries no point of the stated kind;
- the line or branch figure is below 90%;
- a coverpoint or cross declared in ``dv/env/pdl_coverage.svh`` has no data,
  or any of its bins was not hit.

The report goes to the console and to ``build/cov/code.txt`` and
``build/cov/covergroups.txt``. Every point that was not hit is listed in
``build/cov/missed.txt`` with its source line.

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

Exclusions
----------

We exclude only points that no input can reach. A point that is missed but
reachable gets a test instead, in ``dv/tests/cov_tests.list``. The exclusions
are kept in ``dv/cov_exclusions.tsv``, which the report reads, and are the
rows below.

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

The covergroups sample every top-level test, whatever it does, from the
reference model's committed rows, the read ports and the lifecycle steps of
the tests.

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
