Motion-compensation engine microarchitecture
============================================

``pdl_mc`` splits every command into jobs, one per list and plane, and runs
them through two pipes of fetch, band and filter. A weighting unit serves
both pipes, and an output unit puts the beats back into command order. The
ports and registers seen by a user are in the engine's interface
specification. Unit ports are fixed by the instances in ``rtl/pdl_mc.sv``
and the types in ``rtl/pdl_mc_pkg.sv``.

.. code-block:: text

   command                              read ports, P/2 per pipe
      |                                        ^  |
   +--v---------+  jobs   +-------------+  req |  | rsp
   | pdl_mc_cmd |-------->| pdl_mc_fetch|-------+  |
   | check,     |  (x2)   | walk, answer|<---------+
   | split,     |         | queues      |
   | pipe pick  |         +------+------+
   +--+---------+                | blocks in stream order
      | order queue       +------v------+  segments  +-------------+
      |                   | pdl_mc_band |----------->| pdl_mc_filt |  (x2)
      |                   +-------------+            +------+------+
      |                                                     | preds
      |                   +-------------+  beats     +------v------+
      +------------------>| pdl_mc_out  |<-----------| pdl_mc_wp   |
                          +------+------+   (x2)     +-------------+
   APB --> pdl_mc_regs           v
   irq <--                 predicted beats

Commands and jobs
-----------------

``pdl_mc_cmd`` is a three-stage pipeline behind the command port.

* Stage 1 holds the accepted command. It checks the legality rules and adds
  the integer part of each vector to the PU position, giving both lists'
  luma and chroma window corners.
* Stage 2 clamps the corners to the plane and forms the six jobs (two lists,
  three planes) with their block ranges, fractions, weights and log2WD. It
  also counts the command's window segments per pipe, which is the work
  estimate used for the pipe choice.
* Stage 3 picks the pipe and pushes. A bi command needs room in both job
  queues and pushes L0 to pipe 0 and L1 to pipe 1 in the same clock. A uni
  command goes to the pipe with less work queued, or to the only pipe with
  room. An illegal command pushes no job. Every command pushes one order
  entry.

The picture size and bit depth are read straight from the registers in
stages 1 and 2. This is safe because a geometry write is refused while any
command is unfinished, and a command cannot be accepted in the access phase
of such a write.

A job queue entry holds all three jobs of one command and pipe, so a command
is pushed in one clock and a new command can be accepted every clock while
the queues have room. The queue hands the jobs to fetch one at a time,
luma first.

``cmd_ready_o`` is a function of flops and the register block's ``hold_o``.
A count of unfinished commands, raised on acceptance and lowered when the
output pops an order entry, closes the port at OrderDepth and drives
STATUS.IDLE. Because the order queue is pushed only from stage 3, its
occupancy never exceeds this count, so it cannot overflow.

The work of a command is added to its pipe (to both for bi) at the push and
taken back when its last beat leaves. The count therefore covers jobs still
queued, jobs in flight and beats waiting at the output.

Fetch, band and filter
----------------------

These units are described by their own comments. In short:

* ``pdl_mc_fetch`` walks each job's block range and hands block k of its
  pipe's stream to port k mod P/2. Each port (``pdl_mc_fetch_port``) keeps a
  short request queue and an answer queue with one reserved entry per
  request, so ``rd_rsp_ready_o`` stays high.
* ``pdl_mc_band`` holds three block rows of up to 19 blocks in banked RAM
  wrappers, clamps window columns and rows to the plane, and sends one
  15-sample (luma) or 11-sample (chroma) segment per clock, also across job
  boundaries. It is described below.
* ``pdl_mc_filt`` runs the horizontal taps, keeps the previous seven rows of
  intermediates per segment column in a RAM, and runs the vertical taps.
  Every job runs all of its window rows with the identity tap for a zero
  fraction, so the two pipes of a bi command stay in step. It is described
  below.
