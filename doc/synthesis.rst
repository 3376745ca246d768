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
``syn/synth.sh large``). Area is the Liberty area of the cells and macros.
Timing is at the slow corner with ideal clocks and no wire parasitics, with
the port delays of ``syn/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Cell area (um2)
     - Macro area (um2)
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Failing endpoints
     - Synthesis run time
   * - ``pdl_rfc_small``
     - 585,281
     - 83,257
     - 77,640
     - 28,523
     - -329.5
     - -63,029
     - 523
     - 25 minutes
   * - ``pdl_rfc_large``
     - 1,149,840
     - 144,141
     - 147,932
     - 68,237
     - -907.4
     - -753,859
     - 1,470
     - 61 minutes

The small build was synthesized on the current RTL. The large build was
synthesized on the RTL just before the scheduler change described below, the
one change since, which is why its scheduler paths fail by more. Its read
port's ready path misses by 154.7 ps. The run times were measured on a machine
shared with other builds. Hold is reported by ``syn/sta.tcl`` as well but means
little before the clock tree is built.

The large build uses 140 ``fakeram7_256x32``, 64 ``fakeregfile_128x64`` and 32
``fakeregfile_32x46``, as in the mapping table.

Per unit, small build (``build/syn/small/units.rst``, written by
``syn/unit_table.py`` from the flow's cell report):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Cell area (um2)
     - Macros
     - Macro area (um2)
   * - ``u_bsch``
     - 112,701
     - 14,594
     - 14,483
     - none
     - 0
   * - ``u_cmp``
     - 7,580
     - 1,094
     - 1,007
     - none
     - 0
   * - ``u_dcmp``
     - 44,653
     - 6,560
     - 5,765
     - none
     - 0
   * - ``u_loc``
     - 160,047
     - 24,423
     - 21,588
     - none
     - 0
   * - ``u_pack``
     - 34,611
     - 4,756
     - 4,622
     - none
     - 0
   * - ``u_pwr``
     - 14,527
     - 1,127
     - 1,726
     - none
     - 0
   * - ``u_rc``
     - 193,223
     - 28,638
     - 26,181
     - 60 x fakeram7_256x32, 24 x fakeregfile_128x64, 16 x fakeregfile_32x46
     - 28,523
   * - ``u_regs``
     - 17,429
     - 2,015
     - 2,216
     - none
     - 0
   * - ``top level``
     - 410
     - 50
     - 52
     - none
     - 0
   * - total
     - 585,181
     - 83,257
     - 77,640
     - 
     - 28,523

Worst paths
-----------

The small build fails 3.0 ns by 329.5 ps before placement. Every failing
endpoint is in the bank scheduler: a context's commit flag makes its writes
urgent in the write pool, the urgent banks leave the normal read arbiters, the
pool's choice follows the read grants, and the low-priority read grants of the
banks with urgent writes then pop the read queues, all in one clock. A first
run on this RTL failed by 648 ps. Giving the low-priority read lanes the
pool's urgent choice, which depends on registered state only, recovered 318
ps without changing the order of issue. The rest needs the read grant split
from the write choice by a register stage, which is not done.

Named paths, small build, current RTL (``syn/sta.tcl``, ``named path`` lines
of ``build/syn/small/report.txt``):

.. list-table::
   :header-rows: 1

   * - Path
     - Worst endpoint
     - Slack (ps)
   * - Read port valid and request to ready (in to out, 600 ps budget at each end)
     - ``rd_req_i`` to ``rd_req_ready_o[1]``
     - -1.0
   * - Write port ready through the scheduler, power manager and output queue
     - from the compressor's skid register to ``wr_ready_o``
     - +2,209.9
   * - Request counts into the 32-bit counters
     - ``rd_req_i`` to a counter of ``pdl_regs_cnt``
     - +179.7
   * - Committed-row bitmap to its readers (the packer's row query included)
     - a committed bit to the watermark of its slot
     - +2,521.3
   * - Cache data address to its 30 macros per lookup bank
     - ``l3_hit_q`` to a data macro's address pin
     - +542.8

The ten worst register-to-register endpoints are all in the bank scheduler's
read queues (``count_o`` and ``rd_ptr_q`` of banks 24 to 27), from -329.5 ps to
-286.8 ps, starting at the packer's commit flags. The write port's ready now
comes from flops, so its old path through the stall chain is gone.

The read port's ready depends on the request in the same clock (the check,
the bank choice and the lookup bank's grant), because an idle port is ready
only in the clock its lookup bank grants. With ABC's speed script on the
earlier RTL of the same cache, this path met with +63 ps. With the delay-
targeted pass of the current flow it misses by 1 ps. It must fit the 600 ps
input and 600 ps output budgets together, so it has no margin for wires.

Run time
--------

With the unit hierarchy kept, ABC maps each module on its own, and the small
build's synthesis took 25 minutes with the delay-targeted pass. The speed
script took 1 hour 57 minutes on the same hierarchy on a busy machine, most of
it in the two lookup banks (about 25 minutes each). The earlier flat run of
the large build (about 825,000 gates in one ABC run) did not finish in 95
minutes.

Limits
------

- Nothing is placed, so the slack above has no wire delay and no clock skew.
- The macro Liberty files have one timing view, used at both corners.
- The large build was timed on the RTL before the last scheduler change.
- ``make pnr`` lays out single units only (see the layout notes).
