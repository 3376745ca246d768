Test plan
=========

Every test checks itself against expected values that come from the reference
model (``dv/env/pdl_ref_model.sv``) or from a model written for its unit
testbench, never from the design. Tests run with assertions on, from random
initial state, on the fixed seeds of their test list. ``make test`` runs the
unit testbenches and the top-level lists on both builds, except the lines
marked long, which ``make test-long`` runs outside CI (see Long runs).

Top-level tests
---------------

The top-level testbench drives ``pdl_rfc`` of one build against bank models
with a 2-clock read latency and a wake time drawn from 0 to 4,096 clocks,
unless a test fixes it. The scoreboard checks every read response, in order
per port, against the samples last written at that position. At the end of a
test that writes pictures, every committed bank word is compared with the
model's layout, the chains read from the picture table are checked for
exclusive ownership, the raised interrupt bits are compared with those the
test expects, CNT_WR_BEATS and CNT_WORD_WRITES are compared with the port and
bank counts, and every slot is released until no bank is powered.

Each line of a list gives the build, the test, the seed, the clock budget and
the status. A budget overrun fails the test. A line whose status is ``known``
runs but does not fail ``make test``. No line of the lists has that status
now. A line may end with the word ``long`` after its status, and then it runs
in ``make test-long`` instead of ``make test``. A line without the word runs in
CI, so a new line joins CI unless it is marked. One line is run with
``make -f dv/tb.mk top-run BUILD=<build> TEST=<test> SEED=<seed> BUDGET=<budget>``.

Write path
~~~~~~~~~~

These tests are in ``top_tests.list``. Every one runs on both builds except
``wr_full_size``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``wr_ctu16_testsrc``
     - One picture at CTU 16 from noisy testsrc2 content (1920x1080 8-bit
       small, 1280x720 10-bit large), every context, rows dealt round robin.
   * - ``wr_ctu32_mandel``
     - The same at CTU 32 with mandelbrot content, rows in random order.
   * - ``wr_ctu64_mixed``
     - CTU 64, 8-bit mixed content of flat, image and full-range blocks,
       random row order, with junk in the sample bits above the depth.
   * - ``wr_partial_right``
     - 1000x520 at CTU 64, so the last CTU column and row are partial and
       take fillers.
   * - ``wr_flat``
     - 640x360 of flat blocks (R = 0) at CTU 32.
   * - ``wr_full_range``
     - Full-range blocks at CTU 16 (1920x1080 small, 2560x1440 10-bit large),
       so every block is larger than the raw block.
   * - ``wr_full_size``
     - Large build only: 3840x2160 10-bit mandelbrot at CTU 64, the one
       full-size picture of the large build.
   * - ``wr_straddle``
     - One context writes rows whose last block crosses a page and a bank
       boundary (512x1088 small, 3840x640 large).
   * - ``wr_alternate``
     - Each context alternates between the rows of two pictures, so it
       abandons its open page at every switch.
   * - ``wr_out_of_order``
     - The second half of the CTU rows is committed before the first, which
       goes in reverse, and the watermark must follow.
   * - ``wr_two_pictures``
     - Two 960x544 pictures written at once, half of the contexts on each.
   * - ``wr_errors``
     - Order and slot errors between good beats, APB errors, and the first
       error in ERR_INFO and ERR_POS.
   * - ``wr_backpressure``
     - Beats from allocation on at full rate with blocks larger than a bank
       takes in a clock, so the write port must push back without a loss.
   * - ``wr_reset``
     - Reset in the middle of a picture, a beat in the first clock after it,
       then the same slot written again from the start.
   * - ``wr_cfg_hold``
     - A wake latency too long for the bank sets CFG_ERR and holds the write
       port until it is corrected. No beat is lost.
   * - ``wr_commit_rowstart``
     - Every row is followed by a row start of the same row from the same
       context, from the next clock to 40 clocks after the commit, and by a
       row start from another context while the row is open. Each is dropped
       as a write order error with its own fields in ERR_INFO and ERR_POS, at
       least one meets a commit that is not yet reported, and the picture
       reads back whole.
   * - ``wr_age_reads``
     - Reads of full-range blocks with the cache disabled keep one bank busy
       while a context writes three blocks into it at a time, with pauses
       longer than the age limit. Every word reaches its bank within the
       write bound of the bank scheduler, counted from its beat, and the bank
       reads in at least 90% of the clocks of the sparse writes.
   * - ``wr_age_wake``
     - A picture is written as soon as it is allocated, with every wake at
       4,096 clocks, while reads keep another bank busy. Every word reaches
       its bank within the write bound, or within the wake bound of the clock
       its bank turned on, and a late wake is counted.
   * - ``wr_commit_bound``
     - Reads keep one bank busy while every context but the last writes
       full-range rows into it, and the last context writes another picture
       one row at a time. Each of its commits is reported within the commit
       bound (seen in INFO.WATERMARK two clocks later at the latest), and the
       write port was held in some clocks while the rows went.
   * - ``wr_rate``
     - Noisy testsrc2 and then full-range content, 640x368 at CTU 16, one
       picture each from every context, beats offered back to back. The
       clocks taken are checked against max(N, W) + 32 from the write
       port's rate rule, with W taken from the model's layout (see Write port
       rate below).
   * - ``wr_age_wake_chain``
     - The banks wake in three times WAKE_LATENCY, and the first bank is
       given that time before the first beat, so every context writing
       full-range rows meets a late wake at a later bank of the chain
       (1920x384 small, 3840x576 10-bit large). The writer resumes by
       itself, CNT_LATE_WAKES counts at least one late wake for each later
       bank written within 64 clocks of waking, LATE_WAKE is set and is the
       first error, and the picture checks.
   * - ``wr_rowstart_two_commits``
     - One context writes two one-CTU rows of a 16x512 full-range picture
       back to back and sends a row start of the first right after the
       second commit. It is dropped as a write order error with its own
       fields. The test counts the row starts taken before the trailer of
       either row reached its bank, so with both commits unreported, and
       needs at least one.
   * - ``wr_chain_bound``
     - A geometry beyond the build whose chain bound is over 8 banks sets
       CFG_ERR and GEOM_ERR and holds a beat for 2,000 clocks until the
       geometry is corrected. The build's largest picture at CTU 64 is then
       accepted and a row of it checks. Last, a 256x128 picture (chain bound
       of one bank) with the threshold one page below the first bank's data
       pages is written whole with one bank in its chain and one bank
       powered.

