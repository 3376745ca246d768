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
* ``pdl_mc_band`` holds three block rows of up to 19 blocks, clamps window
  columns and rows to the plane, and sends one 15-sample (luma) or
  11-sample (chroma) segment per clock, also across job boundaries.
* ``pdl_mc_filt`` runs the horizontal taps, keeps the previous seven rows of
  intermediates per segment column in a RAM, and runs the vertical taps.
  Every job runs all of its window rows with the identity tap for a zero
  fraction, so the two pipes of a bi command stay in step.
* ``pdl_mc_wp`` weights the predictions. Its lane 0 takes pipe 0's uni
  predictions and every bi pair, and lane 1 takes pipe 1's uni predictions.
  Bi results leave on pipe 0's beat port.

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
     - flops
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