* ``pdl_mc_wp`` weights the predictions. Its lane 0 takes pipe 0's uni
  predictions and every bi pair, and lane 1 takes pipe 1's uni predictions.
  Bi results leave on pipe 0's beat port.

Band
----

A band keeps three block row buffers of up to 19 blocks, enough for the 71
columns of a luma window at any alignment. Buffers are filled at the tail in
stream order and freed at the head once the last window row that clamps into
them has been sent, so a window row can be cut from a buffer that is still
being filled.

The blocks sit in five banks by block column. Column j of buffer b is word
4b + j / 5 of bank j mod 5. A bank is five ``pdl_ram_1r1w`` arrays, one per
sample row of a block (12 words of four samples) and one for the error flags
(12 words of one bit). Every array is far below 4,096 bits, so the wrappers
keep them in flops.

A segment passes three stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Walk
     - Picks the next segment of the head job. Its window columns sit at line
       samples clamp(shift + 8s + i, 0, top), i = 0 to 14 (10 for chroma).
       The segment is sent when the block of its last sample has arrived and
       the output queue has room for it and for the segments in the later
       stages. The stage works out the first block, the banks under the
       segment and each bank's word.
   * - Read
     - Each bank under the segment reads one word from the array of the
       window row's sample row, and its flag. A luma segment spans at most
       five blocks and a chroma segment four, so each bank is read once.
   * - Cut
     - The four-sample words are put in column order by a rotation on the
       first bank, shifted by the first sample's place in its block (0 to 3
       samples), and the samples past the plane's or window's edge are
       replaced by the edge sample. The flag is the OR of the flags read.

The segment then enters a four-entry output queue, two clocks after the walk
sent it. Nothing stalls after the walk, because the walk holds a segment back
while the queue lacks room for it.

Fill takes up to P/2 consecutive blocks per clock, at most four. They land in
distinct banks, and each writes its four sample rows and its flag at once, so
no array takes more than one write and one read per clock.

Note that a buffer freed by the walk can be written again in the clock of
its last read. This relies on the wrapper returning the old word when the
word read is also written in that clock.

Filter
------

A filter has eight lanes. Each clock it takes one segment of a window row
and, from window row T - 1 on (T is 8 for luma and 4 for chroma), gives one
segment of eight 17-bit predSamples. Every product is a constant multiple,
built from shifts and adds and picked by the job's plane and fraction. No
stage multiplies two signals.

Every tap set ends in four parts, and the result is (p0 + p1) - (p2 + p3).
The parts are registered, so one sum stage serves every plane and fraction.

* Luma fractions 1 and 3 share one tree. For fraction 3 the lane reverses its
  window before the tree.
* The half-sample filter adds its four mirrored sample pairs first.
* A zero luma fraction takes the identity tap (64 on the fourth sample), so a
  job runs the same schedule whatever its fractions.
* Horizontal chroma multiplies each of the 11 samples once by the tap
  magnitudes (2, 4, 6, 10, 16, 28, 36, 46, 54, 58 and 64). A sample is read
  by up to four lanes, and each lane picks its four products by the fraction.
* Vertical chroma has no sample shared between lanes. A lane folds fractions
  5 to 7 onto 3 to 1 by reversing its four rows. Because the taps sum to 64,
  it takes 64 times the second row and multiplies the other rows'
  differences from the second row by their taps (at most 6, 36 and 4). This
  needs fewer adders than the full set of multiples.

We keep the sums at 18 bits horizontally and 23 bits vertically and let them
wrap. Only the bits kept after the final shift are used, and no bit of a sum
depends on the bits above it, so every result is exact for any 16-bit
intermediate, not only for the range the horizontal stage produces.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Input register. Sample bits above the bit depth are cleared.
   * - B
     - Horizontal parts: window reversal, two adds, selection by plane and
       fraction.
   * - C
     - Horizontal sum (two adds), shift by BD - 8, history read and write.
   * - D
     - Vertical window of seven history rows and the new row.
   * - E
     - Vertical parts: row reversal, two adds, selection by plane and
       fraction.
   * - F
     - Vertical sum (two adds), shift by 6, output register or spare.

