Layout
======

Neither build can go through the layout flow whole on our machines. The
small build synthesizes to 593,102 cells (``make synth-small``), and the flow needs about 18 GB for
60,000 cells on ASAP7. We therefore lay out the frame store unit by unit, and
we run the gate-level checks on a reduced build of the whole block,
``pdl_rfc_layout``. Three units of the small build are run through the flow
on their own, and all three pass. ``pdl_loc_lane`` is run with constraints of
its own (see Units).

``make pnr`` runs three steps for the frame store:

- ``syn/pnr.sh <unit>`` runs the stock OpenROAD flow on ASAP7 to the final
  report with ``syn/config_<unit>.mk`` (on top of ``syn/config_common.mk``)
  and the constraints of synthesis (``syn/constraint.sdc``), then reads the
  sign-off figures with ``syn/pnr_report.py``, for each unit in turn;
- ``syn/synth.sh layout`` synthesizes the reduced build with
  ``syn/config_layout.mk`` and times it at the slow corner, as for the other
  builds (see the synthesis notes);
- ``dv/gate/run.sh`` runs the gate-level checks on that netlist.

Each step fails when its own check fails. ``make pnr`` still runs the
reduced-build steps after a failed unit and fails at the end. The gate-level
checks run only after the reduced build has just passed synthesis, so a
netlist from an earlier run is never checked. The report reader fails as well
on a missing report, a missing figure or a line it cannot parse.

Units
-----

The units run are the compressor (``pdl_cmp``), the power manager
(``pdl_pwr``) and one of the two locator lanes (``pdl_loc_lane``). A unit top
takes its parameter defaults, and for these three they are those of the small
build: ``CfgSmall``, and for the lane the two lanes and four table reads in
flight that ``pdl_loc`` gives it. None of them contains RAM, so their configs
list no macros.

The lookup bank of the cache, the unit with the least timing margin, is run
at the large build's sizes with ``syn/pnr.sh rc_bank``, outside ``make pnr``.
Its top, ``pdl_rc_bank_large``, sets ``CfgLarge`` on ``pdl_rc_bank``, which
holds 35 ``fakeram7_256x32`` data macros in 7 rows of 5 and 16
``fakeregfile_128x64`` tag macros.

A unit is laid out as its own top, with its ports constrained by
``syn/constraint.sdc`` like the ports of the block (600 ps maximum input and
output delay, 50 ps and 0 ps minimum). That budget is tighter than what the
unit sees inside the block for some ports and looser for others, so the
figures are those of the unit, not of the unit in place.

Inside the block every input of a unit is launched by a flop of a
neighbouring unit on the same clock tree. Timed from the ideal clock edge, an
input reaches its flops before their own clock, which arrives one insertion
delay late after clock tree synthesis, and hold repair puts a chain of
buffers on every bit of the wide input buses. ``pdl_loc_lane`` and the lookup
bank are therefore run with ``syn/constraint_unit.sdc``. It sources the
block's constraints and gives the input delays from the clock pin of one of
the unit's own flops (``-reference_pin``, the first flop by name), so an input
arrives one insertion delay plus 50 ps (minimum) or 600 ps (maximum) after
the edge, as it does in the block. ``pdl_cmp`` and ``pdl_pwr`` were run with
``syn/constraint.sdc`` and pass with it.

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

- One full-size lookup bank of the small build (``pdl_rc_bank``, with its 30
  data and 12 tag macros) synthesizes to 62,393 cells in the same flow. The
  lookup bank is run at the large build's sizes instead (see Lookup bank).
- The bank scheduler, the cache ingress and arbiter, and the counters of the
  register block are left out until their current timing changes are in,
  because a layout of the older RTL would not stand.
- The packer, the decompressor lanes, the address-word cache and the rest of
  the register block have not been run, for lack of machine time.

Results
-------