Read path
~~~~~~~~~

These tests are in ``rd_tests.list`` and run on both builds. Pictures are
640x360 unless given.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``rd_random``
     - Random reads at CTU 32 in phases of slow and fast response taking,
       with repeats for hits.
   * - ``rd_all_ports``
     - Every port at once: one block for all, then distinct blocks, then the
       first block again.
   * - ``rd_one_bank``
     - Every port into one lookup bank, and one block from every port.
   * - ``rd_mshr_full``
     - Distinct misses into one lookup bank from every port, far more than
       its MSHRs, so misses park and replay.
   * - ``rd_watermark``
     - Reads run ahead of one slow writer and are held at the watermark,
       then a held read whose slot is released gets an error response.
   * - ``rd_errors``
     - Error responses in order between normal ones, and the first one in
       ERR_INFO and ERR_POS.
   * - ``rd_straddle``
     - Reads around group, page and bank boundaries inside blocks (512x1088
       small, 3840x640 large).
   * - ``rd_full_range``
     - Full-range blocks everywhere at 640x368, so blocks over 128 bits span
       up to three words.
   * - ``rd_cache_off``
     - The cache disabled, then switched on and off under traffic.
   * - ``rd_two_pictures``
     - Reads of two 960x544 pictures while both are written, held rows
       included.
   * - ``rd_dr16``
     - A read of picture A queued behind a read of picture B held at the
       watermark, while A is released, allocated again and rewritten. The
       held port does not move until B's row is written, the release is not
       held up by it, and the reads of A carry the new picture.
   * - ``rd_dr17``
     - Idle ports send hitting heads to one lookup bank in the same clock, in
       60 rounds. Each is answered within 8 clocks.
   * - ``rd_hit_latency``
     - Target 3. Every port probes a hit at its head in 150 rounds among
       random reads, with every response taken at once. The test fails if a
       head hit takes more than 8 clocks and prints the histogram on its
       ``TARGET3`` line.
   * - ``rd_hit_latency_bank``
     - Target 3 with one lookup bank flooded by misses from every other port.
   * - ``rd_reset``
     - Reset with every port busy, a read in the first clock after it, then a
       new picture.
   * - ``rd_release_traffic``
     - RELEASE of a picture with reads of it in flight on every port and more
       arriving.
   * - ``rd_trace_smooth``
     - Target 2 on the smooth motion field (see Motion trace).
   * - ``rd_trace_random``
     - The motion trace with independent vectors, reported only.
   * - ``rd_trace_full``
     - Target 2 on a band of the build's largest picture.
   * - ``rd_starve``
     - Full-range blocks (8-bit small, 10-bit large, 640x368 at CTU 16) from
       every context, back to back, into the picture's one bank, while port 0
       reads every block of each CTU row of that picture once the row is
       committed. A monitor in the testbench times every word read from its
       acceptance at the bank scheduler's read lanes to its return and fails
       the test when one takes longer than the read bound of the
       specification. Every written word must reach its bank within the
       write bound. The test also fails when the picture needs a second
       bank, the write port is never held, or fewer than 200 reads of the
       written bank return while it is written.

