Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second reading of the plan against the requirements added DR13 to
DR18, and DR19 reviews the install buffer added to the cache later. A
reading of the landed RTL added DR20 to DR26, and a review of the released
frame store added DR27 to DR29. Each row names the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR1
     - A 136-bit block starts at page offset 32,700. Its first bit fits, so a rule that looks only at the start takes no page, yet its last bits (or a second word completed in the same clock) fall into a page nobody owns. A context that comes back to one picture after writing another would also write into the other picture's page.
     - high
     - A page is taken at the beat whose block does not end inside the open page, and at any beat for another picture than the open page's. The block is split across the two pages.
     - pdl_pack unit tests ``straddle``, ``back_to_back``, ``row_end``, ``row_end_shared``, ``new_bank`` and ``alternate``; top-level ``wr_straddle``, ``wr_alternate`` and ``wr_full_range``, every word compared with the model
   * - DR2
     - At 1920x1080 with CTU 64 the bottom CTU row covers lines 1,024 to 1,087, but nothing is decoded below line 1,079. A plan that needs whole CTUs drops the commit as early, and reads of the last row wait forever.
     - high
     - Width and height are in luma samples. The packer inserts a filler block for every grid position outside the picture. Reads outside the picture are errors.
     - top-level ``wr_ctu16_testsrc``, ``wr_ctu32_mandel`` and ``wr_ctu64_mixed`` at 1920x1080, ``wr_partial_right`` (1000x520); reads outside the picture in ``rd_errors``
   * - DR3
     - A port's head read waits at the watermark of picture X when X is released. Writes to X are dropped, so the watermark never moves and the release never ends. A context mid-row in X also keeps rejecting its next picture's beats.
     - high
     - At release, held and new reads of the slot get error responses in order, and every context bound to the slot is cleared.
     - top-level ``life_dr3`` (release with reads in flight, a head held at the watermark and a context mid-row, then reallocation)
   * - DR4
     - Two tile rows of a picture are written in parallel and context 1 commits row 9 while the watermark is 0. A commit window as wide as the context count loses or blocks that commit.
     - high
     - One committed bit per CTU row per slot, and the watermark advances over set bits.
     - top-level ``wr_out_of_order`` (second half committed first, first half in reverse)
   * - DR5
     - A refill frees its MSHR after one delivery while a lookup of the same block that read the tags one clock earlier records its wait on the freed MSHR. The wait is never answered, or receives another block.
     - medium
     - An MSHR stops taking merges when its refill arrives. A lookup that read the tags before the install and finds no open MSHR is replayed.
     - Murphi cycle model (``make model``); pdl_rc unit test ``refill_window`` (a lookup of the block in each clock from -3 to +3 around its refill)
   * - DR6
     - Two lookup banks hit for one port in the same clock while a refill delivers to it. The reorder buffer takes one write per clock, so a write is lost.
     - high
     - A per-port write arbiter fed by short per-bank queues. A lookup bank stalls only while its queue for that port is full.
     - pdl_rc unit test ``one_port_all_banks``; top-level ``rd_random`` with every port active
   * - DR7
     - A miss that finds every MSHR of its bank busy blocks the bank behind a refill of 16 to 23 clocks, and head hits miss the 8-clock target.
     - high
     - Port heads are served first, a miss with the MSHRs full is parked and replayed, and the head's response can bypass the buffer.
     - pdl_rc unit tests ``mshr_full``, ``park_wake`` and ``head_latency``; top-level ``rd_hit_latency``, ``rd_hit_latency_bank`` and ``rd_mshr_full``
   * - DR8
     - With a wake of 4,096 clocks and a threshold of 17 pages, every other context takes a page just after the crossing and the writer catches up with the waking bank.
     - high
     - The threshold is ceil((WAKE_LATENCY * FILL_RATE + D * 128) / 32,768) + NumCtx + 1 pages, and the configuration check uses the same value.
     - top-level ``pwr_dr8_takes`` on both builds and ``pwr_target1``
   * - DR9
     - A bank woken for a picture that ends without using it, or released while still waking, has its request lowered before its acknowledge rose, and is woken again while its old power cycle is still running.
     - medium
     - Four-phase handshake. A request falls only after its acknowledge rose, and a bank returns to the pool only with both low.
     - SVA in pdl_pwr_bank; top-level ``pwr_release_waking`` and ``pwr_unused_bank``; gating proof in ``make formal``
   * - DR10
     - Tag writes and refill data writes share one port with lookups, so a lookup bank manages 1.33 lookups per clock at a 50% miss rate. A one-port address-word cache gives one read per clock for up to four lanes.
     - medium
     - Tags in 1R1W register files with valid, pending and LRU bits in flops. Refill data writes use cycles without a hit. The address-word cache is banked by table index.
     - pdl_rc unit test ``lookup_rate`` (the figure is short of the requirement, see the known-issues list); macros listed in the synthesis notes
   * - DR11
     - The largest target test alone is millions of beats, and five simulation models would not build and run in the CI budget.
     - medium
     - One Verilator model per build with tests chosen by plusargs, target 1 at full size on the small build, and smaller pictures on the large build except one full-size run.
     - the CI run time, reported in the README (``make ci``)
   * - DR12
     - With motion vectors drawn independently per block, even an unlimited cache misses on about half the lookups, so the cache target would fail on a trace no decoder produces.
     - medium
     - The trace models a smooth motion field, fixed in the test plan before the first measurement. The figure for independent vectors is reported as well.
     - top-level ``rd_trace_smooth`` and ``rd_trace_random``
   * - DR13
     - All banks are owned and a beat of slot 4 waits for a bank. Software releases slot 4 to free banks, but the release waits for that beat, which waits for the release to return a bank. The single write port stays blocked.
     - high
     - A release discards the slot's accepted beats in the compressor and the packer and cancels a page take that waits for a bank, so the release never depends on the pool.
     - top-level ``pwr_release_waiting`` on both builds, the large build's in ``make test-long`` (the stalled slot is released with every bank owned)
   * - DR14
     - A row start of slot 3 is in the compressor pipeline when slot 3 is released. Contexts are cleared first, then the beat arrives and opens a row in the released slot, so the context is left expecting a row nobody will finish.
     - high
     - Beats of a slot that is not ALLOCATED when they reach the packer are dropped, so no context opens a row in a releasing slot, and the slot is reported idle only after its last beat has left the packer.
     - top-level ``pwr_release_rowstart`` on both builds (release from 3 clocks before to 14 clocks after a row start)
   * - DR15
     - A short reset lowers every request while a bank's acknowledge is still high. Allocation right after reset hands out that bank, request and acknowledge are both high, and a write goes to a bank that is powering down.
     - high
     - After reset a bank joins the pool only once its acknowledge has been seen low. The bank models drop the acknowledge after a random delay.
     - top-level ``pwr_reset_ack`` on both builds (acknowledges fall up to 3,000 clocks after reset)
   * - DR16
     - A read of slot A is accepted behind a read of slot B held at the watermark, and is not yet checked. A is released, reallocated and rewritten, and the read later returns the new picture. Counting the read as work for A instead can deadlock the release.
     - high
     - A request is accepted only when it is checked, and a port keeps its ready low while its head is held, so no accepted request waits unchecked across a release.
     - top-level ``rd_dr16``
   * - DR17
     - Eight idle ports each send a hitting head request to one lookup bank in the same clock. The bank takes one per clock, so the last is answered 10 or more clocks after acceptance.
     - medium
     - A port with nothing outstanding raises ready only in the clock its lookup bank grants the request, and latency is counted from that acceptance.
     - top-level ``rd_dr17`` (every port sends a hitting head to one lookup bank in one clock)
   * - DR18
     - Whether fillers (and their page takes) go in right after the preceding block or when the context's next beat arrives is open, and another context's page take in between swaps the pages, so model and RTL can differ.
     - medium
     - Fillers and their page takes are inserted immediately after the context's preceding real block, before any later beat of any context.
     - pdl_pack unit test ``filler_race``; top-level ``pwr_filler_take`` on both builds
   * - DR19
     - A refill line now waits in a per-bank install buffer after its MSHR is freed. If its picture is released meanwhile, the invalidation walk can pass the set before the line is installed and leave a valid line of a freed slot, and a second lookup of the block can allocate another way for it.
     - medium
     - The way stays pending from allocation to install, an install for a slot that has left ALLOCATED only clears pending, and every line in the install buffer holds its slot's idle report low until it is installed.
     - Murphi cycle model with the install buffer (``make model``); pdl_rc unit tests ``install_wait``, ``release_in_flight`` and ``mixed_lifecycle``
   * - DR20
     - A write waits behind an unpowered bank or a stream of reads to its bank. Its age is counted modulo 1,024 clocks, so it looks young again and the age limit no longer bounds its wait.
     - high
     - Write age saturates at the age limit, and an old write goes ahead of the reads of its bank.
     - top-level ``wr_age_reads`` and ``wr_age_wake`` on both builds; the write bound proved at small size (``make formal``, task ``bsch-bound_wr``)
   * - DR21
     - One bank is busy with reads and its write queue is full. The shared staging queue pops only its head, so every context's writes and the write port wait, and a commit of another context on another bank is not reported. Commit priority reaches a write only once it is in its own bank's queue.
     - high
     - The per-bank write queues are replaced by one write pool shared by all banks, in which any entry can issue. A write is urgent when it is old, its bank or the pool is at its drain mark, or its context has a commit waiting, wherever it waits.
     - top-level ``wr_commit_bound`` on both builds against the commit bound of the specification
   * - DR22
     - A bank whose read is blocked by a busy return lane, or whose write loses the write arbiter, stays idle for the clock although another access of the bank is ready.
     - medium
     - Writes that are not urgent go to banks that take no read in that clock, so a bank whose read loses its lane can write. Banks with urgent writes ask for return lanes at low priority after the write choice, so a bank whose write loses still reads.
     - top-level ``rd_one_bank``, ``rd_all_ports`` and ``rd_trace_smooth`` on both builds; no directed test
   * - DR23
     - Context 0 commits row 3, then writes and commits row 5 while row 3's report waits for its writes to issue. A row start for row 3 is accepted, because a row counts as committed only once reported, and the row is written twice.
     - high
     - The packer keeps every accepted commit of a context until it is reported and folds reports into a waiting beat's check, so a row start for a committed row is an order error whether or not its commit has been reported.
     - pdl_pack unit test ``restart`` on both builds; top-level ``wr_commit_rowstart`` on both builds
   * - DR24
     - Two contexts start the same CTU row. Both are accepted, the row is written twice, and a picture can need more banks than its chain holds.
     - medium
     - A row start for a row that is open in another context is a write order error.
     - top-level ``wr_commit_rowstart`` (a row start of each row from another context while the row is open)
   * - DR25
     - A page take needs a ninth chain bank and stalls for good under the pool-empty flag. With a long wake latency, four worst-case 1080p pictures each take an eighth bank ahead, the pool empties and the write port stalls for good.
     - high
     - A chain bound computed from the geometry, chains that grow only below it, a configuration error when it is over 8 banks, and the assertion ``a_take_within_chain``.
     - top-level ``wr_chain_bound`` on both builds; the assertion in every top-level run; the gating proof (``make formal``)
   * - DR26
     - ``wr_ready_o`` depends on the stall chain of the scheduler, the power manager and the output queue through about 28 cells (+475 ps before placement on the small build), so it may not close once wires are added.
     - medium
     - A one-beat skid register in front of the compressor, so the ready comes from flops. The rate stays one beat per clock.
     - every write test on both builds; ``wr_rate``
   * - DR27
     - A decoder core reads a picture that another core is still writing, behind the watermark, so the bank being read is the bank being written. Full-range blocks bring more words than the bank takes, its writes stay urgent at the drain mark, and a read has no age, so its reads wait until the picture is written: 20,389 clocks for a word read in ``rd_starve`` on the small build of the 1.0 RTL, and 19,893 on the large build.
     - high
     - Reads get ages from acceptance that saturate at RdAgeLimit (16). A bank with an old read takes turns with its urgent writes: a registered turn per return lane gives one old bank its lane in the next clock, the pool leaves that bank's writes out in that clock, and no bank has turns in two clocks in a row. The read bound is stated in the specification, and the write and commit bounds are revised for the clocks that turns take.
     - top-level ``rd_starve`` on both builds; the read bound proved at small size (``make formal``, task ``bsch-bound_rd``) and checked in the scheduler's simulation runs
   * - DR28
     - The wake threshold counts D = 16 words of run-ahead, the packer output queue and eight words of the scheduler. The scheduler's staging queue (4 words) and write pool (16 words) can hold 20 words for the bank being filled, so the packer can be 28 words ahead of it and reach the next bank 12 clocks earlier than the threshold allows for.
     - low
     - D is the largest number of words that can wait for one bank between the packer and the bank port, PackOutDepth + StageDepth + PoolDepth = 28. ``run_ahead_words`` in ``pdl_pkg`` computes it from the constants that ``pdl_rfc`` passes to ``pdl_bsch``, and the threshold and the configuration check share it. The reset values of WAKE_THRESHOLD do not change.
     - top-level ``pwr_wake_reads`` on both builds, the large build's in ``make test-long`` (passes with D = 16 as well, see the known-issues list); the register bench's threshold and CFG_ERR checks at 191 wake settings

   * - DR29
     - In the large build the data SRAM address of a lookup bank passes a multiplexer selected by ``l3_hit_q`` (hit address or install address) and then fans out to 35 macros. It meets 3.0 ns by only +175.9 ps before placement, with no wire, so the wires to the macros may not fit after placement.
     - medium
     - The access of L3 is chosen a clock earlier, at L2, and each row of data macros has its own address, enable and write enable registers, so the macro pins are driven by a register and its wire. The latency of a head hit is unchanged at 7 clocks.
     - pdl_rc unit tests and every ``rd_`` top-level test on both builds, with the assertions ``a_access_hit``, ``a_access_install`` and ``a_access_idle``; ``make synth-large``; ``syn/pnr.sh rc_bank``