Each column comes from one run of ``syn/pnr.sh <unit>``, the first step of
``make pnr``, with ``NUM_CORES=2`` on a machine shared with other builds.
``pdl_loc_lane`` was run with ``syn/constraint_unit.sdc``, the others with
``syn/constraint.sdc``. A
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
     - 18,711
   * - Utilization
     -
     - 44.4 %
     - 44.9 %
     - 42.3 %
   * - Signal nets without a wire
     - none
     - 0 of 8,590
     - 0 of 17,128
     - 0 of 18,817
   * - Detailed router violations
     - none
     - 0
     - 0
     - 0
   * - Setup, slow corner (WNS, TNS)
     - no negative slack
     - +1,395.3 ps, 0 ps
     - +1,102.7 ps, 0 ps
     - +1,481.1 ps, 0 ps
   * - Hold, slow corner (WNS, TNS)
     - no negative slack
     - +54.7 ps, 0 ps
     - +71.7 ps, 0 ps
     - +63.2 ps, 0 ps
   * - Setup, fast corner (WNS, TNS)
     - no negative slack
     - +1,712.5 ps, 0 ps
     - +1,909.4 ps, 0 ps
     - +1,632.8 ps, 0 ps
   * - Hold, fast corner (WNS, TNS)
     - no negative slack
     - +40.6 ps, 0 ps
     - +33.5 ps, 0 ps
     - +32.5 ps, 0 ps
   * - Run time
     -
     - 109 min
     - 150 min
     - 168 min
   * - Result
     -
     - pass
     - pass
     - pass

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

``pdl_loc_lane`` passes. Its worst setup path runs from ``data_ready_i`` to
``done_o``, inside the 600 ps budgets at both ends. Its worst hold path is at
the fast corner, inside the map (``b_valid_q`` to ``key_valid_o``). Hold
repair found no violation in clock tree synthesis or after global routing, so
the run added no hold buffer. It spent 28 minutes in global routing and 129
minutes in detailed routing, which left 3,222, 318 and 143 violations after
its first three passes and none after the fourth. Its peak memory was 5.8 GB,
in detailed routing. The machine ran at a load of about 20 on 8 cores.

An earlier run of the lane, with ``syn/constraint.sdc``, stopped in clock tree
synthesis, where hold repair reached the flow's buffer limit (``RSZ-0060``,
20 % of the cells) after 3,743 hold buffers. Before repair, 1,300 endpoints
violated hold, by up to 139.2 ps. They are flops loaded straight from the
lane's input ports: the probe data (``now_data_i``) into the probe stage, the
table read responses into the queue entries and the misses into the map's
input FIFO. The 50 ps minimum input delay was taken from the ideal clock edge,
while these flops see the insertion delay of the clock tree. This is why the
lane is run with the unit constraints (see Units).

Lookup bank
-----------

The first run of ``syn/pnr.sh rc_bank`` (``NUM_CORES=4``) is on the RTL from
before the data access change of DR29, so its data macros are still
addressed through the ``l3_hit_q`` multiplexer. It synthesized to 87,966
cells, 51 of them macros, and 28,234 um2. It ran on a machine shared with
other builds at a load of about 20 on 8 cores, where synthesis took 14
minutes, the floorplan 14 minutes and global placement 36 minutes.

After detailed placement, with ideal clocks, the worst setup slack is -68.7
ps, on a path from ``wait_i`` through the delivery scan, the credit check and
the lookup arbiter to ``rep_grant_o``. In clock tree synthesis 17 grant
outputs (``new_grant_o``, ``rep_grant_o``) miss setup by up to 729.1 ps before
repair, and 16 still miss by up to 248.3 ps when setup repair gives up
(``RSZ-0062``). Hold repair then fixes 857 endpoints with 1,660 buffers, the
worst of them at macro inputs, which have a 50 ps hold time. These are paths
from input to output, and the unit constraints give them 600 ps at each end
and, on the input side, the insertion delay of the clock tree. In the block,
``wait_i`` is decoded from the reorder entry state registers of the ingress,
and the grants return to the ingress and on to the read port's ready (+360.8
ps before placement in the large build, ``make synth-large``), so neither end
sees 600 ps. The unit constraints also give the output delays from the ideal
edge, which costs an in-to-out path one insertion delay. A second run needs
port delays taken from the block for these ports and should be made on the RTL
with the DR29 change, once the machine has the memory for it. Until it passes,
the lookup bank is not part of ``make pnr``.

