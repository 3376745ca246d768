pdl_mc on the frame store
=========================

The integration testbench in ``dv/int`` connects the motion-compensation
engine to the read ports of the frame store and checks every predicted sample.
The reference pictures are written through the frame store's write port, and
the engine predicts from what the frame store returns. Both sides keep their
own testbench classes. The frame store's bank models, APB driver, write driver,
reference model and scoreboard come from ``dv/env``, and the engine's reference
model, command driver, output scoreboard and read-order checker come from
``dv/mc/env``.

Builds
------

.. list-table::
   :header-rows: 1

   * - Build
     - Frame store
     - Engines
     - Bit depth of the tests
   * - ``small``
     - ``pdl_rfc_small``
     - one ``pdl_mc_small`` on ports 0 to 3
     - 8
   * - ``large``
     - ``pdl_rfc_large``
     - one ``pdl_mc_large`` on ports 0 to 7
     - 10
   * - ``dual``
     - ``pdl_rfc_small``
     - two ``pdl_mc_dual``, on ports 0 and 1 and on ports 2 and 3
     - 8

Engine and frame store share the clock and the reset.

Checks
------

We check each run at three places:

* Every output beat equals the engine model's beat, field by field. The engine
  model holds a copy of each reference picture, and we compare that copy with
  every block the frame store's model took at the write port.
* Every answer of the frame store equals its own model: the samples last
  written at that position, or an error when the slot is not ALLOCATED at
  acceptance. No read may be accepted in a CTU row at or beyond the committed
  rows. The port monitor also counts the clocks in which a read waits in a row
  that is not committed, per slot.
* Each engine's block reads follow the specified read order and port
  striping, and its counters, interrupt status and FAIL_ID agree with the
  scoreboard and the port monitor. The frame store's layout, counters and
  interrupt flags are checked as in its own tests.
* On every read port, requests and answers are held until taken, and nothing
  moves in reset or in the first clock after it.

The pictures are ffmpeg's mandelbrot and testsrc2, both through the noise
filter, made at test time at the frame store's largest size and cropped. The
CTU size is 64.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - What it does
   * - ``int_trace_smooth``
     - small, large
     - The frame store's smooth bi-predicted motion trace (8x8 and 16x16 PUs,
       vectors within 64 samples, global motion with local variation) over a
       whole 640x360 reference pair, one command per PU, output ready 85% of
       clocks.
   * - ``int_trace_random``
     - small, large
     - The same walk with independent random vectors, a fifth of the PUs
       uni-predicted and 30% with explicit weights at random values.
   * - ``int_watermark``
     - small, large
     - 400 random commands over two pictures, one of which has only CTU rows 0
       and 1 committed. The engine must stop at a read of a later row, and
       every command must complete after the rest of the picture is written.
   * - ``int_release``
     - small, large
     - A 64x64 bi-predicted command whose L0 window lies in uncommitted rows,
       and a uni-predicted command of the same slot behind it, wait at the
       watermark when the slot is released. Each of their reads of that slot
       must be answered with an error, so every beat of both commands is
       flagged and both end with status 1 (read error). A command of the other
       picture behind them completes clean, and a command sent after the
       release gets errors too.
   * - ``int_release_in_flight``
     - small, large
     - A 64x64 bi-predicted command reads L0 from a finished picture while the
       output is held, so the engine stops fetching part of the way through
       the PU, and the L0 slot is released there. The L0 reads after the
       release must be answered with errors, so the early beats leave
       unflagged and later ones are flagged, and the command ends with
       status 1. The failing reads are taken from the port monitor
       afterwards, and the kept beats are then compared with the model's.
   * - ``int_two_engines``
     - dual
     - Engine 0 waits at the watermark of a picture that the write port is
       still writing, while engine 1 completes 400 random commands on a
       finished picture. Engine 0 then completes once its row is committed.
   * - ``int_trace_full``
     - small, large
     - Target 2 below.

In ``int_release`` the set of failing reads is known in advance, because
every read of the released slot is still held when the release takes effect.
In ``int_release_in_flight`` it is known only after the run. Each L0 block of
that PU is read once, so the blocks answered with errors fix the expected
beats exactly.

Target 2
--------

Over CTU rows 1 to 4 (luma lines 64 to 319), the engine predicts the smooth
trace from a full-size reference pair. Only the reference rows that the
windows of the band can reach (rows 0 to 5) are written, because reads below
the committed rows are served while later rows are not yet written. The
output is never held. The clocks run from the first command offered to the
last beat taken. The share is 5.55 M clocks per picture (333 MHz at 60
pictures per second) times 256 over the picture height, and the test fails
above it.

.. list-table::
   :header-rows: 1

   * - Build
     - Pair
     - Clocks
     - Share
     - Lookups per clock
     - Bank word reads
     - Make target
   * - small
     - 1920x1080, 8 bit
     - 284,617 (21.6% of the share)
     - 1,315,555
     - 1.33
     - 194,473 (6,111 table, 188,362 data)
     - ``make test-int-target``
   * - large
     - 3840x2160, 10 bit
     - 455,377 (69.2% of the share)
     - 657,777
     - 1.67
     - 441,918 (12,101 table, 429,817 data)
     - ``make test-int-target``

Lookups per clock are the frame store's CNT_HITS and CNT_MISSES over the
clocks of the band. Bank word reads are the words read at the bank ports
during the band, which also equal CNT_TABLE_READS and CNT_DATA_READS.

The 640x360 trace runs of ``make test-int`` report the same figures for
information, with the output ready 85% of clocks: 0.572 clocks per luma
sample on the small build and 0.450 on the large build with the smooth trace,
0.826 and 0.634 with random vectors.

Running
-------

* ``make test-int`` runs ``dv/int/tests/int_tests.list`` on the three builds.
* ``make test-int-target`` runs ``dv/int/tests/int_target.list``, which is
  outside CI because it takes about one minute on the small build and two on
  the large one.
* One run: ``make -C dv/int run BUILD=small TEST=int_release SEED=5104 BUDGET=120000``.

Seeds and clock budgets are in the lists. Each model takes about 8 minutes to
compile on a loaded machine.
