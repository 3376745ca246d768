Motion-compensation engine test plan
====================================

The engine's testbench (``dv/mc``) drives one of the three wrappers,
``pdl_mc_small``, ``pdl_mc_large`` or ``pdl_mc_dual``, chosen at build time by
``PDL_MC_BUILD_LARGE`` or ``PDL_MC_BUILD_DUAL``. Expected values come from the
engine's reference model (``dv/mc/env/pdl_mc_ref_pkg.sv``), which was written
from the engine's specification without reading the RTL. Where the two
disagree, the specification decides which one is fixed.

Every model is built by Verilator with assertions on and
``--x-assign unique --x-initial unique``, and every run starts from random
initial state (``+verilator+rand+reset+2``) on the seed given in its list.

Testbench
---------

The classes run on the falling clock edge and read what the last rising edge
transferred, as in the frame store's testbench.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Class
     - Job
   * - ``pdl_mc_cmd_driver``
     - Offers queued commands back to back or with random idle clocks, and
       hands each accepted command to the scoreboard.
   * - ``pdl_mc_out_monitor``
     - Drives ``out_ready_i`` with a chosen ready probability and optional
       long holds, and hands every taken beat to the scoreboard.
   * - ``pdl_mc_scoreboard``
     - Asks the model for each accepted command's beats at the geometry and
       bit depth the engine holds, then compares every beat in order, with
       all fields and all 8 samples. It keeps the interrupt and FAIL_ID
       state the model's beats imply, and the command-to-first-beat latency.
   * - ``pdl_mc_read_checker``
     - Rebuilds each pipe's block stream from its ports (block k on the
       pipe's port k mod P/2) and compares it with the model's reads: L0 on
       pipe 0 and L1 on pipe 1 for a bi-predicted command, and the whole of
       a uni-predicted command on one pipe. It runs each time the engine is
       drained, because the pipe of a uni-predicted command is the engine's
       choice and is found by a search over both streams.
   * - ``pdl_mc_port_model``
     - The read ports: fixed, random or ideal latency, random stalls, holds
       of a port for a span of clocks, error answers for chosen blocks, and
       protocol checks (in-flight limit, stable requests, requests inside
       the plane).
   * - ``pdl_mc_apb_driver``
     - APB4 transfers with a chosen strobe, and the PSLVERR each one must
       return.
   * - ``pdl_mc_cmd_gen``
     - Legal random commands: shapes, vectors (a few over the full 16-bit
       range), slots and explicit weights.

The testbench top checks these rules on every clock of every test:

* no port takes a transfer in reset or in the first clock after it, and
  ``pready_o`` is high;
* ``cmd_ready_o`` is low while CTRL.ENABLE is clear, while OrderDepth commands
  are unfinished, and in the access phase of a write to BIT_DEPTH, PIC_WIDTH
  or PIC_HEIGHT;
* a write to BIT_DEPTH, PIC_WIDTH or PIC_HEIGHT is refused while a command is
  unfinished, and a read of STATUS returns IDLE exactly when no command is
  unfinished;
* an output beat is held unchanged until it is taken.

At the end of a test every expected beat must have left the engine, every
block read must have been made, the port model must report no violation and
the model no range or usage error. A test passes only with its ``PASSED``
line.

Running the tests
-----------------

``make test-mc`` builds the three models and runs every line of the lists in
``dv/mc/tests`` on its build. Each line gives the build, the test, the seed,
the clock budget and the status. A budget overrun fails the test. A line whose
status is ``known`` runs but does not fail ``make test-mc``. One line is run
with ``make -C dv/mc run BUILD=<build> TEST=<test> SEED=<seed> BUDGET=<budget>``
and one list with ``make -C dv/mc list LIST=tests/<list>``.

The 109 runs of the lists take about 8 minutes of CPU time after the three
model builds.

The ffmpeg content (testsrc2 and mandelbrot through the noise filter, 8 and
10 bits) is generated at the build's largest picture size before the first
run, and a test crops it at the top left.

Tests
-----

