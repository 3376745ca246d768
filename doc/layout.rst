Layout
======

Neither build can go through the layout flow whole on our machines. The
small build synthesizes to 568,000 cells, and the flow needs about 18 GB for
60,000 cells on ASAP7. We therefore lay out the frame store unit by unit, and
we run the gate-level checks on a reduced build of the whole block,
``pdl_rfc_layout``. So far one unit has been laid out, the compressor
(``pdl_cmp``) of the small build.

``make pnr`` runs three steps:

- ``syn/pnr.sh cmp`` runs the stock OpenROAD flow on ASAP7 to the final
  report with ``syn/config_cmp.mk`` (on top of ``syn/config_common.mk``) and
  the constraints of synthesis (``syn/constraint.sdc``), then reads the
  sign-off figures with ``syn/pnr_report.py``;
- ``syn/synth.sh layout`` synthesizes the reduced build with
  ``syn/config_layout.mk`` and times it at the slow corner, as for the other
  builds (see the synthesis notes);
- ``dv/gate/run.sh`` runs the gate-level checks on that netlist.

Each step fails when its own check fails. The report reader fails as well on
a missing report, a missing figure or a line it cannot parse.

Units
-----

A unit is laid out as its own top, with the configuration of the small build
and with its ports constrained by ``syn/constraint.sdc`` like the ports of the
block (600 ps maximum input and output delay, 50 ps and 0 ps minimum). That
budget is tighter than what the unit sees inside the block for some ports and
looser for others, so the figures are those of the unit, not of the unit in
place.

The flow settings are those of synthesis, with hierarchical synthesis, and in
addition:

- hold is repaired to 20 ps above zero (``HOLD_SLACK_MARGIN``), because the
  repair sees estimated wires and the final report reads the routed
  parasitics;
- ``syn/pnr_corners.tcl`` runs at the end of the flow's final report, after
  extraction, and writes the worst and total negative slack for setup and hold
  at each corner and the number of signal nets that have no wire.

``syn/pnr_report.py`` takes these figures, and the router's violation count
from the flow's metrics, and fails unless:

- every signal net is routed;
- the detailed router leaves no violation;
- no setup or hold slack is negative at the slow (WC) or the fast (BC) corner.

It also checks that the flow's own worst setup and hold slack equal the worst
of the two corners.

One full-size lookup bank of the cache (``pdl_rc_bank`` of the small build,
with its 30 data and 12 tag macros) synthesizes to 62,393 cells in the same
flow. At that size a layout run takes several hours and about 18 GB, so it
has not been laid out.

Results
-------

All figures come from ``make pnr`` (``syn/pnr.sh cmp``), run once with
``NUM_CORES=4`` on a shared machine. They, and every figure of the reduced
build below, were measured on the RTL as it stood before the latest changes
to ``pdl_cmp``, ``pdl_pack``, ``pdl_bsch``, ``pdl_pwr`` and ``pdl_rfc``, and
must be measured again. The sign-off figures are read from the routed design
with extracted parasitics.

.. list-table::
   :header-rows: 1

   * - ``pdl_cmp``
     - Figure
     - Result
   * - Cells after synthesis
     - 6,336
     -
   * - Standard cells after layout
     - 7,473
     -
   * - Utilization
     - 44.6 %
     -
   * - Signal nets without a wire
     - 0 of 7,176
     - pass
   * - Detailed router violations
     - 0
     - pass
   * - Setup, slow corner (WNS, TNS)
     - +1,133.3 ps, 0 ps
     - pass
   * - Hold, slow corner (WNS, TNS)
     - +44.5 ps, 0 ps
     - pass
   * - Setup, fast corner (WNS, TNS)
     - +1,508.0 ps, 0 ps
     - pass
   * - Hold, fast corner (WNS, TNS)
     - +37.2 ps, 0 ps
     - pass

The worst setup path runs from ``out_ready_i`` to ``beat_accepted_o``
through the unit, inside the 600 ps input and 600 ps output budgets. The run
took 57 minutes: 21 minutes from synthesis to global routing, and most of the
rest in detailed routing, which needed several passes to clear 1,587
violations left by its first pass.

Reduced build
-------------

``pdl_rfc_layout`` is the same RTL as the small build with the parameters
below. Every unit and every kind of RAM macro of the small build is kept.
It passes the Verilator lint with the project waivers and slang
(``make lint-layout``) and the Yosys elaboration checks (``make
elab-layout``). The ``lint`` and ``elab`` targets cover the shipped builds
only.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Reduced
     - Note
   * - Largest picture
     - 1920x1088
     - 640x368
     -
   * - Write contexts
     - 4
     - 2
     -
   * - Read ports
     - 4
     - 2
     -
   * - Banks
     - 28
     - 17
     - the fewest whose index fills the 5-bit bank field, which the lint needs
   * - Sets per lookup bank
     - 384
     - 160
     - the fewest that keep the tags above 4,096 bits, on macros
   * - Lookup banks, ways, MSHRs per bank
     - 2, 4, 8
     - 2, 4, 8
     - MSHR ids are 3 bits wide
   * - Reorder buffer per port
     - 32
     - 32
     - keeps the reorder data on macros
   * - Address-word cache
     - 128 words
     - 32 words
     -
   * - Bank read queue
     - 8
     - 4
     -

