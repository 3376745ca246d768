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

All figures come from ``make synth``, which runs ``syn/synth.sh small`` and
``syn/synth.sh large``. Area is the Liberty area of the cells and macros.
Timing is at the slow corner with ideal clocks and no wire parasitics. The
macro counts in the mapping table were also read from an elaboration of both
builds with the macros defined.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Area (um2)
     - Macro area (um2)
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Failing endpoints
   * - ``pdl_rfc_small``
     - 568,337
     - 83,448
     - 104,115
     - 29,663
     - +368.0
     - 0
     - 0
   * - ``pdl_rfc_large``
     - not finished
     -
     -
     -
     -
     -
     -

The small-build figures were measured on the RTL as it stood before the latest
changes to ``pdl_cmp``, ``pdl_pack``, ``pdl_pwr``, ``pdl_regs``, ``pdl_rc``,
``pdl_rc_ingress`` and ``pdl_rc_bank``, and must be measured again. The large
build has not finished synthesis (see Run time).

Hold is reported as well but means little before the clock tree is built.

Worst paths
-----------

The small build meets 3.0 ns with a worst setup slack of +368 ps. Its
tightest paths are:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Where
   * - ``rd_req_i`` to the read-request counter in ``pdl_regs_cnt``
     - +368
     - The accepted requests are summed without a register (``pdl_rc.sv``
       line 327) and added to a 32-bit counter in the same clock
       (``pdl_regs_cnt.sv`` line 60). The 600 ps input delay is part of it.
   * - ``rd_req_i`` to the reply index in ``pdl_rc_ingress``
     - +500
     - From the request fields into ``rep_idx_q``.
   * - ``l3_hit_q`` to the cache data macro address pins
     - +527
     - Fan-out only. The address mux (``pdl_rc_bank.sv`` line 518) drives
       30 macros (150 fF per address bit), which synthesis leaves unbuffered.
   * - Write arbiter to the write-data register file read address
     - +1,069
     - 36 levels through the bank grant and the address sum
       (``pdl_bsch.sv`` lines 334 to 338).

No path failed in that run, so no case was raised against a unit. Placement
will add wire delay to all of these paths. The counter path is the first
candidate for a register stage, on the summed count in ``pdl_rc`` or on the
increment in ``pdl_regs_cnt``. Either stage makes the counter lag the port by
one clock. The cache data address and enable nets reach 30 macros (35 in the
large build), so the macros of one bank must be placed together or the address
register must be duplicated per column.

Run time
--------

The flow maps the flat design in one ABC run. On the small build, ABC's
speed script took about 50 minutes of the 58-minute synthesis on a shared
machine, with 416,000 gates going in. The large build gives ABC 825,000 gates,
and its run had not finished after 95 minutes. ABC's area script
(``ABC_AREA = 1``) is not an alternative here, because it ran out of memory at
8.6 GB on the small build. Hierarchical synthesis (``SYNTH_HIERARCHICAL = 1``)
was started on the small build but stopped before it finished.

Limits
------

- Nothing is placed, so the slack above has no wire delay and no clock skew.
- The macro Liberty files have one timing view, used at both corners.
- ``make pnr`` has not been run on either build.