The second run is on the RTL with DR29, and ``syn/constraint_unit.sdc`` now
takes the maximum input delay and both output delays from the same clock pin
as the minimum input delay, so a path into, out of or through the unit is
timed against the clock tree as it is in the block. It ran with
``NUM_CORES=3`` at a load of 12 to 18 on 8 cores. The bank synthesized to
89,405 cells and 28,376 um2. Global placement took 38 minutes, and its peak
memory of 1.8 GB was the run's largest. Detailed placement first failed on
two buffers that the repair had put between the macro columns, with no free
site within its default reach, so ``syn/config_rc_bank.mk`` lets it move a
cell twice as far. After detailed placement, with ideal clocks, setup is met
with +121.3 ps, on the same path from ``wait_i`` to ``rep_grant_o``. Clock
tree synthesis then stopped, because its own detailed placement, which takes
no such setting, found no site for three more buffers between the macros.
This is the best figure after two attempts, and the miss is listed. A third
run would lower the utilization around the macros.

Bank scheduler
--------------

The first run of ``syn/pnr.sh bsch`` lays out the scheduler with the small
build's defaults and the unit constraints. The scheduler synthesizes to
126,801 cells and 16,522 um2, with 8,796 ports. At 40% utilization the die
edge has room for 8,444 pins, so ``syn/config_bsch.mk`` sets 30%. Setup has
+451.7 ps after the floorplan, before placement. After detailed placement it
misses by 113.1 ps (total -18,225.9 ps), on paths from ``bank_on_i`` and from
a bank's read-queue pointer through the issue choice to a bank's access
address (``acc_addr_o``). Clock tree synthesis and its repair then met setup
by +0.4 ps (793 endpoints had failed before the repair) and fixed 32 hold
endpoints with 12 buffers. The run was in global routing when these notes
were written, so it has no routed figures, and at twice the cells that
the flow manages on this machine it may not route here. No second attempt has
been made.

Reduced build
-------------

``pdl_rfc_layout`` is the same RTL as the small build with the parameters
below. Every unit of the small build is kept, and the cache data, tags and
reorder buffers stay on macros. Most reduced values are the least that the
units accept, for the reason given in the table. The build passes the
Verilator lint with the project waivers and slang (``make lint-layout``) and
the Yosys elaboration checks (``make elab-layout``). The ``lint`` and
``elab`` targets cover the shipped builds only.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Reduced
     - Lower limit
   * - Largest picture
     - 1920x1088
     - 256x128
     - the picture of the gate-level test
   * - Write contexts
     - 4
     - 2
     - one context leaves the context index without a bit
   * - Read ports
     - 4
     - 2
     - with one port the counters' bound check is constant, which the lint
       rejects
   * - Banks
     - 28
     - 17
     - the bank index must fill the 5-bit bank field
   * - Lookup banks
     - 2
     - 1
     -
   * - Sets per lookup bank, ways
     - 384, 4
     - 160, 4
     - 160 sets of 26 tag bits keep each way above 4,096 bits, on macros (158
       sets would be the least)
   * - MSHRs per lookup bank
     - 8
     - 8
     - MSHR ids are 3 bits wide
   * - Reorder buffer per port
     - 32
     - 32
     - keeps the reorder data on macros
   * - Address-word cache
     - 128 words
     - 16 words
     - the slot is folded into the upper 4 set bits
   * - Bank read queue
     - 8
     - 2
     - with one entry the queue's bound checks are constant
   * - Packer output queue
     - 8
     - 4
     -

A packer output queue of 3 words also passes the lint, the elaboration
checks and the same tests on the RTL, and would remove one entry. It was
found after the synthesis below and has not been synthesized.