Bank size, picture slots and every format constant are those of the small
build. The RAM wrappers map its arrays as follows.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Macro
     - Macros in all
   * - Cache data (one per lookup bank)
     - 640 x 160
     - ``fakeram7_128x64``, 5 rows of 3
     - 30
   * - Cache tags (one per way)
     - 160 x 26
     - ``fakeregfile_128x64``, 2 rows
     - 16
   * - Reorder buffer data (one per port)
     - 32 x 160
     - ``fakeregfile_32x46``, 4 side by side
     - 8
   * - Write data
     - 136 x 128
     - ``fakeregfile_128x64``, 2 rows of 2
     - 4

The reduced build was meant to be laid out whole at about 40,000 cells, but
it synthesizes to 364,503 cells (50,812 flops, 64,092 um2 with the macros).
Most of the logic is per lane, per bank queue or per port, and a lane, a
bank queue and a port cannot be reduced below one, so no setting of the
configuration brings the block near 40,000 cells. The units, with the cells
of their submodules, are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells per instance
     - Cells in all
   * - ``pdl_rc`` (two ``pdl_rc_bank`` of 36,490, two ``pdl_rc_ingress`` of 19,696)
     - 1
     - 112,256
     - 112,256
   * - ``pdl_bsch`` (``pdl_bsch_ret`` 20,962, 17 bank queues)
     - 1
     - 73,641
     - 73,641
   * - ``pdl_loc`` (``pdl_loc_awc`` 35,256, two ``pdl_loc_lane`` of 17,678)
     - 1
     - 72,449
     - 72,449
   * - ``pdl_dcmp`` (two lanes of about 22,300)
     - 1
     - 44,648
     - 44,648
   * - ``pdl_pack``
     - 1
     - 30,745
     - 30,745
   * - ``pdl_pwr``
     - 1
     - 12,739
     - 12,739
   * - ``pdl_regs``
     - 1
     - 11,315
     - 11,315
   * - ``pdl_cmp``
     - 1
     - 6,430
     - 6,430

Cell counts come from the flow's synthesis report of this build
(``syn/config_layout.mk``), which took 45 minutes with ``NUM_CORES=4`` on a
shared machine. That run was the flow's ``synth`` step alone, with the same
configuration that ``syn/synth.sh layout`` uses. The script itself, with its
RAM check and its timing report, has not been run on this build. In this build every lane, bank, port and queue
unit is under 40,000 cells and can be laid out on its own in the same way as
the compressor.

Gate-level checks
-----------------

``dv/gate/run.sh`` takes the synthesized netlist of the reduced build
(``1_2_yosys.v``) and runs two checks.

Reset from X
  ``dv/gate/pdl_gate_reset_tb.sv`` runs the netlist in Icarus with the ASAP7
  RVT cell models and the macro models of ``syn/macros``. Every flop starts at
  X, ``rst_ni`` starts at X and is then held low for 8 clocks, every data input
  stays X and every valid and select stays low. Bank power acknowledges follow
  their requests 6 clocks later. In reset, every port must be closed and every
  bank unpowered and idle. From reset on, for 400 clocks and through one APB
  read of the ID register, every control output must be 0 or 1 at every clock:
  ``wr_ready_o``, ``rd_req_ready_o``, ``rd_rsp_valid_o``, the enable and write
  enable of every bank request, ``bank_pwr_req_o``, ``pready_o``,
  ``pslverr_o`` and ``irq_o``. The ID read must return its reset value.

One top-level test
  Yosys replaces each cell by its Liberty function and flattens the netlist,
  because Verilator does not take the sequential primitives of the cell
  models. The class-based testbench then runs the test named in
  ``dv/gate/tests.list`` on it, in the ``layout`` build of the testbench, with
  the macro models and random initial state.

Gate-level results
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run time
   * - Reset from X in Icarus
     - pass, 3,852 checks over 428 clocks, ID read correct
     - 3 min to compile, 8 min to run
   * - ``rd_errors`` (seed 5101) in Verilator
     - not run
     -

Both were run on the netlist from the flow's synthesis of ``pdl_rfc_layout``
with ``syn/config_layout.mk``, on a shared machine. Verilator needed more than
7 GB for the flattened netlist of 364,503 cells before it had finished
reading it, and it was stopped to keep the machine usable for other runs, so
the top-level test has not run on the netlist. The same test passes on the
RTL of this build (``make -f dv/tb.mk top-run BUILD=layout TEST=rd_errors
SEED=5101 BUDGET=400000``).