Unless a line says otherwise, a test runs on all three builds, with random
port latency of 1 to 40 clocks, ports ready 75% of clocks, output ready 70%
of clocks and random reference pictures in slots 0 and 1.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test (list)
     - Stimulus and checks
   * - ``mc_smoke`` (smoke)
     - Six 8x8 commands, uni on each list and bi, on ideal ports.
   * - ``mc_shapes_uni``, ``mc_shapes_bi`` (shapes)
     - Every legal W x H from 4 to 64 in steps of 4, uni on L0 and on L1, and
       bi where W x H is at least 64, at random positions and fractions.
   * - ``mc_fractions`` (fractions)
     - All 64 chroma fraction pairs, and with them all 16 luma pairs, on L0,
       L1 and bi, on 16x8 and random shapes.
   * - ``mc_frac_kinds`` (fractions)
     - Bi commands with every pairing of the lists' fraction kinds (integer,
       horizontal only, vertical only, both): all 16 pairings on 8x8, 16x16,
       64x64, 8x64, 64x8 and 12x16, and every bi shape with the pairings in
       turn.
   * - ``mc_tiny`` (fractions)
     - Pictures of 8x8, 16x8, 8x16, 24x16, 40x24, 64x8, 8x64 and 72x40 at
       the build's largest bit depth, so windows are clamped on both sides at
       once and a chroma plane can be a single block, with 150 random
       commands each.
   * - ``mc_far_max`` (fractions)
     - 64x64 bi and 8x4 uni commands at the four corners of the build's
       largest picture, at its largest bit depth, with vectors far outside
       each edge, so block coordinates reach their highest values.
   * - ``mc_full_edges`` (fractions)
     - 1,000 commands on the edges and in the corners of the build's
       largest picture of mandelbrot content, at its largest bit depth, with
       vectors within 32 samples or over the full 16-bit range.
   * - ``mc_far_mv`` (fractions)
     - PUs at the four corners and the centre of a 320x192 picture, with
       vectors from -32768 to 32767 that put the window far outside, just
       outside and inside each edge and corner, then 200 commands with
       vectors drawn over the full 16-bit range.
   * - ``mc_extreme`` (extremes)
     - 0/max checkerboards of squares of 1, 2 and 4 samples, horizontal and
       vertical steps, and the model's widest-predSample patterns, at every
       chroma and luma fraction and at every alignment of the window with
       the pattern, with default weights and with weights, offsets and
       denominators at their extremes. ``mc_extreme10`` is the same at
       10 bits on the large build.
   * - ``mc_depth10`` (extremes)
     - Large build: 10-bit samples at every fraction pair, default and
       explicit weights, then random commands.
   * - ``mc_content`` (extremes)
     - 600 random commands over noisy testsrc2 (slot 0) and mandelbrot
       (slot 1) at the build's largest picture. ``mc_content10`` is the same
       at 10 bits on the large build.
   * - ``mc_errors`` (errors)
     - One error block at a time at the first, middle and last block read of
       each plane and list, on six shapes, each command alone. Then every
       block an error, from a slot with no picture. Flags and status are
       checked beat by beat as the model gives them.
   * - ``mc_errors_traffic`` (errors)
     - 40 error blocks scattered over both slots under 600 random commands.
   * - ``mc_edge_errors`` (errors)
     - Pictures from 8x8 to 128x64 with error blocks in their corners and on
       their last block row, and 250 commands each placed on an edge or in a
       corner, with vectors up to a picture width away or over the full
       16-bit range, so flagged blocks are read through clamped windows.
   * - ``mc_widths`` (order)
     - Widths 12, 24, 48 and 64 at every height, uni and bi, with output
       ready 50% of clocks.
   * - ``mc_order_depth`` (order)
     - 8x4 and 4x8 commands behind an output held for 3,000 clocks, four
       times, until OrderDepth commands are unfinished and the engine must
       hold ``cmd_ready_o`` low. The test fails if OrderDepth is never
       reached.
   * - ``mc_weights`` (weights)
     - Explicit weighting with weights -128, -1, 0, 1, 64, 127 and 255,
       offsets -2048 to 2047 and denominators 0 and 7, on uni and bi
       commands, then default weighting. ``mc_weights10`` is the same at
       10 bits on the large build.
   * - ``mc_illegal`` (illegal)
     - Each legality rule broken alone (size not a multiple of 4, zero,
       above 64, W x H below 32, position not a multiple of 4, PU past the
       right or bottom edge, no list predicting, bi below 64 samples, a
       weight below -128 on a predicting list) between legal commands that
       sit at the edge of each rule. The model's verdict is checked against
       the rule first.
   * - ``mc_backpressure`` (traffic)
     - Output ready 15% and 60% of clocks in turn, with holds of 1,000 to
       3,000 clocks.
   * - ``mc_port_hold`` (traffic)
     - Ideal ports, with one port of each pipe held for 6,000 clocks, as a
       watermark would hold it. No command may finish during the hold, and
       the held command and the 12 behind it all finish after it.
   * - ``mc_port_hold_traffic`` (traffic)
     - A random port held for 2,000 to 5,000 clocks, four times, under 800
       random commands.
   * - ``mc_random`` (traffic)
     - 1,500 commands at the build's largest picture: random shapes, vectors,
       weights, 5% illegal commands and 10 error blocks, with the port
       latency, stalls and output ready redrawn every 300 commands.
       ``mc_random10`` is the same at 10 bits over ffmpeg content on the
       large build.
   * - ``mc_long_latency`` (traffic)
     - 500 random commands at the build's largest picture and bit depth
       with answers 100 to 700 clocks late, ports ready 80% of clocks, four
       port holds of 1,000 to 4,000 clocks and output ready 60% of clocks,
       so every port runs at its limit of 32 reads in flight.
   * - ``mc_soak`` (traffic)
     - Six phases of 400 commands, each with a new picture size (from the
       build's largest down to 64x56), bit depth (8 and 10 in turn on the
       large build), pictures, port timing, error blocks and output ready,
       with port holds of 500 to 3,000 clocks and 5% illegal commands.
   * - ``mc_regs`` (regs)
     - Reset value of every register, refused writes to read-only registers,
       unlisted addresses (refused, read as zero), partial strobes, values
       out of range, the range ends of PIC_WIDTH and PIC_HEIGHT, and no
       command taken while CTRL.ENABLE is clear.
   * - ``mc_regs_header`` (regs)
     - The register header (``sw/pdl_mc_regs.h``, read through DPI-C):
       offsets against the register map, the build's CONFIG value, largest
       picture and bit depth, reset values and FAIL_ID fields, then the
       engine's reset values read at the header's offsets.
   * - ``mc_regs_busy`` (regs)
     - Geometry and bit-depth writes refused while a held port keeps a
       command unfinished, then taken when idle and used by the next
       command, then writes under a stream of commands.
   * - ``mc_counters`` (regs)
     - Every counter but CNT_FETCH_WAIT equal to the testbench's count after
       traffic and after a clear, CNT_OUT_HELD and CNT_COMMANDS read at
       random clocks against the events up to two clocks before the read and
       after the clear, and CNT_FETCH_WAIT rising by at least 1,500 over a
       2,000-clock hold.
   * - ``mc_irq`` (regs)
     - CMD_ERR and READ_ERR, their enables, ``irq_o`` one clock after
       IRQ_ENABLE and IRQ_STATUS change, write-one-to-clear, and FAIL_ID:
       first failure kept, bit 8 clear changes nothing, bit 8 set clears
       VALID only, and the next failure recorded.
   * - ``mc_enable_toggle`` (regs)
     - CTRL.ENABLE cleared for 200 to 1,000 clocks eight times under random
       traffic. Commands already taken finish and none is taken meanwhile.
   * - ``mc_reset`` (reset)
     - Reset four times at random points of a run (once with a port held),
       an APB read whose setup phase is in the first clock after each reset,
       writes to CTRL and PIC_WIDTH whose access phase falls in that clock
       (ignored), then a clean run of 200 commands and CNT_COMMANDS.
   * - ``mc_latency`` (rate)
     - Lone 8x8 commands, uni and bi, on ideal ports.
   * - ``mc_rate_cu8`` to ``mc_rate_cu64`` (rate)
     - Target 1 on the small and large builds, see below.