We ran the tests below on the RTL of this build (``make -f dv/tb.mk top-run
BUILD=layout TEST=<name> SEED=<seed> BUDGET=<clocks>``), with the seeds and
budgets of the small build's lists and, for ``rd_errors``, those of
``dv/gate/tests.list``. Three of the failing tests write with contexts that a
two-context build does not have, and they fail in the same way on the first
reduced build described below.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Budget
     - Result
   * - ``rd_errors``
     - 5101
     - 400,000
     - pass in 10,406 clocks
   * - ``wr_commit_rowstart``
     - 1115
     - 13,000
     - pass
   * - ``life_release_order``
     - 5106
     - 100,000
     - pass
   * - ``life_meet_release``
     - 5107
     - 100,000
     - pass
   * - ``cov_release_some_reads``
     - 7102
     - 150,000
     - pass
   * - ``pwr_late_wake``
     - 3101
     - 40,000
     - pass
   * - ``wr_age_reads``
     - 1116
     - 18,000
     - fail, its reads keep the bank busy in less than 90 % of the clocks,
       which the test requires of its own stimulus (it passes with two
       lookup banks, on the first reduced build)
   * - ``rd_dr16``
     - 3111
     - 100,000
     - fail, writes with context 2
   * - ``life_dr3``
     - 5101
     - 100,000
     - fail, writes with context 2
   * - ``life_errors``
     - 5102
     - 100,000
     - fail, writes with context 3

The RAM wrappers map the arrays of this build as follows. The write data of
the bank scheduler (16 x 128) and the address-word cache (two banks of
8 x 128) are under 4,096 bits and stay in flops.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Macro
     - Macros in all
   * - Cache data (one lookup bank)
     - 640 x 160, in three rows of 256 words
     - ``fakeram7_256x32``, 3 rows of 5
     - 15
   * - Cache tags (one per way)
     - 160 x 26
     - ``fakeregfile_128x64``, 2 rows
     - 8
   * - Reorder buffer data (one per port)
     - 32 x 160
     - ``fakeregfile_32x46``, 4 side by side
     - 8

The build was meant to be laid out whole at about 40,000 cells. It
synthesizes to 225,011 cells (31 of them macros), with 31,956 flops and
37,877 um2 of area, of which 8,021 um2 are macros. The first reduced build
(two lookup banks, a 640x368 picture, 32 address words, read queues of 4 and
a packer queue of 8) gave 364,503 cells on older RTL. Most of what remains
is per bank queue, per port or in one lookup bank, lane or datapath that
cannot be made narrower with the configuration fields, so no setting of them
brings the block near 40,000 cells and the reduced build has not been laid
out. These figures come from a run made before the cache data was split into
rows of 256 words, which maps it to ``fakeram7_256x32`` as in the table above.
``syn/synth.sh layout`` has not been run since. The units, with their largest
parts, are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Largest parts (cells)
   * - ``pdl_rc``
     - 64,697
     - 10,412
     - ``pdl_rc_bank`` 37,535, two ``pdl_rc_ingress`` of about 13,600
   * - ``pdl_bsch``
     - 49,936
     - 6,600
     - write pool 21,361, ``pdl_bsch_ret`` 13,546, 17 bank queues and the
       arbiters in the remaining 15,029
   * - ``pdl_loc``
     - 32,283
     - 5,113
     - ``pdl_loc_awc`` 16,467, one ``pdl_loc_lane`` 14,552
   * - ``pdl_pack``
     - 26,106
     - 3,260
     - ``pdl_pack_outq`` 5,604, ``pdl_pack_seq`` 4,139
   * - ``pdl_dcmp``
     - 20,778
     - 3,280
     - one lane
   * - ``pdl_pwr``
     - 13,607
     - 1,094
     - ``pdl_pwr_thresh`` 2,461
   * - ``pdl_regs``
     - 9,747
     - 1,055
     -
   * - ``pdl_cmp``
     - 7,580
     - 1,094
     -
   * - Top level
     - 246
     - 48
     -

Every part in the last column, and every unit but ``pdl_rc`` and
``pdl_bsch``, is under 40,000 cells and could be laid out on its own in the
same way as the compressor.

All figures come from ``syn/synth.sh layout`` (the unit table from
``syn/unit_table.py``), run with ``NUM_CORES=3`` on a shared machine. The
flow's synthesis step took 18 to 23 minutes and the whole script 28 minutes,
with a peak of 1.1 GB. The timing at the slow corner, from the same script
and without wire parasitics, is:

.. list-table::
   :header-rows: 1

   * - Check
     - WNS
     - TNS
     - Failing endpoints
   * - Setup
     - +264.9 ps
     - 0 ps
     - 0
   * - Hold
     - +31.1 ps
     - 0 ps
     - 0

The worst setup path runs from ``rd_req_i`` to ``rd_req_ready_o`` inside the
600 ps input and output budgets. The worst register-to-register path, from
the write pool's drain flags to the read count of one bank queue, has
+493.3 ps.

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