Power manager
~~~~~~~~~~~~~

These tests are in ``pwr_tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Builds
     - Stimulus and checks
   * - ``pwr_target1``
     - small
     - Target 1. Sixteen 1080p pictures in decode order with the wake
       latency at 4,096 clocks, each allocated the wake latency before its
       first beat. The last four stay as references and the oldest is
       released after every completed picture. The test fails on any wake
       stall (monitor, CNT_LATE_WAKES or IRQ_STATUS.LATE_WAKE) and when the
       bank-on clocks are more than 5% above ideal.
   * - ``pwr_dr8_takes``
     - both
     - Every context is one block short of its page end when the take that
       crosses the threshold is made, then each takes a page and context 0
       writes at full rate into the next bank, with wakes of 4,096 clocks. No
       wake stall is allowed.
   * - ``pwr_wake_reads``
     - both
     - Every context writes full-range rows of one picture (1920x384 small,
       3840x1152 10-bit large) with every wake at the longest WAKE_LATENCY
       that the configuration check accepts at a FILL_RATE of 128 (the
       register's largest on the large build), while every port reads, with
       the cache off, committed rows that lie in the chain bank being filled.
       The chain must reach three banks, and every later bank but the last
       must be read while it fills. No late wake is allowed (CNT_LATE_WAKES,
       IRQ_STATUS.LATE_WAKE and the monitor). The ``WAKE_READS`` line gives
       the least number of clocks between a later bank's acknowledge and its
       first write.
   * - ``pwr_cfg_boundary``
     - both
     - The threshold one page below the first bank's data pages is legal and
       one page more is a configuration error, seen in GEOMETRY, IRQ_STATUS
       and ERR_INFO. An error raised in the middle of a picture holds the
       port, and the picture checks once it is cleared.
   * - ``pwr_release_waking``
     - small
     - RELEASE while the slot's next bank is still waking. The release ends
       with every bank off, and the next picture gets the bank back from the
       pool.
   * - ``pwr_unused_bank``
     - small
     - A picture crosses the threshold and completes inside its first bank.
       The bank taken ahead is powered down and returned to the pool.
   * - ``pwr_late_wake``
     - both
     - Writing at once after ALLOC while the bank takes the full wake time.
       The writer stalls, a late wake is counted and flagged, and nothing is
       lost.
   * - ``pwr_pool_empty``
     - small
     - A picture needs a bank while the pool is empty. POOL_EMPTY is the
       first error, and a release elsewhere lets the writer go on by itself.
   * - ``pwr_release_waiting``
     - both
     - As ``pwr_pool_empty``, but the slot of the waiting beat is released.
       The release does not wait for a bank, and the port then serves the
       other contexts.
   * - ``pwr_release_rowstart``
     - both
     - A row start of a slot and the RELEASE of that slot at ten offsets from
       3 clocks before to 14 clocks after each other. A beat accepted after
       the release is a write slot error with its own fields in the record,
       and the context's next row in another slot is laid out as the model
       says.
   * - ``pwr_reset_ack``
     - both
     - Reset with banks powered and acknowledges that fall up to 3,000 clocks
       later. Allocation and writing start at once after reset, and the
       pictures check.
   * - ``pwr_filler_take``
     - both
     - A context's Cr block ends exactly at its page end and the fillers after
       it need a page, while another context's next block needs one too and
       comes right after on the port. The fillers' take must come first.
   * - ``pwr_reset_ports``
     - both
     - Writes, reads and APB in flight at reset, and every port tried in the
       first clock after it.
   * - ``pwr_bank_on``
     - both
     - CNT_BANK_ON_LO and CNT_BANK_ON_HI against the power monitor while
       banks are on, after releases and after a clear.

Picture lifecycle
~~~~~~~~~~~~~~~~~

These tests are in ``life_tests.list`` and run on both builds.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``life_dr3``
     - The release of a picture with reads in flight, a head held at its
       watermark and a context in the middle of a row. The held read gets an
       error response in order, the context then writes another picture, and
       the slot is used again.
   * - ``life_errors``
     - One row of the error table of the specification at a time, each with
       its flag, record and ``irq_o`` under its enable bit.
   * - ``life_pool_empty``
     - The threshold is set one page below the first bank's data pages, so
       every picture takes its second bank with its first page, until a
       picture needs a bank and the pool is empty.
   * - ``life_cache_toggle``
     - CTRL.CACHE_EN switched under read traffic. Every response checks.
   * - ``life_counters``
     - Every counter against the port and bank monitors, with a clear in the
       middle of traffic and one late first page.
   * - ``life_counter_lag``
     - Runs of one to three beats, each followed by a read of CNT_WR_BEATS
       whose setup phase ends 0 to 3 clocks after the last beat, then one
       beat in each clock from two before to two after the access clock of a
       CNT_CTRL clear, and a run of seven beats across a clear. The expected
       counts follow the counter rules of the register map: the events of a
       clock are in the counter from the end of the next clock, a read
       returns the value before its setup edge, and a clear keeps only the
       events after its access clock.
   * - ``life_release_order``
     - Two releases back to back finish in command order, whichever is
       slower.
   * - ``life_meet_release``
     - Reads and a beat of a slot in the clock of its RELEASE, in eight
       rounds. The last row streams while every port reads the slot. Each
       round, one port is left with 1 to 28 reads in flight and nothing
       presented, and responses are held, so that the port must take a read
       below the watermark in the clock it is offered. The RELEASE is
       written with a read of the slot presented on that port in its access
       phase, and the round fails unless the port takes the read at the edge
       where the RELEASE takes effect. That read completes normally, and the
       reads taken after it get error responses in order.
   * - ``life_meet_alloc``
     - A row start from six clocks before its ALLOC to the ALLOC's own clock,
       then the checks of ``life_meet_release``. A dropped beat is flagged,
       recorded and counted, and a written one is found in the layout with
       its context at the next position.

Edge cases and coverage
~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``edge_tests.list`` reach cases that the other lists miss. Both
run on the small build.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``wr_stalled_beat_reused_slot``
     - Two beats for free slot 9 are the last the port takes while the write
       path waits for a late bank. Slot 9 is allocated, released and
       allocated again before the bank wakes. The stalled beats never reach
       the slot's second picture, which matches the model word for word, and
       the first error recorded is the late wake.
   * - ``pwr_unused_during_release``
     - Slot 3 crosses the wake threshold and completes inside its first bank
       while the release of slot 6 waits for its bank's acknowledge to fall.
       The bank taken ahead for slot 3 is powered down during that wait.

The two tests of ``cov_tests.list``, ``cov_alloc_empty_pool`` and
``cov_release_some_reads``, reach coverage points that the other lists miss.
They are described in Code coverage, Coverage tests.

Long runs
~~~~~~~~~

The lines below are marked long, so ``make test-long`` runs them and CI does
not. Each is the largest clock budget of its rule, and CI keeps a shorter line
that checks the same rule, named in the last column. The times are those of
one run on the coverage model, as ``make -f dv/tb.mk top-times`` records them
in ``dv/scripts/run_times.tsv``. The large build's runs were timed on a shared
machine whose load average was about 15, and the small build's run earlier.

.. list-table::
   :header-rows: 1
   :widths: 20 8 12 14 46

   * - Test
     - Build
     - Clock budget
     - CPU and wall seconds
     - Same rule in CI
   * - ``rd_trace_full``
     - small
     - 1,400,000
     - 104.7 and 219.9
     - ``rd_trace_smooth``, target 2 on the same trace at 640x360
   * - ``rd_trace_full``
     - large
     - 1,800,000
     - 396.9 and 629.1
     - ``rd_trace_smooth`` on the large build
   * - ``rd_trace_random``
     - large
     - 1,000,000
     - 96.9 and 166.8
     - ``rd_trace_random`` on the small build
   * - ``rd_straddle``
     - large
     - 800,000
     - 85.2 and 86.7
     - ``rd_straddle`` on the small build, and ``wr_straddle`` across a page and a bank boundary of the large build
   * - ``wr_full_size``
     - large
     - 2,000,000
     - 208.6 and 334.4
     - ``wr_ctu64_mixed`` and ``wr_partial_right`` at CTU 64, and ``wr_straddle`` over more than one bank, on the large build
   * - ``wr_full_range``
     - large
     - 960,000
     - 98.8 and 148.9
     - ``wr_full_range`` on the small build, and full-range blocks of the large build in ``rd_full_range`` and ``rd_starve``
   * - ``life_pool_empty``
     - large
     - 1,600,000
     - 174.1 and 212.7
     - ``life_pool_empty`` on the small build
   * - ``pwr_wake_reads``
     - large
     - 1,000,000
     - 530.2 and 838.0
     - ``pwr_wake_reads`` on the small build
   * - ``pwr_release_waiting``
     - large
     - 800,000
     - 139.4 and 225.4
     - ``pwr_release_waiting`` on the small build

``make test-long`` also runs ``make test-int-target``, the engine's target 2
on full-size pictures of both frame store builds, which was outside CI
before. The engine's own lists have no long line. Their 109 runs take about 7
CPU-minutes in all (``make -C dv/mc test``), the longest 24 seconds, so moving
any of them would save little.

Unit testbenches
----------------

Only the hardest units have a testbench of their own. Each runs on both builds
from its own list.

Read cache
~~~~~~~~~~

``make -C dv/unit/rc test`` runs pdl_rc alone. A responder answers its misses
after random delays, and the testbench checks every response in order against
the samples of its block and picture, and the latency of every head hit. The list gives each line's build, seed, clock budget and
plusargs. Every test runs on both builds except the variants of
``random_traffic``, which differ in picture size.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``random_traffic``
     - Slots 0 to 2 complete, slot 3 gains a committed row every 150 clocks,
       slot 9 free. The variants ``.ctu16`` and ``.partial`` (small) and
       ``.ctu32`` (large, 8-bit) change the geometry.
   * - ``head_latency``
     - Every port offers one warm block in the same clock, across the lookup
       banks, then all into one, then in random traffic with misses. A head
       hit must be answered within 8 clocks.
   * - ``park_wake``
     - A bank's refills are held until every MSHR is busy. A ninth miss
       parks while hits to the bank go on, and completes after one refill.
   * - ``mshr_full``
     - Distinct misses from every port into one lookup bank, a hit in every
       fifth request, against refills of 100 to 200 clocks.
   * - ``refill_window``
     - Lookups of X from every port in each clock around its refill. X must
       miss exactly once.
   * - ``back_to_back_merge``
     - Two lookups of a new block from two ports in one clock and from one
       port in consecutive clocks. The block misses once.
   * - ``install_wait``
     - Hits in X's lookup bank every clock while X's refill arrives, so the
       install waits and lookups of X meet a pending way with a closed MSHR.
   * - ``one_port_all_banks``
     - Port 0 hits every lookup bank in turn with a miss in every fourth
       request, so hits and refill deliveries meet at its reorder buffer,
       then every port does the same.
   * - ``stalled_port``
     - Port 0 stops taking responses with its reorder buffer full. The other
       ports go on and keep the head hit latency.
   * - ``watermark_hold``
     - Reads held at the watermark, released as rows are committed.
   * - ``release_in_flight``
     - Slots 0 and 2 released together under traffic, then allocated again
       with new contents, three times over.
   * - ``cache_disable``
     - Reads with the cache disabled and switched under traffic.
   * - ``lookup_rate``, ``lookup_rate.slow_fill``
     - Half the requests to new blocks, for a 50% miss rate, with refills of
       10 clocks or the default delays (see Lookup rate).
   * - ``lookup_rate_hits``, ``lookup_rate_hits.random``
     - Every lookup hits, in raster or random block order (see Lookup rate).
   * - ``reset_traffic``
     - Reset at a random clock under traffic with refills outstanding, and a
       request offered in the first clock after it.
   * - ``mixed_lifecycle``
     - Random reads over slots 0 to 7 while rows are committed, slots are
       released in pairs and allocated again, the cache enable toggles and
       refills come back slowly and out of order.

Locator and decompressor
~~~~~~~~~~~~~~~~~~~~~~~~

``make -C dv/unit/loc test`` runs pdl_loc and pdl_dcmp together. The
testbench lays out pictures with its own compressor and packer model, serves
the bank reads through a scheduler stand-in with random delays, and checks
every decompressed line against the samples written. Each line of the list
gives the test, build, seed and plusargs.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``small_ctu16``, ``small_ctu32``, ``small_ctu64``, ``large_ctu16``, ``large_ctu32``, ``large_ctu64``
     - Random misses over three pictures at one CTU size, of random size
       unless the line fixes it, with other contexts taking pages in between.
   * - ``large_8bit``
     - The large build at 8-bit depth.
   * - ``small_backpressure``
     - Bank reads taken 30% of the time, with up to 20 clocks of delay.
   * - ``small_reset``, ``large_reset``
     - Reset in the middle of traffic.
   * - ``small_row_end_split``, ``large_row_end_split``
     - Rows placed so that their last block is split over a page end.
   * - ``trailer_split_skip``
     - The same with another context taking pages at every row end, so the
       trailer points into a page that is not the next one.

The rate target of the same make target runs ``tb_pdl_dcmp_rate`` on each
build (seed 5101), which feeds one-word blocks back to back on every lane and
requires one line per clock per lane.

Packer
~~~~~~

``make -C dv/unit/pack run`` runs pdl_pack alone against a power manager
stand-in and compares every page take, word write, commit and error with the
reference model. Every test runs on both builds, and the random, release,
reset and picture tests run on two to five seeds each.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``straddle``
     - Blocks straddling a page end in one row of 1920x1080 at CTU 64, by 1
       bit and by whole words.
   * - ``back_to_back``
     - Two full-range blocks back to back, each completing two words.
   * - ``row_end``, ``row_end_shared``
     - The last block of a row split over a page end. With ``shared`` another
       context takes the next page first, so the trailer points into a page
       that is not the next logical one.
   * - ``new_bank``
     - A straddle from the last page of the first bank into the next chain
       bank.
   * - ``alternate``
     - One context alternates between two pictures, another shares one of
       them.
   * - ``filler_race``
     - A Cr block ends a page exactly and fillers follow it, while another
       context's row start needs a page.
   * - ``errors``
     - Order and slot errors between good beats.
   * - ``restart``
     - Two rows committed back to back, so the row starts that follow meet
       one commit reported late and one not yet reported.
   * - ``random``
     - Up to NumCtx contexts in two or three pictures, random gaps and
       backpressure, with a few bad beats.
   * - ``release``
     - The random test with releases.
   * - ``cancel``
     - A release while a page take of the slot waits, answered with cancel.
   * - ``reset``
     - Reset in mid-traffic, and a beat for a slot that is not allocated in
       the first clock after it.
   * - ``picture``
     - Two whole 1920x1080 pictures, every context writing rows of both, so
       that chains grow to several banks.

Registers
~~~~~~~~~

``make -C dv/unit/regs test`` runs the register block, with the power manager
beside it, on both builds with fixed seeds (1101 small, 2202 large). Its
expected values come from the register map, typed into the test, from
``sw/pdl_regs.h``, compiled into the test through DPI-C, and from a geometry
reference written in C with plain division. It checks:

- every offset, interrupt bit, state and CTU code of the header against
  ``pdl_pkg``, and every field width against the package type it carries;
- every register's reset value over APB and the control outputs after reset;
- PSLVERR and no effect for every unmapped word address, a sample of
  unaligned ones, and every rejected command, with a snapshot of every
  register before and after;
- read-write fields, byte strobes, W1C and write-only behaviour;
- the geometry of 36 picture sizes at each CTU size and depth, including
  error cases;
- allocation, release in command order with random answer delays, the wait
  for each of the three idle inputs, and all 16 slots released at once;
- watermarks with rows committed in random order at three geometries, the row
  query and slot completion;
- counters against a model over 3,000 clocks of random increments, the
  bank-on snapshot, and the clear;
- the interrupt bits, ``irq_o``, the first-error record and its priority, and
  an event in the clock of its own clearing write;
- reset in the middle of a release, and a transfer in the first clock after
  reset;
- every macro of the header against the register map: offsets, field
  positions and widths (also through PDL_GET and PDL_SET), reset values,
  build maxima, codes, PDL_MASK and the per-slot and per-entry macros. The
  names are listed from the header at build time, and a macro without a
  check fails the test;
- the header over APB: reset values at its offsets, the bits of every
  read-write register, the slot registers with chain inputs at the register
  map positions, SLOT_STATE and RELEASED of all 16 slots, and the code, slot,
  source, plane and position recorded for each kind of error;
- WAKE_THRESHOLD and GEOMETRY.CFG_ERR after writes of WAKE_LATENCY,
  FILL_RATE, SEQ_CFG and PIC_SIZE, read with the setup phase ending at each
  of the first ten clock edges after the write. The transitions cross the
  first bank's data pages, GEOM_ERR and a chain bound over 8 banks, and the
  expected values come from the threshold formula and the configuration
  check of the specification;
- the threshold and CFG_ERR at 191 wake settings (the edges of the formula
  and random ones) and at 40 random geometries;
- WAKE_THRESHOLD, GEOMETRY, IRQ_STATUS and ERR_INFO in the first transfers
  after reset, with the setup phase ending at the first, second and third
  clock edge.

The power manager in this test sees no allocation, page take or release,
and it is connected to the register block by port name, so the wiring of
the top level is not part of the test. The earlier parts drive
WAKE_THRESHOLD and CFG_ERR from the testbench. From the reads after reset
onward, both come from the power manager. A carry into
CNT_BANK_ON_HI is not reached, because it needs more than 10^8 clocks. The
test drives its inputs and samples the outputs on the falling clock edge.

Reference model
~~~~~~~~~~~~~~~

``make -C dv/unit/model run`` checks the reference model on its own, at 8 and
10 bits (seeds 11 and 12). It lays out a hand-made known answer, writes and
reads back whole pictures of two contexts with the blocks ordered by a z-order
table of its own, checks order and slot errors, and splits the last block of
a row over a page end.

Gate level
----------

``make pnr`` ends with ``dv/gate/run.sh`` on the synthesized netlist of the
layout build. The netlist is started from X in Icarus and must leave reset
with every control output known, and the six tests of ``dv/gate/tests.list``
(``rd_errors`` with seed 5101 first) run on it in Verilator. Neither is part of
``make test``.

Motion trace
------------

Target 2 is measured on a synthetic motion-compensation trace that stands in
for a real decoder. We fixed the trace below before the first measurement, and
the figure is only valid for this trace.

The current picture is 640x360 luma samples in 4:2:0. Both reference pictures
are written in full before any read, at the same size, with CTU 64 and 8-bit
samples on the small build. The first reference is the noisy mandelbrot
content and the second is testsrc2, both generated by ffmpeg at test time.

The trace is also run at each build's largest picture, 1920x1080 with 8-bit
samples on the small build and 3840x2160 with 10-bit samples on the large
build, over a band of four CTU rows (rows 1 to 4 of the current picture). The
band starts one row down so that its windows are not clipped at the top edge,
which would favour the cache. A read of a committed row is served while later
rows are still uncommitted, so for the band the reference pictures are written
only from row 0 down to the last row that a window can reach. With the smooth
field a vector stays within 49 luma samples, so that is row 5.

Prediction blocks
~~~~~~~~~~~~~~~~~

* The current picture, or the band, is walked in decode order: 64x64 CTUs in
  raster order, and the 16x16 regions of each CTU in z-order.
* A region that lies wholly inside the picture is one 16x16 prediction block
  or four 8x8 blocks in z-order, with equal chance. A region that crosses the
  bottom edge gives the 8x8 blocks that lie inside the picture.
* Every block is bi-predicted from both reference pictures with its own
  vector for each.
* Blocks are dealt to the read ports in turn, in decode order, and each block
  sends all of its requests to its port in this order: first reference luma,
  Cb, Cr, then second reference luma, Cb, Cr. Within a plane the 4x4 blocks of
  the window go in raster order.

Motion field
~~~~~~~~~~~~

Vectors are in quarter luma samples. For each reference list:

* a global vector is drawn once, uniform in -32 to +32 luma samples per
  component;
* a local field is drawn on a grid of nodes every 64 luma samples, each node
  uniform in -16 to +16 luma samples per component, and is interpolated
  bilinearly at the centre of each 16x16 region;
* every prediction block adds its own jitter, uniform in -1 to +1 luma sample
  per component;
* the sum is clipped to -64 to +64 luma samples.

Reference windows
~~~~~~~~~~~~~~~~~

Every block is fetched with the interpolation window whatever the fraction of
its vector, because a fetch engine cannot skip it cheaply.

.. list-table::
   :header-rows: 1

   * - Plane
     - Block
     - Window
     - Integer offset of the vector
   * - Luma
     - S x S
     - (S + 7) x (S + 7), from 3 samples before the block to 4 after it
     - vector / 4, rounded down
   * - Cb and Cr
     - S/2 x S/2
     - (S/2 + 3) x (S/2 + 3), from 1 sample before the block to 2 after it
     - vector / 8, rounded down

Window coordinates outside the reference picture are clipped to its edge, as
the decoder pads the reference. The trace reads every 4x4 block that the
clipped window touches.

Independent vectors
~~~~~~~~~~~~~~~~~~~

The same walk, blocks and windows are used with every vector drawn on its own,
uniform in -64 to +64 luma samples per component. This figure is reported next
to the target and is not held to it.

Measurement
~~~~~~~~~~~

The trace is drawn once from the test seed in the test list. It is run twice
on the same written pictures, first with CTRL.CACHE_EN at 0 and then at 1,
with every response taken at once. Before each run the counters are cleared,
and we count the bank word reads at the bank ports, split into address-table
words (the table pages of each picture's first bank) and data words. The DUT
counters CNT_TABLE_READS and CNT_DATA_READS must match the testbench counts
exactly. Every response is checked against the reference model in both runs.

The figure is the total bank word reads with the cache disabled divided by the
total with it enabled. Target 2 asks for at least 2. The test fails below that
figure. Because the disabled run goes first, it may leave address words in the
locator cache for the enabled run, which holds at most 128 words.

Each run also prints its lookup rate on the ``LOOKUPS`` line: CNT_HITS plus
CNT_MISSES divided by the clocks from the first request offered to the last
response taken. The test checks that CNT_RD_REQS and its own count of accepted
requests both equal the length of the trace.

Results
~~~~~~~

The large build runs the same trace with its eight ports, four lookup banks
and larger cache, as a second figure. At 640x360 its pictures are also 8-bit.

.. list-table::
   :header-rows: 1

   * - Trace
     - Build
     - Bank word reads, cache disabled (table + data)
     - Bank word reads, cache enabled (table + data)
     - Ratio
   * - Smooth field
     - small
     - 238,221 (15,201 + 223,020)
     - 68,068 (2,760 + 65,308)
     - 3.50
   * - Independent vectors
     - small
     - 243,147 (19,988 + 223,159)
     - 133,763 (10,806 + 122,957)
     - 1.82
   * - Smooth field
     - large
     - 257,332 (23,048 + 234,284)
     - 68,278 (3,718 + 64,560)
     - 3.77
   * - Independent vectors
     - large
     - 243,863 (25,091 + 218,772)
     - 122,946 (12,576 + 110,370)
     - 1.98
   * - Smooth field, 1920x1080, CTU rows 1 to 4
     - small
     - 555,773 (40,919 + 514,854)
     - 156,342 (6,710 + 149,632)
     - 3.55
   * - Smooth field, 3840x2160 10-bit, CTU rows 1 to 4
     - large
     - 1,239,623 (127,293 + 1,112,330)
     - 337,223 (13,555 + 323,668)
     - 3.68

Each figure is measured by one test of the read test list, run with
``make -f dv/tb.mk top-run BUILD=<build> TEST=<test> SEED=<seed> BUDGET=<budget>``
and the seed and budget of that list: ``rd_trace_smooth`` (seed 3301 small,
4301 large), ``rd_trace_random`` (seed 3302 small, 4302 large) and
``rd_trace_full`` for the full-size band (seed 3303 small, 4303 large). The
test prints the figures on its ``TARGET2`` line. ``rd_trace_full`` runs for
1.21 million clocks on the small build and 1.55 million on the large build,
most of them in the run with the cache disabled. The smooth field meets target 2
on both builds. The independent vectors stay below 2, because the windows of
neighbouring blocks then overlap only by chance, inside the area that the
vector range allows.

Lookup rate
-----------

The requirements ask for two lookups per clock on the small build and four on
the large build, one per lookup bank. A lookup is one request taken by a lookup
bank, whether it hits or misses, so the rate is the hit and miss counts of
pdl_rc (``cnt_hits_o`` plus ``cnt_misses_o``, the events behind CNT_HITS and
CNT_MISSES) per clock. We measure it in the pdl_rc unit testbench, where the
lookup banks can be kept busy without the bank scheduler in the way.

In ``lookup_rate_hits`` every port offers a request in every clock and takes
every response at once. The requests go to 64 warm blocks per lookup bank, so
every lookup hits. Each port walks the warm blocks in raster order from its own
start, so its requests go to the lookup banks in turn, as the windows of a
motion-compensation fetch do. After 200 clocks of warm-up we count over 20,000
clocks. The test fails unless the counts show one lookup per lookup bank in
every clock of the window, or if there is a miss. It also counts the requests
accepted and answered at the ports, and fails if either differs from the
lookup count by more than the reorder buffers hold (32 per port).

With ``+random_blocks`` the same test picks every request at random among the
warm blocks and only reports its rate. A run of requests to one lookup bank
then fills the reorder buffers, which retire in order, and the other banks go
without work for a few clocks. ``lookup_rate`` sends half of its requests to
blocks never read, for a 50% miss rate, and reports that rate. On the trace
the rate follows the traffic, because the ports wait for misses in order.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Small (2 required)
     - Large (4 required)
     - Test (seed small, large)
   * - All hits, raster order
     - 2.000
     - 4.000
     - ``lookup_rate_hits`` (5119, 6119)
   * - All hits, random blocks
     - 1.981
     - 3.946
     - ``lookup_rate_hits.random`` (5120, 6120)
   * - 50% misses
     - 1.86
     - 3.75
     - ``lookup_rate`` (5113, 6113)
   * - Smooth trace, 640x360, cache enabled
     - 1.52
     - 2.96
     - ``rd_trace_smooth`` (3301, 4301)
   * - Smooth trace, full-size band, cache enabled
     - 1.55
     - 2.79
     - ``rd_trace_full`` (3303, 4303)

The unit figures are measured with ``make -C dv/unit/rc test``, whose test
list holds their seeds, budgets and plusargs, and the trace figures with the
top-level command of the previous section.

Write port rate
---------------

The requirement is one beat per clock. The table gives the rate that
``wr_rate`` measured and the rate that the banks allow for the same beats
(see the write port's rate in the interface specification). Both pictures
are 640x368 at CTU 16, with 8-bit samples on the small build and 10-bit
samples on the large one.

.. list-table::
   :header-rows: 1

   * - Build
     - Content
     - Beats
     - Clocks
     - Measured (beats per clock)
     - Banks allow
   * - small
     - noisy testsrc2
     - 22,103
     - 22,103
     - 1.000
     - 1.000
   * - small
     - full range
     - 22,103
     - 24,399
     - 0.906
     - 0.906
   * - large
     - noisy testsrc2
     - 22,103
     - 24,344
     - 0.908
     - 0.908
   * - large
     - full range
     - 22,103
     - 30,256
     - 0.731
     - 0.730

Each figure is printed on the ``WRITE_RATE`` lines of
``make -f dv/tb.mk top-run BUILD=<build> TEST=wr_rate SEED=<seed> BUDGET=<budget>``
with the seed and budget of the top-level test list (1119 small, 2120 large).
A measured rate can be a little above the banks' figure, because the last
words of the run are still in the write path when its last beat is taken.
At 10 bits the noisy picture needs more than one word per beat in its bank,
so the large build stays below one beat per clock on it.
