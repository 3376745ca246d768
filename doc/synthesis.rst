Synthesis
=========

Both builds are synthesized whole in the ASAP7 OpenROAD reference flow and
timed at the slow corner against the 333 MHz clock. ``make synth`` runs
``syn/synth.sh small`` and ``syn/synth.sh large``. Each run first checks the
RAM wrappers on the macro models, then runs the flow's ``synth`` step with
``syn/config_<build>.mk`` and ``syn/constraint.sdc``, and then times the netlist
in OpenSTA with ``syn/sta.tcl``. The summary, with the worst path into each unit, is written to
``build/syn/<build>/report.txt`` and the worst paths in full to
``build/syn/<build>/paths.txt``.

Flow settings
-------------

We use the slang front end with ``SYNTH_ARGS = -noabc`` and an empty adder map,
so adders come from the flow's own Kogge-Stone map. Synthesis keeps the module
hierarchy (``SYNTH_HIERARCHICAL = 1``), so ABC maps one module at a time
instead of the flat design, and it maps with ABC's single delay-targeted pass
(``ABC_AREA = 1``: ``map`` with the clock period as its delay target, then
buffering and sizing) rather than the five rounds of the speed script. The
slang front end gives every instance its own module, so repeated units (bank
queues, lookup banks, port ingresses) are mapped once per instance. The
netlist keeps the hierarchy, and the timing below is of that netlist. Synthesis maps to the RVT
cells of the slow corner (``CORNER = WC``). ``CORNERS = WC BC`` and the macro
Liberty files are listed for both corners, because the ASAP7 macros have one
timing view only. The macro LEF and Liberty files are those of the three macros
the wrappers pick for these builds. ``PDL_ASAP7_MACROS`` is defined for
synthesis only.

The constraints are:

- a 3.0 ns clock on ``clk_i``;
- input and output delays on every port, 600 ps maximum (20% of the period),
  50 ps minimum for inputs and 0 ps minimum for outputs;
- a false path from ``rst_ni``, whose release is synchronized outside the
  block and whose net is not buffered before placement.

The timing reported here has no wire parasitics, since nothing is placed, and
nets carry pin capacitance only. Placement adds wire delay, and the flow's
repair steps then buffer the high-fan-out nets that synthesis leaves alone.

RAM mapping
-----------

``pdl_ram_1rw`` and ``pdl_ram_1r1w`` keep their behavioural arrays for
simulation, lint and ``make elab``. With ``PDL_ASAP7_MACROS`` defined, an array
of more than 4,096 bits is tiled over one macro type, and smaller arrays stay
in flops. The wrapper picks the macro with the smallest placed footprint,
counting the 2 um halo on every side, from a constant table of macro sizes.
Rows of macros are selected by the upper address bits, and a registered row
index selects the read data, so read latency stays one clock. The wrappers
assume that a macro holds its read data while it is not read, and that a
write to a one-port macro leaves its output unchanged.

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper
     - Words x bits, small
     - Words x bits, large
     - Mapping
     - Macros per array, small / large
     - Macros in all, small / large
   * - Cache data (``pdl_rc_bank``, one per lookup bank)
     - 1RW
     - 1,536 x 160
     - 1,664 x 160
     - ``fakeram7_256x32``, 6 or 7 rows of 5
     - 30 / 35
     - 60 / 140
   * - Cache tags (``pdl_rc_bank``, one per way)
     - 1R1W
     - 384 x 26
     - 416 x 26
     - ``fakeregfile_128x64``
     - 3 / 4
     - 24 / 64
   * - Reorder buffer data (``pdl_rc_ingress``, one per port)
     - 1R1W
     - 32 x 160
     - 32 x 160
     - ``fakeregfile_32x46``, 4 side by side
     - 4 / 4
     - 16 / 32
   * - Write pool (``pdl_bsch_pool``)
     - 1R1W
     - 16 x 128
     - 16 x 128
     - flops (4,096 bits or less)
     - none
     - none
   * - Address-word cache (``pdl_loc_awc``, one per bank)
     - 1R1W
     - 32 x 128
     - 16 x 128
     - flops (4,096 bits or less)
     - none
     - none

The tags use 26 of the 64 bits of each register-file word, because each way
has its own write enable and the register files are written whole. The
register-file write masks are tied high, and the fakeram macros have no write
mask.