Top-level tests
  Verilator does not take the sequential primitives of the cell models, so
  Yosys writes a model of each cell from its Liberty function, and the
  netlist keeps its hierarchy and cell instances. Cells without a function
  (the clock gates) get no model, and a netlist that used one would fail to
  build. The class-based testbench then runs every test listed in
  ``dv/gate/tests.list`` on the netlist, in the ``layout`` build of the
  testbench, with the macro models, random initial state, and its own
  reference model and checks. The C++ is split into small functions and
  compiled without optimization to keep the compiler's memory and time down.
  The model is built again only when the netlist is newer than it.

Gate-level results
------------------

We ran ``dv/gate/run.sh`` twice on the netlist of ``syn/synth.sh layout``
above, on a shared machine with ``JOBS=2``. The first run built the
Verilator model and ran ``rd_errors``, and the second reused the model and
ran the whole list. The figures are those of the second run, except for the
model build.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Time
     - Peak memory
   * - Reset from X in Icarus
     - pass, 3,852 checks over 428 clocks, ID read correct
     - 41 s to compile, 85 s to run
     - 2.6 GB
   * - Verilator model of the netlist
     - built
     - 35 min (24 min in Verilator, 10 min of C++)
     - 5.4 GB
   * - ``rd_errors`` (seed 5101)
     - pass in 10,406 clocks
     - 4 s
     -
   * - ``wr_commit_rowstart`` (seed 1115)
     - pass in 10,117 clocks
     - 2 s
     -
   * - ``cov_release_some_reads`` (seed 7102)
     - pass in 8,715 clocks
     - 2 s
     -
   * - ``pwr_late_wake`` (seed 3101)
     - pass in 7,811 clocks
     - 3 s
     -
   * - ``life_release_order`` (seed 5106)
     - pass in 33,456 clocks
     - 11 s
     -
   * - ``life_meet_release`` (seed 5107)
     - pass in 32,851 clocks
     - 10 s
     -

Each test ends in the same clock on the netlist as on the RTL of the
reduced build. Verilator keeps its 5.4 GB while the C++ compiles, so the
machine needs about 6 GB free for a run that builds the model. The earlier
attempt, which flattened the netlist of 364,503 cells into generic gates
with Yosys, passed 7 GB before Verilator had read it and was stopped.

The engine
----------

The small build of the engine (``pdl_mc_small``) synthesizes to 504,890
cells (``make synth-mc``), far more than the flow can take on our machines,
so it is laid out unit by unit like the frame store. ``make pnr`` runs its
units after the frame store's steps, with ``syn/pnr.sh mc_<unit>`` for
``mc_cmd``, ``mc_fetch``, ``mc_band``, ``mc_filt``, ``mc_wp``, ``mc_out`` and
``mc_regs``, and then synthesizes the whole engine and runs its gate-level
checks (``syn/synth.sh mc_small`` and ``dv/gate/run_mc.sh``).

One config serves every unit. For a name that starts with ``mc_`` and has no
config of its own, ``syn/pnr.sh`` uses ``syn/config_mc_unit.mk`` and passes
the rest of the name in ``PDL_MC_UNIT``. The config lays out the top
``pdl_mc_<unit>_small``. The parameter defaults of every engine unit are
those of the large build (``McCfgLarge``), so each top sets ``McCfgSmall`` on
its unit as ``pdl_mc_small`` does. ``pdl_mc_out_small`` also gives the output
unit the 8-bit beat (``pdl_mc_beat8_t``). The engine has one fetch unit, band
and filter per pipe, and a fetch unit serves two of the four read ports. The
tops are in no file list.

The settings are those of ``pdl_loc_lane``: the unit constraints
(``syn/constraint_unit.sdc``) at 3.0 ns, hold repaired to 20 ps, and the
sign-off figures of ``syn/pnr_corners.tcl``. The config lists the engine's
register-file macros, as ``syn/config_mc_small.mk`` does. The fetch unit (six
``fakeregfile_64x64`` for the answer queues of its two ports), the filter and
the band use them, and the other units have no RAM.