In stage B the chroma multiples take two adds before the selection (46, 54
and 58 are built from 36, 10 and 6). In stage E the row differences and
their multiples take two. The luma trees take the window reversal and then
two adds, so no stage has more than two adds in series.

The history keeps seven rows of intermediates per segment column, one word
per column in a ``pdl_ram_1r1w``. A segment reads its column's word as it
enters stage C and writes it back, shifted by its own row, as it leaves.
When the next segment is in the same column, the written word is forwarded,
because the wrapper returns the old word on a read of the word being
written. A chroma job reads only the newest three rows.

The output has a spare register. Every stage advances while the spare is
empty, so the stall enable of about 3,000 flops comes from a flop, and the
weighting unit's ready only loads the output register. When the output is
held and stage E carries a result, the result goes into the spare and the
stages stop until the output is taken. The segment port's ready is the same
flop term, so it does not depend on the weighting unit's ready either. At
most seven segments are in the unit.

Output order
------------

``pdl_mc_out`` keeps one output queue per pipe and follows the head of the
order queue. The head names pipe 0 (uni on pipe 0, or bi), pipe 1, or no pipe
for an illegal command, in which case the unit makes up the single
status-2 beat. The beat and its valid are combinational from the queue
heads and the order head, all of which are flops, and the order entry is
popped in the clock the last beat is taken. A read-error flag collects the
``err`` of the command's beats and sets status 1 on the last one.

The pipe that produces the oldest command never waits for the other pipe.
The other pipe fills its own queue and then stalls, so back-pressure cannot
deadlock the pipes.

Queues
------

.. list-table::
   :header-rows: 1

   * - Queue
     - Unit
     - Depth
     - Storage
   * - Job queue, per pipe
     - ``pdl_mc_cmd``
     - JobDepth / 3 commands of three jobs
     - flops
   * - Order queue
     - ``pdl_mc_cmd``
     - OrderDepth commands
     - flops
   * - Answer queue, per port
     - ``pdl_mc_fetch_port``
     - PortFifoDepth blocks, plus two prefetch registers
     - ``pdl_ram_1r1w``
   * - Block rows
     - ``pdl_mc_band``
     - 3 rows of 19 blocks
     - ``pdl_ram_1r1w`` (25 arrays in flops)
   * - Intermediate history, per pipe
     - ``pdl_mc_filt``
     - 7 rows of 8 segments
     - ``pdl_ram_1r1w``
   * - Output queue, per pipe
     - ``pdl_mc_out``
     - OutFifoDepth beats
     - flops

Registers
---------

``pdl_mc_regs`` answers every APB access without wait states. A read
returns the value of the register in the clock of the access phase, through
a combinational read multiplexer. Writes take effect at the end of the
access phase. ``active_q`` stays low in reset and in the first clock after
it, and an access in that time is ignored.

The events of each clock are registered once before the counters add them,
which gives the specified lag of one clock. A clear empties that register as
well as the counters. IRQ_STATUS and FAIL_ID take the output unit's done
event directly, so they change at the end of the clock in which the last beat
is taken. ``irq_o`` is registered from IRQ_STATUS and IRQ_ENABLE.

Timing notes
------------

* The legality check and window arithmetic of ``pdl_mc_cmd`` take one clock
  each. The widest operation is a three-operand 16-bit add.
* The stall chain of ``pdl_mc_cmd`` starts at the job queues' full flags
  and the work compare and passes one ready term per stage on its way to
  ``cmd_ready_o``. No synthesis run has timed it yet.
* The output beat passes a 16-entry multiplexer on the order queue and an
  OutFifoDepth-entry multiplexer on the output queues before the port.