``syn/synth.sh`` checks both wrappers on every array shape above before it
synthesizes. The testbench (``syn/check``) runs 20,000 random reads, writes and
idle clocks per array on the macro models in ``syn/macros`` with Verilator
(seed 1), and compares every read, and the read data held after it, with its
own copy of the array. The macro models are used by this check only and never
by the shipped simulation.

Results
-------

All figures come from ``make synth`` (``syn/synth.sh small`` and
``syn/synth.sh large``). The large build was synthesized again after the data
access of each lookup bank was moved a clock earlier (DR29), and its figures
are from that run. The small build's figures come from the run before that
change, which also predates a comment change in ``pdl_bsch_pool``, the reduced
layout configuration of ``pdl_pkg``, and the gathering of the event registers
of ``pdl_regs_cnt`` into one struct register with the same logic. Area is the Liberty area of
the cells and macros. Timing is at the slow corner with ideal clocks and no
wire parasitics, with the port delays of ``syn/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Cell area (um2)
     - Macro area (um2)
     - Setup WNS (ps)
     - Failing endpoints
     - Hold WNS (ps)
     - Synthesis run time
   * - ``pdl_rfc_small``
     - 593,102
     - 83,292
     - 78,535
     - 28,523
     - +529.5
     - 0
     - +31.1
     - 42 minutes
   * - ``pdl_rfc_large``
     - 1,171,955
     - 144,473
     - 150,037
     - 68,397
     - +360.8
     - 0
     - +31.1
     - 153 minutes

