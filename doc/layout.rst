Layout
======

Neither build can go through the layout flow whole on our machines. The
small build synthesizes to 568,000 cells, and the flow needs about 18 GB for
60,000 cells on ASAP7. We therefore lay out the frame store unit by unit, and
we run the gate-level checks on a reduced build of the whole block,
``pdl_rfc_layout``. Three units of the small build go through the flow on
their own (``pdl_cmp``, ``pdl_pwr`` and ``pdl_loc_lane``).

``make pnr`` runs three steps:

- ``syn/pnr.sh <unit>`` runs the stock OpenROAD flow on ASAP7 to the final
  report with ``syn/config_<unit>.mk`` (on top of ``syn/config_common.mk``)
  and the constraints of synthesis (``syn/constraint.sdc``), then reads the
  sign-off figures with ``syn/pnr_report.py``, for each unit in turn;
- ``syn/synth.sh layout`` synthesizes the reduced build with
  ``syn/config_layout.mk`` and times it at the slow corner, as for the other
  builds (see the synthesis notes);
- ``dv/gate/run.sh`` runs the gate-level checks on that netlist.

Each step fails when its own check fails. The report reader fails as well on
a missing report, a missing figure or a line it cannot parse.

Units
-----

The units run are the compressor (``pdl_cmp``), the power manager
(``pdl_pwr``) and one of the two locator lanes (``pdl_loc_lane``). A unit top
takes its parameter defaults, and for these three they are those of the small
build: ``CfgSmall``, and for the lane the two lanes and four table reads in
flight that ``pdl_loc`` gives it. None of them contains RAM, so their configs
list no macros.

A unit is laid out as its own top, with its ports constrained by
``syn/constraint.sdc`` like the ports of the block (600 ps maximum input and
output delay, 50 ps and 0 ps minimum). That budget is tighter than what the
unit sees inside the block for some ports and looser for others, so the
figures are those of the unit, not of the unit in place.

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
of the two corners, and it reports the cell count of the flow's synthesis
report.

The other units of the small build have not been laid out:

- One full-size lookup bank of the cache (``pdl_rc_bank``, with its 30 data
  and 12 tag macros) synthesizes to 62,393 cells in the same flow. At that
  size a layout run takes several hours and about 18 GB.
- The bank scheduler, the cache ingress and arbiter, and the counters of the
  register block are left out until their current timing changes are in,
  because a layout of the older RTL would not stand.
- The packer, the decompressor lanes, the address-word cache and the rest of
  the register block have not been run, for lack of machine time.

Results
-------

Each column comes from one run of ``syn/pnr.sh <unit>``, the first step of
``make pnr``, with ``NUM_CORES=2`` on a machine shared with other builds. A
change to a unit or to the package needs a new run. The sign-off figures are
read from the routed design with extracted parasitics. Cells after synthesis
are the total of the flow's synthesis report, and standard cells after layout
the count of its final report.

.. list-table::
   :header-rows: 1

   * - Figure
     - Pass criterion
     - ``pdl_cmp``
     - ``pdl_pwr``
     - ``pdl_loc_lane``
   * - Command
     -
     - ``syn/pnr.sh cmp``
     - ``syn/pnr.sh pwr``
     - ``syn/pnr.sh loc_lane``
   * - Cells after synthesis
     -
     - 7,649
     - 14,532
     - 17,367
   * - Standard cells after layout
     -
     - 9,023
     - 17,761
     - not reached
   * - Utilization
     -
     - 44.4 %
     - 44.9 %
     - not reached
   * - Signal nets without a wire
     - none
     - 0 of 8,590
     - 0 of 17,128
     - not reached
   * - Detailed router violations
     - none
     - 0
     - 0
     - not reached
   * - Setup, slow corner (WNS, TNS)
     - no negative slack
     - +1,395.3 ps, 0 ps
     - +1,102.7 ps, 0 ps
     - not reached
   * - Hold, slow corner (WNS, TNS)
     - no negative slack
     - +54.7 ps, 0 ps
     - +71.7 ps, 0 ps
     - not reached
   * - Setup, fast corner (WNS, TNS)
     - no negative slack
     - +1,712.5 ps, 0 ps
     - +1,909.4 ps, 0 ps
     - not reached
   * - Hold, fast corner (WNS, TNS)
     - no negative slack
     - +40.6 ps, 0 ps
     - +33.5 ps, 0 ps
     - not reached
   * - Run time
     -
     - 109 min
     - 150 min
     - 14 min, stopped
   * - Result
     -
     - pass
     - pass
     - fail, stopped in clock tree synthesis

``pdl_cmp`` passes. Its worst setup path runs from ``out_ready_i`` into the
output skid register (``skid_beat_q``), inside the 600 ps input budget. Its
worst hold path is at the fast corner, from ``in_beat_i`` into the first
sample register (``samples_a_q``). The run spent 12 minutes in global routing
and 84 minutes in detailed routing, which left 1,178, 179 and 94 violations
after its first three passes and none after the fourth. Its peak memory was
3.2 GB, in detailed routing.

``pdl_pwr`` passes. Its worst setup path runs from the read pointer of the
take FIFO to the registered take response (``take_rsp_o``). Its worst hold
path is at the fast corner, inside the threshold stages (``product_q`` to
``threshold_q``). The run spent 21 minutes in global routing and 106 minutes
in detailed routing, which left 2,200, 395, 245 and 4 violations after its
first four passes and none after the fifth. Its peak memory was 5.2 GB, in
detailed routing.

``pdl_loc_lane`` fails. The flow stops in clock tree synthesis, where hold
repair reaches the flow's buffer limit (``RSZ-0060``, 20 % of the cells) after
3,743 hold buffers. Before repair, 1,300 endpoints violate hold, by up to
139.2 ps (the worst of both corners, with estimated wires). They are flops
loaded straight from the lane's input ports: the probe data (``now_data_i``)
into the probe stage, the table read responses into the queue entries and the
misses into the map's input FIFO. The 50 ps minimum input delay is taken from
the ideal clock edge, while these flops see the insertion delay of the clock
tree, so each bit of the wide input buses needs its own chain of hold buffers.
Inside the block the same inputs are launched by flops on the same clock tree.
No flow setting has been changed for this yet, so the lane has no routed
figures.

Every figure of the reduced build below was measured on the RTL as it stood
before the latest changes to ``pdl_cmp``, ``pdl_pack``, ``pdl_bsch``,
``pdl_pwr`` and ``pdl_rfc``, and must be measured again.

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