The units, with their cells in the synthesis of the whole engine, are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Command
     - Laid out
   * - ``pdl_mc_cmd``
     - 21,088
     - ``syn/pnr.sh mc_cmd``
     - yes
   * - ``pdl_mc_fetch`` (one of two)
     - 10,884
     - ``syn/pnr.sh mc_fetch``
     - yes
   * - ``pdl_mc_band`` (one of two)
     - 19,553 (75,501 before its rows moved to register files)
     - ``syn/pnr.sh mc_band``
     - no, not run since its change
   * - ``pdl_mc_filt`` (one of two)
     - 65,101 (116,983 before the constant products)
     - ``syn/pnr.sh mc_filt``
     - no, over 60,000 cells
   * - ``pdl_mc_wp``
     - 59,349
     - ``syn/pnr.sh mc_wp``
     - no, needs about 18 GB
   * - ``pdl_mc_out``
     - 15,957
     - ``syn/pnr.sh mc_out``
     - yes
   * - ``pdl_mc_regs``
     - 1,558
     - ``syn/pnr.sh mc_regs``
     - yes

The band and the filter changed in the same landing as these runs, and the
band has not been run since. A filter, at about 65,000 cells, is still over
the 60,000 cells the flow can take on our machines. The weighting unit was
not run because the machine was shared with two other layouts and could not
spare its memory. ``make pnr`` therefore fails at these three units.

Engine results
--------------

Each column comes from one run of ``syn/pnr.sh mc_<unit>`` with
``NUM_CORES=2``, on the RTL as it stood before the band and filter changes,
on a machine shared with two other layouts (a load of 9 to 18 on 8 cores).
The figures are read as for the frame store's units.

.. list-table::
   :header-rows: 1

   * - Figure
     - Pass criterion
     - ``pdl_mc_cmd``
     - ``pdl_mc_out``
     - ``pdl_mc_regs``
   * - Command
     -
     - ``syn/pnr.sh mc_cmd``
     - ``syn/pnr.sh mc_out``
     - ``syn/pnr.sh mc_regs``
   * - Cells after synthesis
     -
     - 21,003
     - 14,975
     - 1,574
   * - Standard cells after layout
     -
     - 22,021
     - 13,243
     - 2,096
   * - Utilization
     -
     - 41.2 %
     - 40.5 %
     - 45.7 %
   * - Signal nets without a wire
     - none
     - 0 of 21,030
     - 0 of 12,479
     - 0 of 1,994
   * - Detailed router violations
     - none
     - 0
     - 0
     - 0
   * - Setup, slow corner (WNS, TNS)
     - no negative slack
     - +1,349.5 ps, 0 ps
     - +1,241.1 ps, 0 ps
     - +1,072.5 ps, 0 ps
   * - Hold, slow corner (WNS, TNS)
     - no negative slack
     - +79.0 ps, 0 ps
     - +50.0 ps, 0 ps
     - +69.1 ps, 0 ps
   * - Setup, fast corner (WNS, TNS)
     - no negative slack
     - +1,690.7 ps, 0 ps
     - +1,553.9 ps, 0 ps
     - +1,480.9 ps, 0 ps
   * - Hold, fast corner (WNS, TNS)
     - no negative slack
     - +46.1 ps, 0 ps
     - +48.4 ps, 0 ps
     - +37.1 ps, 0 ps
   * - Run time
     -
     - 144 min
     - 104 min
     - 13 min
   * - Peak memory
     -
     - 6.8 GB
     - 4.9 GB
     - 1.4 GB
   * - Result
     -
     - pass
     - pass
     - pass

The cell counts after synthesis differ a little from those of the whole
engine, because each unit is synthesized alone with its own ports. Hold
repair found no violation in clock tree synthesis or after global routing in
any of the three runs, so none of them has a hold buffer. The peak memory is
that of detailed routing.

``pdl_mc_cmd`` passes. Its worst setup path runs from the read pointer of
pipe 0's job queue to ``job_o``. Its worst hold path is at the fast corner,
from the second command stage (``cmd2_q``) into the third job stage
(``jobs3_q``). The run spent 20 minutes in global routing and 110 minutes in
detailed routing, which left 3,607, 259, 70, 5 and 5 violations after its
first five passes and none after the sixth.