Both builds meet 3.0 ns before placement. The run times are those of the
flow's synthesis step on a machine shared with other builds and test runs
(load between 10 and 25 on 8 cores, about 20 for the large build's last run).
The same step took 25 and 61 minutes on a quieter machine in an earlier run. Hold means little before the clock tree
is built.

The small build uses 60 ``fakeram7_256x32``, 24 ``fakeregfile_128x64`` and 16
``fakeregfile_32x46``, the large build 140, 64 and 32, as in the mapping
table.

Per unit (``build/syn/<build>/units.rst``, written by ``syn/unit_table.py``
from the flow's cell report):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, small
     - Flops, small
     - Cell area (um2), small
     - Cells, large
     - Flops, large
     - Cell area (um2), large
   * - ``u_bsch``
     - 113,466
     - 14,594
     - 14,687
     - 189,195
     - 19,426
     - 23,439
   * - ``u_cmp``
     - 7,580
     - 1,094
     - 1,007
     - 8,939
     - 1,225
     - 1,185
   * - ``u_dcmp``
     - 44,653
     - 6,560
     - 5,765
     - 83,920
     - 13,120
     - 11,253
   * - ``u_loc``
     - 159,351
     - 24,423
     - 21,537
     - 276,627
     - 29,964
     - 33,768
   * - ``u_pack``
     - 34,611
     - 4,756
     - 4,622
     - 45,430
     - 6,529
     - 6,073
   * - ``u_pwr``
     - 14,308
     - 1,127
     - 1,725
     - 15,549
     - 1,193
     - 1,833
   * - ``u_rc``
     - 201,469
     - 28,648
     - 26,926
     - 525,643
     - 69,828
     - 68,993
   * - ``u_regs``
     - 17,154
     - 2,040
     - 2,214
     - 25,659
     - 3,135
     - 3,408
   * - top level
     - 410
     - 50
     - 52
     - 757
     - 53
     - 86

Every macro is in ``u_rc``: 28,523 um2 in the small build and 68,397 um2 in
the large one.

Worst paths
-----------

In the small build's run the worst path runs from ``l3_hit_q`` of a lookup
bank, which selected between the hit address and the install address, to the
address pins of that bank's data macros. The ten worst register-to-register
endpoints are ten address pins of one such bank, all at +535.2 ps (bank 1, 30
macros). The same path had +175.9 ps in the large build (bank 3, 35 macros)
before DR29. Since then each row of data macros is driven from its own
address, enable and write enable registers, and in the large build these
paths have +2,698.0 ps. Its worst path is now the read port's ready
(+360.8 ps), and its worst register-to-register path runs from the geometry
registers into the event registers of the counters (+969.3 ps). The worst path
into each unit and the named paths are given below (``syn/sta.tcl``,
``build/syn/<build>/report.txt``).

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Worst path
     - Slack, small (ps)
     - Slack, large (ps)
   * - Read port ready (in to out, 600 ps budget at each end)
     - ``rd_req_i`` to ``rd_req_ready_o``
     - +529.5
     - +360.8
   * - Write port ready through the scheduler, power manager and output queue
     - the compressor's skid register to ``wr_ready_o``
     - +2,209.9
     - +2,246.2
   * - Request counts into the counters
     - ``rd_req_i`` to the event register of ``pdl_regs_cnt``
     - +960.4
     - +623.6
   * - Committed-row bitmap to its readers (the packer's row query included)
     - a committed bit to the watermark of its slot
     - +2,516.8
     - +2,501.6
   * - Cache data address to its 30 or 35 macros per lookup bank
     - small: ``l3_hit_q`` to a data macro's address pin; large: a row's
       enable register (``row_en_q``) to its macros' enable
     - +535.2
     - +2,698.0
   * - Read response ready into the cache's output queues
     - ``rd_rsp_ready_i`` to an output queue count
     - +2,180.1
     - +2,180.2
   * - Into ``u_bsch``
     - a read queue pointer, through the lane arbiters and the pool's pick, to a bank's access register
     - +1,049.8
     - +996.9
   * - Into ``u_loc``
     - a lane's slot register to the map's input queue count
     - +1,341.6
     - +1,006.6
   * - Into ``u_pack``
     - a slot state to the sequencer's filler flag
     - +1,278.2
     - +1,220.2
   * - Into ``u_cmp``
     - a slot state to the compressor's stage registers
     - +1,642.9
     - +1,566.7
   * - Into ``u_pwr``
     - the geometry to the unused-bank register
     - +1,861.7
     - +1,827.8
   * - Into ``u_dcmp``
     - a lane's pending-queue pointer to its used count
     - +2,170.9
     - +2,166.5

The earlier runs missed in the bank scheduler (-329.5 ps small, -907.4 ps
large) and on the read port's ready (-1.0 ps small, -154.7 ps large). Three
changes closed them, none of which changes the order of any issue or grant.
The logs of the top-level tests that were compared with those of the earlier
RTL (every small-build test for the cache change, the ``wr_``, ``rd_``,
``pwr_`` and ``life_`` tests of both builds for the scheduler change) are
identical apart from wall-clock lines.

- The scheduler's lane arbiters find the lowest request with log-depth prefix
  logic instead of a linear chain over 28 or 32 banks.
- The write pool no longer waits for the read grants that follow the urgency
  mask. Each lane arbiter also grants the requests without the mask on trial,
  and these trial grants equal the real ones whenever no powered bank has
  urgent writes, which is the only case in which the pool looks at them.
- The cache's lookup arbiter picks one-hot from a registered mask instead of
  encoding and decoding a winner index, and the counters add each clock's
  events one clock later, which takes the accepted-request sum off the read
  port's ready path.

The read response ready row was added to ``syn/sta.tcl`` after the small
build's run. Its small-build figure comes from the same query run again in
OpenSTA on that run's netlist. The packer's ready paths end in ``u_pack``,
whose worst path has more than 1,200 ps in both builds, so neither ready path
needs a register.

The read port's ready still depends on the request in the same clock, as the
rule "ready only in the clock its lookup bank grants" needs, and it meets the
600 ps input and output budgets with +360.8 ps to spare in the large build.
DR29 did not change the logic of that path, which had +401.5 ps in the large
build's run before it. It is now the path with the least margin in the large
build. The cache data address, enables and write enables of every macro row
come straight from registers, and their +2,698.0 ps covers the wires to the
five macros of a row. No full build has been placed.

Run time
--------

With the unit hierarchy kept, ABC maps each module on its own. The speed
script took 1 hour 57 minutes for the small build on the same hierarchy on a
busy machine, most of it in the two lookup banks (about 25 minutes each). An
earlier flat run of the large build (about 825,000 gates in one ABC run) did
not finish in 95 minutes.

Limits
------

- Nothing is placed, so the slack above has no wire delay and no clock skew.
- The macro Liberty files have one timing view, used at both corners.
- ``make pnr`` lays out single units only (see the layout notes).

The engine
----------

``make synth-mc`` synthesizes the engine's two builds, ``pdl_mc_small`` and
``pdl_mc_large``, with the same flow settings, constraints and RAM wrappers as
the frame store (``syn/synth.sh mc_small`` and ``syn/synth.sh mc_large``). The
answer queues of the read ports, the filter histories and the band's block
rows map to register files. The timing below has no wire parasitics.

The first synthesis of the engine gave 504,890 cells and 67,597 um2 on the
small build, and the filters and bands held 76% of the cells. Two designs
were made against the area budget of the engine's closure (at most 40,000 um2
small, 45,000 um2 large). In the first, every filter product is built from
shifts and adds of the constant taps (MC6), and the band keeps its block rows
behind the RAM wrappers in five column banks and cuts each segment from the
blocks under it (MC7). The band's 25 arrays were then small enough to stay in
flops, so the band hardly shrank. In the second, the band's 20 sample-row
arrays of 12 x 40 bits are placed on register files by the wrapper's
``Macro`` parameter, and the one-bit error-flag arrays stay in flops.

.. list-table::
   :header-rows: 1

   * - Small build
     - First synthesis
     - Constant products, banked rows in flops
     - Block rows on register files
   * - Cells
     - 504,890
     - 400,069
     - 289,364
   * - Flops
     -
     - 44,604
     - 23,804
   * - Standard-cell area
     -
     - 49,572 um2
     - 34,406 um2
   * - Area with macros
     - 67,597 um2
     - 55,624 um2
     - 43,752 um2
   * - Setup WNS at the slow corner
     - +1,280.1 ps
     - +722.2 ps
     - +722.2 ps
   * - Failing endpoints
     - 0
     - 0
     - 0

Per unit, small build (``build/syn/mc_small/units.rst``), before the two
changes and after the second:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Flops before
     - Cells after
     - Flops after
     - Standard-cell area after
     - Macros after
   * - ``u_band`` (two)
     - 151,001
     - 23,046
     - 39,105
     - 3,296
     - 4,496 um2
     - 40 x fakeregfile_32x46 (3,297 um2)
   * - ``u_filt`` (two)
     - 233,965
     - 8,262
     - 130,202
     - 8,140
     - 14,790 um2
     - 40 x fakeregfile_32x46 (3,297 um2)
   * - ``u_wp``
     - 59,349
     - 1,932
     - 59,442
     - 1,932
     - 6,681 um2
     - none
   * - ``u_fetch`` (two)
     - 21,768
     - 3,588
     - 21,768
     - 3,588
     - 2,906 um2
     - 12 x fakeregfile_64x64 (2,752 um2)
   * - ``u_cmd``
     - 21,088
     - 3,404
     - 21,088
     - 3,404
     - 2,943 um2
     - none
   * - ``u_out``
     - 15,957
     - 3,226
     - 15,957
     - 3,226
     - 2,357 um2
     - none
   * - ``u_regs``
     - 1,558
     - 217
     - 1,558
     - 217
     - 215 um2
     - none

The small build now has 34,406 um2 of standard cells, and 43,752 um2 with its
92 register files. Counted with the macros, as the first figure was, it
misses the 40,000 um2 budget by 3,752 um2 after the two designs, and this is
listed among the known issues. The filters are now the largest part. Their
products are constant, but each lane still keeps its registered partial sums
and the seven-row window of the vertical stage in flops, and the weighting
unit keeps its general multiplies by the per-command weights.

The worst register-to-register path runs from the filter's spare output
register to the enables of its vertical window (+722.2 ps). The filter now
advances every stage on that register's empty flag, so the weighting unit's
ready loads only the output register. The worst path into each unit and the
named port paths, small build:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - Into ``u_band`` (worst register path of the band: job queue write from the tail pointer)
     - +993.7 ps
   * - Into ``u_fetch`` (the band's tail pointer to an answer queue's count)
     - +842.8 ps
   * - Into ``u_wp``
     - +2,056.4 ps
   * - Into ``u_regs``
     - +1,875.5 ps
   * - Command valid and fields to command ready (combinational, through the geometry write hold)
     - +1,306.0 ps
   * - Output ready into the pipes
     - +1,733.1 ps
   * - Read port ready into the fetch units
     - +2,111.5 ps
   * - Read answers into the answer queues
     - +2,084.9 ps

The second small-build run took 12 minutes with ``NUM_CORES=3`` on a machine
shared with two layout runs. The large build after the second design has
326,046 cells, 38,263 um2 of standard cells and 50,367 um2 with its
register files (from 548,223 cells and 74,785 um2), with +598.2 ps on the
same filter path (23 minutes with ``NUM_CORES=2`` beside the CI run). Its
band has 44,836 cells, its filters 144,756 and its weighting unit 59,445.
Counted with the macros it misses the 45,000 um2 budget by 5,367 um2.