Seeds
-----

Each run has its own fixed seed, given in its list and repeated here. The
lists are the groups in brackets in the table above (``dv/mc/tests/mc_<group>.list``).

.. list-table::
   :header-rows: 1

   * - Test
     - List
     - small
     - large
     - dual
   * - ``mc_smoke``
     - mc_smoke
     - 2101
     - 2202
     - 2303
   * - ``mc_shapes_uni``
     - mc_shapes
     - 2104
     - 2206
     - 2308
   * - ``mc_shapes_bi``
     - mc_shapes
     - 2105
     - 2207
     - 2309
   * - ``mc_fractions``
     - mc_fractions
     - 2110
     - 2213
     - 2316
   * - ``mc_frac_kinds``
     - mc_fractions
     - 2111
     - 2214
     - 2317
   * - ``mc_far_mv``
     - mc_fractions
     - 2112
     - 2215
     - 2318
   * - ``mc_tiny``
     - mc_fractions
     - 2190
     - 2290
     - 2390
   * - ``mc_far_max``
     - mc_fractions
     - 2195
     - 2295
     - 2395
   * - ``mc_full_edges``
     - mc_fractions
     - 2198
     - 2298
     - 2398
   * - ``mc_extreme``
     - mc_extremes
     - 2119
     - 2221
     - 2326
   * - ``mc_content``
     - mc_extremes
     - 2120
     - 2224
     - 2327
   * - ``mc_extreme10``
     - mc_extremes
     - not run
     - 2222
     - not run
   * - ``mc_depth10``
     - mc_extremes
     - not run
     - 2223
     - not run
   * - ``mc_content10``
     - mc_extremes
     - not run
     - 2225
     - not run
   * - ``mc_errors``
     - mc_errors
     - 2128
     - 2230
     - 2332
   * - ``mc_errors_traffic``
     - mc_errors
     - 2129
     - 2231
     - 2333
   * - ``mc_edge_errors``
     - mc_errors
     - 2199
     - 2299
     - 2399
   * - ``mc_widths``
     - mc_order
     - 2134
     - 2235
     - 2336
   * - ``mc_order_depth``
     - mc_order
     - 2196
     - 2296
     - 2396
   * - ``mc_weights``
     - mc_weights
     - 2137
     - 2238
     - 2340
   * - ``mc_weights10``
     - mc_weights
     - not run
     - 2239
     - not run
   * - ``mc_illegal``
     - mc_illegal
     - 2141
     - 2242
     - 2343
   * - ``mc_backpressure``
     - mc_traffic
     - 2144
     - 2248
     - 2352
   * - ``mc_port_hold``
     - mc_traffic
     - 2145
     - 2249
     - 2353
   * - ``mc_port_hold_traffic``
     - mc_traffic
     - 2146
     - 2250
     - 2354
   * - ``mc_random``
     - mc_traffic
     - 2147
     - 2251
     - 2355
   * - ``mc_soak``
     - mc_traffic
     - 2193
     - 2293
     - 2393
   * - ``mc_long_latency``
     - mc_traffic
     - 2197
     - 2297
     - 2397
   * - ``mc_random10``
     - mc_traffic
     - not run
     - 2291
     - not run
   * - ``mc_regs``
     - mc_regs
     - 2156
     - 2260
     - 2364
   * - ``mc_regs_busy``
     - mc_regs
     - 2157
     - 2261
     - 2365
   * - ``mc_counters``
     - mc_regs
     - 2158
     - 2262
     - 2366
   * - ``mc_irq``
     - mc_regs
     - 2159
     - 2263
     - 2367
   * - ``mc_regs_header``
     - mc_regs
     - 2189
     - 2289
     - 2389
   * - ``mc_enable_toggle``
     - mc_regs
     - 2194
     - 2294
     - 2394
   * - ``mc_reset``
     - mc_reset
     - 2168
     - 2269
     - 2370
   * - ``mc_latency``
     - mc_rate
     - 2171
     - 2276
     - 2381
   * - ``mc_rate_cu8``
     - mc_rate
     - 2172
     - 2277
     - not run
   * - ``mc_rate_cu16``
     - mc_rate
     - 2173
     - 2278
     - not run
   * - ``mc_rate_cu32``
     - mc_rate
     - 2174
     - 2279
     - not run
   * - ``mc_rate_cu64``
     - mc_rate
     - 2175
     - 2280
     - not run