Motion-compensation engine
--------------------------

The engine's plan was reviewed in the same way before its RTL was written.
The reviewer read the requirements, the frame store's read-port
specification and the plan, and worked cases in ordinary operation, at the
limits, under errors and against the budgets. A review of the engine's RTL and
synthesis added MC6 and MC7.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - MC1
     - A bi-predicted 8x8 PU has an L0 vector with both fractions and an L1 vector with none. Pipe 0 needs seven window rows before its first output row while pipe 1 could emit row 0 at once, so the weighting pairs L1 row r with L0 row r - 7, or, if a stall of either pipe holds both, pipe 0's warm-up never ends.
     - high
     - Every job runs all its window rows through both filter stages, with the identity tap for a zero fraction, which gives exactly the standard's integer and one-dimensional results. A job's schedule then depends only on its shape, and the two pipes of a bi-predicted PU produce the same position in the same clock.
     - bi-predicted PUs of every shape with every pairing of fraction kinds between the lists, every sample checked
   * - MC2
     - 8-bit content on a 0/255 edge at a two-dimensional half-sample position gives a vertical result of 33,150 (33,247 at 10 bits) and -16,830, and the integer path gives 16,320. With 14-bit predSamples or 16 bits throughout the result wraps, and the weighted sample clips to 0 instead of 255.
     - high
     - predSamples are 17 bits signed, the horizontal results 16 bits, the weight products 26 bits and the explicit bi-prediction sum 28 bits.
     - directed extreme-content tests (checkerboards and steps of 0 and the largest sample at each fraction, both bit depths, weights at their limits); the reference model's self-test of the ranges
   * - MC3
     - The slot of a 64x64 bi-predicted PU is released while its reads wait. The Cr blocks come back as errors after about 330 luma beats have left unflagged. Holding the PU's output until every answer is in deadlocks, because a pipe buffers only part of the PU's blocks.
     - medium
     - A beat's error flag is the OR of the flags of the blocks its samples are computed from, and the last beat carries the PU's status. The specification states that earlier beats may leave unflagged.
     - error answers at every position of a PU from the port model (``mc_errors``, ``mc_errors_traffic``); a slot released while the engine's reads wait at the watermark and part-way through a 64x64 PU on the frame store (``int_release``, ``int_release_in_flight``, both builds)
   * - MC4
     - A 16x16 PU walked in 8-column strips sends rows 0 to 15 of columns 0 to 7 before row 0 of columns 8 to 15, while the output is in raster order. A short output queue fills and the oldest pipe waits on its own data.
     - medium
     - The filter walks a raster of 8-sample segments, which is also the output order, and keeps its seven-row history in a RAM wrapper.
     - output order checked in every test; PU widths 12, 24, 48 and 64
   * - MC5
     - Several decoder cores share one engine. Core 1's PU reads a row of a picture that core 0 is still writing, and its port is held at the watermark. Core 0's PUs for that row are queued behind it and never come out, so the row is never committed.
     - high
     - Commands of one engine finish in order, so a held read delays that engine until the row is committed. Cores that depend on each other's pictures get an engine each. The port count is a build parameter (2 to 8, even) and a 2-port build is provided. The specification states the contract.
     - a read held at the port model while later commands wait (``mc_port_hold``); two 2-port engines on the small frame store, one held at the watermark of a picture still being written while the other completes (``int_two_engines``), and reads held at the watermark (``int_watermark``)
   * - MC6
     - Every product of both filter stages was a general signed multiply of a sample or intermediate by a tap chosen per job, 128 multipliers per pipe. The two filters held 233,965 of the small build's 504,890 cells, for taps that are constants of the standard.
     - medium
     - Each product is built from shifts and adds of the constant taps and selected by the fraction. The luma quarter and three-quarter filters share one adder tree on a reversed window, the half filter adds its mirrored pairs first, and the identity tap stays for a zero fraction. Each sample's chroma multiples are formed once and shared by the lanes that read it. No multiply of two signals remains, and the stages advance on a spare output register, so the weighting unit's ready no longer enables the whole pipeline.
     - the filter's unit bench (every fraction, both bit depths, rates) and every engine list on the three builds, every beat against the reference model; ``make synth-mc``
   * - MC7
     - The band kept three rows of 19 blocks in flop arrays, copied a 76-sample line into a register every clock and picked each of the 15 segment samples with a 76-to-1 multiplexer: 151,001 cells and 23,046 flops in the two bands of the small build.
     - medium
     - The block rows sit behind the RAM wrappers on register files, in five banks by block column, so the up to NumPorts/2 blocks taken in a clock land in distinct banks and a segment reads only its sample row of the at most five blocks under it. The segment is cut from those 20 samples with a shift of at most three samples and the edge replication.
     - the pipe-front unit bench and every engine list on the three builds, with the band's assertions on bank writes, reads and segment span; ``make synth-mc``