``pdl_mc_out`` passes. Its worst setup path runs from ``order_i`` to
``out_o``, inside the 600 ps budgets at both ends. Its worst hold path is at
the fast corner, on the error flag of the output unit (``err_seen_q``). The
run spent 20 minutes in global routing and 71 minutes in detailed routing,
which left 1,786, 161, 27 and 1 violations after its first four passes and
none after the fifth.

``pdl_mc_regs`` passes. Its worst setup path runs from ``paddr_i`` through
the read multiplexer to ``prdata_o``, inside the 600 ps budgets at both ends.
Its worst hold path is at the fast corner, on an interrupt status bit
(``irq_status_q``). Detailed routing took 8 minutes and left 311, 9 and 7
violations after its first three passes and none after the fourth.

``pdl_mc_fetch`` (one fetch unit with its two ports, ``syn/pnr.sh
mc_fetch``) also passes, in a run started later on the same RTL. It
synthesized to 10,960 cells and has 13,175 standard cells and 6 register
files after layout, at 42.4% utilization. Every one of its 12,975 signal nets
is routed and the router left no violation. Setup has +1,484.4 ps and hold
+49.0 ps at the slow corner, +1,644.3 ps and +18.4 ps at the fast corner,
with no negative total. Clock tree synthesis fixed 232 hold endpoints with 436
buffers, most of them at the register files' inputs. Its worst setup path runs
from a port's answer queue read pointer to a register file, and its worst
hold path from ``rd_rsp_i`` to ``read_errors_o``. The run took 66 minutes,
with a peak of 5.7 GB in detailed routing.

Engine gate-level checks
------------------------

``dv/gate/run_mc.sh`` takes the netlist of ``syn/synth.sh mc_small``
(``1_2_yosys.v``) and runs the same two checks as ``dv/gate/run.sh``.

Reset from X
  ``dv/gate/pdl_gate_mc_reset_tb.sv`` runs the netlist in Icarus with the
  ASAP7 RVT cell models and the macro models. Every flop starts at X,
  ``rst_ni`` starts at X and is then held low for 8 clocks, every data input
  stays X, every valid and select stays low, and the read ports and the
  output are always ready. Up to the first edge after reset, every port must
  be closed. From then on, for 400 clocks and through the APB accesses below,
  every control output must be 0 or 1 at every clock: ``cmd_ready_o``,
  ``rd_req_valid_o``, ``rd_rsp_ready_o``, ``out_valid_o``, ``pready_o``,
  ``pslverr_o`` and ``irq_o``. ``pready_o`` must stay high and, while no
  command has been given, no read request or beat may be sent. Reads of ID,
  CONFIG, CTRL, STATUS, BIT_DEPTH, PIC_WIDTH and PIC_HEIGHT must return their
  reset values for the small build (``CONFIG`` 0x0000_0004, 1920 by 1088),
  and ``cmd_ready_o`` must rise within 16 clocks of a write that sets
  CTRL.ENABLE.

Top-level test
  The engine testbench (``dv/mc``) is built on the netlist with the cell
  models written by Yosys from the Liberty files, as for the frame store.
  Its files and Verilator options are read from ``dv/mc/Makefile``, and the
  netlist takes the place of ``rtl/pdl_mc_small.f``. It runs the tests in
  ``dv/gate/mc_tests.list`` (``mc_smoke``, seed 2101) with its own reference
  model and checks.

We ran the reset check of ``dv/gate/run_mc.sh`` (its Icarus step, with the
same commands) on the netlist of ``syn/synth.sh mc_small``, run on the RTL as
it stood before the band and filter changes (504,890 cells). The top-level
test has not been run on a netlist. Its Verilator model took 5.4 GB for the
225,011 cells of the frame store's reduced build, and this netlist is more
than twice that size, more than the machine could spare beside the layouts.
Its steps were tried with the RTL of the small build in place of the netlist,
where ``mc_smoke`` passes in 199 clocks.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Time
     - Peak memory
   * - Reset from X in Icarus
     - pass, 3,150 checks over 451 clocks, all seven register reads correct
     - 83 s to compile, 136 s to run
     - 5.5 GB
   * - ``mc_smoke`` (seed 2101) on the netlist
     - not run
     -
     -