Cover points
------------

The coverage models that ``make test-mc`` runs (see Code coverage) also build
``pdl_mc_coverage``, a class of the environment that watches the command,
output and read-port interfaces. It samples the command bins when a command's
last beat is taken, so a bin counts only commands that the engine finished
and the scoreboard checked. ``make coverage`` lists every bin with its count
and fails on any bin with a count of zero. A bin that the lists do not reach
gets a new line in a list, never a narrower bin.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_shape``
     - Each of the 255 legal PU shapes: the 16 widths crossed with the 15
       heights from 8 to 64 (``x_shape``), and the 15 widths from 8 with
       height 4 (``x_flat_shape``).
     - each legal command that finishes
   * - ``cg_fraction``
     - For L0 and for L1, the luma fraction of each vector component (zero,
       quarter, half, three quarter) and the chroma fraction of each
       component (zero and 1/8 to 7/8), each crossed with the list.
     - each predicting list of a legal command that finishes
   * - ``cg_weighting``
     - Default uni, default bi, explicit uni and explicit bi.
     - each legal command that finishes
   * - ``cg_status``
     - Done, read error and illegal command, from the last beat.
     - every command that finishes
   * - ``cg_read_error``
     - An error block at the first, a middle or the last block read of a
       plane's window, crossed with luma, Cb and Cr.
     - each command that finishes with read-error status, once per plane and
       position of its error blocks
   * - ``cg_out_held``
     - An output beat held by back-pressure for 1 to 15, 16 to 999, and 1,000
       or more clocks.
     - at the end of each run of held clocks
   * - ``cg_port_hold``
     - A request held for 100 clocks on each read port of the build.
     - once per hold
   * - ``cg_order``
     - No command, some, and OrderDepth commands unfinished (the order queue
       full).
     - each change of the count

A block's position is its place in the read order of its window, the raster
of the clamped block range. The position of a window of one block counts as
first. The classes look up error blocks in the model when a command is
accepted, because every test places them before the commands that read them.
A random stall of a port lasts far less than 100 clocks, so ``cg_port_hold``
counts only the holds of the port model.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Finding
     - Tests
   * - MC1
     - ``mc_frac_kinds`` (every bi shape, every pairing of fraction kinds);
       ``mc_fractions`` and ``mc_shapes_bi`` add bi commands at random
       fractions.
   * - MC2
     - ``mc_extreme`` and ``mc_extreme10`` (0/max checkerboards and steps at
       every fraction, widest predSamples, default and explicit weights at
       their extremes, 8 and 10 bits).
   * - MC3
     - ``mc_errors`` (error answers at the first, middle and last block of
       each plane and list) and ``mc_errors_traffic``. The release of a
       slot with reads in flight belongs to the integration test with the
       frame store, which is not part of this testbench.
   * - MC4
     - ``mc_widths`` (widths 12, 24, 48 and 64); the scoreboard checks the
       output order in every test.
   * - MC5
     - ``mc_port_hold`` and ``mc_port_hold_traffic`` (a single engine with a
       read held at its port). The two-engine case on the small frame store
       belongs to the integration test.

Figures
-------

Target 1 is measured by ``mc_rate_cu8`` to ``mc_rate_cu64`` on the small and
large builds (``make test-mc``, or one line with ``make -C dv/mc run``). The
port model accepts every request and answers 8 clocks later, and
``out_ready_i`` stays high. Each partition mode of a CU size runs over 65,536
luma samples of CUs placed in raster order from the top left of the build's
largest picture, so 1,024 CUs of 8x8 and 16 CUs of 64x64. Every PU is
bi-predicted when W x H is at least 64, and uni-predicted on a random list
otherwise, with random non-zero quarter fractions in both directions and
integer parts within 64 samples. Commands are offered back to back. The
figure is the number of clocks from the acceptance of the first command to
the last beat, divided by the luma samples of the CUs. A mode above 0.669
clocks per luma sample fails the test.

The table gives the figures of the run of the lists at the commit that adds
this table, in clocks per luma sample. Both builds gave the same figures to
the third decimal.

.. list-table::
   :header-rows: 1

   * - Mode
     - CU 8
     - CU 16
     - CU 32
     - CU 64
   * - 2Nx2N
     - 0.454
     - 0.266
     - 0.227
     - 0.208
   * - 2NxN
     - 0.329
     - 0.344
     - 0.266
     - 0.227
   * - Nx2N
     - 0.503
     - 0.352
     - 0.227
     - 0.208
   * - NxN
     - not allowed
     - 0.454
     - 0.266
     - 0.227
   * - 2NxnU
     - not allowed
     - 0.344
     - 0.266
     - 0.227
   * - 2NxnD
     - not allowed
     - 0.344
     - 0.266
     - 0.227
   * - nLx2N
     - not allowed
     - 0.442
     - 0.264
     - 0.208
   * - nRx2N
     - not allowed
     - 0.442
     - 0.264
     - 0.208

The command-to-first-beat latency is measured by ``mc_latency`` on ideal
ports, from the clock a lone 8x8 command is accepted to the clock its first
beat is taken, with the engine empty before each command. It has no target.

.. list-table::
   :header-rows: 1

   * - Build
     - Uni, clocks
     - Bi, clocks
   * - small
     - 41 to 43
     - 41 to 44
   * - large
     - 40 to 41
     - 41 to 42
   * - dual
     - 43 to 48
     - 45 to 49

Known issues
------------

No line of the lists is marked ``known`` now.

These parts of the specification are not checked, or only in part:

* The release of a slot while its reads wait (MC3) and two engines sharing
  the small frame store (MC5) need the frame store and belong to the
  integration test.
* CNT_FETCH_WAIT depends on the engine's internals, so it is only checked to
  rise by most of a port hold. The other counters are checked exactly, but no
  test runs long enough to wrap one.
* No test makes an interrupt event and a write-one-to-clear of the same bit
  meet in one clock, or a failed command finish in the clock that clears
  FAIL_ID.VALID.
* A uni-predicted command's pipe is the engine's choice, so the read check
  accepts any placement of the uni commands that explains both pipes'
  streams. Two commands with identical reads can therefore be matched to each
  other's pipe, which the ports cannot tell apart.
